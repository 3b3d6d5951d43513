// Reference model of the whole block at the ports, with its scoreboard
//
// Plan outcomes for the testbench. Every plan pushes one cal_outcome_t to outcomes for each
// carrier that takes part, own carrier first, then by cell index. It holds the plan's seq, cell,
// frame and slot, the carrier and the expected LAST_PLAN and LAST_PLAN_SLOT words of the
// carrier's cell. The testbench pops the records it has compared; at most outcome_history are
// kept. outcome_count[cell] counts the records of each cell since reset, expected_outcome(cell)
// gives the latest one, and outcome_settled(cell, cycle) says whether the registers must show it
// by that cycle. apb() masks both registers of a cell while its latest outcome is not settled,
// so pass the read's cycle for an exact mask.
class cal_ref_model;
  // build
  int unsigned num_cells;
  int unsigned num_lanes;
  bit cross_carrier;
  int unsigned ids_per_lane;
  int unsigned job_width;

  // results for the testbench
  int unsigned errors;
  int unsigned plans_checked;
  longint unsigned jobs_checked;
  longint unsigned ce_checked;
  longint unsigned worst_plan_cycles;
  int unsigned worst_plan_cell;
  int unsigned hazards;
  bit pslverr_known;
  cal_ref_plan last_plan;

  // printing
  int unsigned max_prints = 50;
  bit quiet_errors;
  int unsigned prints;

  // A plan that sends nothing cannot be timed at the ports. We take it as decided within this
  // many cycles, so it is never late while DEADLINE is at least this, and unknown otherwise.
  int unsigned empty_plan_bound = 4000;

  // global registers
  bit startup_busy;
  bit [1:0] epoch;
  bit epoch_locked;
  bit [15:0] deadline;
  bit [7:0] cell_active;
  bit [4:0] irq_status;
  bit [4:0] irq_unknown;
  bit [4:0] irq_enable;
  bit [31:0] tick_errors;
  bit [31:0] stale_results;
  bit [31:0] bad_results;

  // cells
  cal_ref_bank shadow[MaxCells];
  cal_ref_bank active[MaxCells];
  // Feedback settings as taken at each cell's latest tick (new settings reach the feedback rules
  // at the first tick after a swap)
  cal_ref_bank fb_bank[MaxCells];
  bit configured[MaxCells];
  bit pending[MaxCells];
  bit refused[MaxCells];
  bit refused_at_swap[MaxCells];
  bit [3:0] refusal_code[MaxCells];
  bit [31:0] counters[MaxCells][NumCounters];
  bit [3:0] events[MaxCells];
  bit [3:0] events_unknown[MaxCells];
  // The block raises a plan's status bits some cycles after the tick, so a clear of such a bit
  // between the tick and the plan's end leaves it unknown until the plan is over
  longint unsigned stamp;
  longint unsigned irq_clear_stamp[5];
  longint unsigned event_clear_stamp[MaxCells][4];
  int unsigned overflow_open;
  int unsigned cell_overflow_open[MaxCells];
  int unsigned cell_dropped_open[MaxCells];
  bit late_unknown[MaxCells];
  bit [31:0] last_plan_word[MaxCells];
  bit [31:0] last_plan_slot_word[MaxCells];
  cal_ref_plan last_outcome_plan[MaxCells];
  longint unsigned read_cycle;

  // plan outcomes
  cal_outcome_t outcomes[$];
  int unsigned outcome_count[MaxCells];
  int unsigned outcome_history = 4096;

  // run statistics, kept across resets
  longint unsigned stat_plans;
  longint unsigned stat_drop_plans;
  longint unsigned stat_scheduled_drop_plans;
  longint unsigned stat_rollback_plans;
  longint unsigned stat_overflow_plans;

  // A tick that carries a commit swaps in the model at once, in the block only when it is
  // planned. Until we see that plan or a later one, commit and configured bits are not compared.
  bit swap_window[MaxCells];
  int unsigned swap_window_seq[MaxCells];
  bit swap_window_irq[MaxCells];
  // Until the block refuses a swap, the cell's ticks step with the refused bank. The model refuses
  // at once, so a tick inside that window whose feedback settings differ is a hazard.
  cal_ref_bank refused_bank[MaxCells];
  bit refused_open[MaxCells];

  // feedback state; delay lines are keyed by (tick index << 3) | cell
  bit group[MaxCells];
  bit skipping[MaxCells];
  bit [7:0] skip_count[MaxCells];
  bit [15:0] fallback_left[MaxCells];
  longint unsigned tick_index[MaxCells];
  bit switch_due[longint unsigned];
  int unsigned skip_due[longint unsigned];
  bit fallback_due[longint unsigned];

  // plans and streams
  int unsigned tick_seq;
  cal_ref_plan plans[$];
  cal_ref_plan undecided[$];
  cal_ref_plan quiet_plans[$];
  int unsigned proven_seq;
  longint signed lane_last_seq[MaxLanes];
  cal_ref_plan lane_plan[MaxLanes];
  longint signed ce_last_seq;
  cal_ref_plan ce_plan;
  bit outstanding[longint unsigned];
  longint unsigned last_cycle;
  int unsigned history = 32;

  function new(int unsigned num_cells, int unsigned num_lanes, bit cross_carrier,
               int unsigned ids_per_lane, int unsigned job_width);
    this.num_cells = num_cells;
    this.num_lanes = num_lanes;
    this.cross_carrier = cross_carrier;
    this.ids_per_lane = ids_per_lane;
    this.job_width = job_width;
    for (int c = 0; c < MaxCells; c++) begin
      shadow[c] = new();
      active[c] = new();
      fb_bank[c] = new();
      refused_bank[c] = new();
    end
    errors = 0;
    plans_checked = 0;
    jobs_checked = 0;
    ce_checked = 0;
    worst_plan_cycles = 0;
    worst_plan_cell = 0;
    hazards = 0;
    prints = 0;
    stat_plans = 0;
    stat_drop_plans = 0;
    stat_scheduled_drop_plans = 0;
    stat_rollback_plans = 0;
    stat_overflow_plans = 0;
    reset();
  endfunction

  function void reset();
    startup_busy = 0;
    epoch = '0;
    epoch_locked = 0;
    deadline = DeadlineReset;
    cell_active = '0;
    irq_status = '0;
    irq_unknown = '0;
    stamp = 0;
    overflow_open = 0;
    for (int b = 0; b < 5; b++) irq_clear_stamp[b] = 0;
    irq_enable = '0;
    tick_errors = '0;
    stale_results = '0;
    bad_results = '0;
    for (int c = 0; c < MaxCells; c++) begin
      shadow[c].clear();
      active[c].clear();
      fb_bank[c].clear();
      configured[c] = 0;
      pending[c] = 0;
      refused[c] = 0;
      refused_at_swap[c] = 0;
      refusal_code[c] = '0;
      for (int i = 0; i < NumCounters; i++) counters[c][i] = '0;
      events[c] = '0;
      events_unknown[c] = '0;
      cell_overflow_open[c] = 0;
      cell_dropped_open[c] = 0;
      for (int b = 0; b < 4; b++) event_clear_stamp[c][b] = 0;
      late_unknown[c] = 0;
      last_plan_word[c] = '0;
      last_plan_slot_word[c] = '0;
      last_outcome_plan[c] = null;
      outcome_count[c] = 0;
      swap_window[c] = 0;
      swap_window_seq[c] = 0;
      swap_window_irq[c] = 0;
      refused_open[c] = 0;
      group[c] = 0;
      skipping[c] = 0;
      skip_count[c] = '0;
      fallback_left[c] = '0;
      tick_index[c] = 0;
    end
    switch_due.delete();
    skip_due.delete();
    fallback_due.delete();
    plans.delete();
    undecided.delete();
    quiet_plans.delete();
    proven_seq = 0;
    outcomes.delete();
    read_cycle = 0;
    for (int l = 0; l < MaxLanes; l++) begin
      lane_last_seq[l] = -1;
      lane_plan[l] = null;
    end
    ce_last_seq = -1;
    ce_plan = null;
    outstanding.delete();
    last_plan = null;
    pslverr_known = 1;
  endfunction

  // The block drops ticks until its start-up clear is done. The model takes ticks as soon as
  // reset() returns, unless the testbench brackets the clear with set_startup(1) and (0).
  function void set_startup(bit busy);
    startup_busy = busy;
  endfunction

  function bit reduced();
    return job_width != 128;
  endfunction

  function void mismatch(string text);
    errors++;
    if (prints < max_prints) begin
      prints++;
      if (quiet_errors) $display("[cal_ref] mismatch: %s", text);
      else $error("[cal_ref] %s", text);
      if (prints == max_prints) $display("[cal_ref] further mismatches are counted, not printed");
    end
  endfunction

  function void hazard(string text);
    hazards++;
    if (hazards <= 10) $display("[cal_ref] warning: %s", text);
  endfunction

  function void set_irq(int unsigned bit_index);
    irq_status[bit_index] = 1;
  endfunction

  function void count(int unsigned cell_index, int unsigned index, int unsigned amount = 1);
    if (cell_index < num_cells) counters[cell_index][index] += amount;
  endfunction

  function bit irq_expected();
    return |(irq_status & irq_enable);
  endfunction

  // 0 while an enabled status bit depends on timing that the ports do not show
  function bit irq_known();
    if (|(irq_status & irq_enable & ~irq_unknown)) return 1;
    return !(|(irq_unknown & irq_enable));
  endfunction

  function cal_outcome_t expected_outcome(int unsigned cell_index);
    cal_outcome_t outcome = '{default: 0};
    cal_ref_plan plan = last_outcome_plan[cell_index];
    outcome.carrier = cell_index;
    outcome.last_plan = last_plan_word[cell_index];
    outcome.last_plan_slot = last_plan_slot_word[cell_index];
    if (plan == null) return outcome;
    outcome.seq = plan.seq;
    outcome.cell_index = plan.cell_index;
    outcome.frame = plan.frame;
    outcome.slot = plan.slot;
    return outcome;
  endfunction

  // Both registers are written within 16 cycles of the last decision for the cell. A cycle of 0
  // stands for a read long after the plan's last beat.
  function bit outcome_settled(int unsigned cell_index, longint unsigned cycle = 0);
    cal_ref_plan plan = last_outcome_plan[cell_index];
    if (plan == null) return 1;
    if (!plan.decided && (cycle == 0 || plan.has_output())) return 0;
    return cycle == 0 || cycle > plan.decided_cycle + 16;
  endfunction

  function int unsigned pending_plans();
    int unsigned n = 0;
    foreach (plans[i]) if (!plans[i].finalized) n++;
    return n;
  endfunction

  // registers
  extern function bit apb(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                          output bit [31:0] exp_rdata, output bit [31:0] cmp_mask,
                          input longint unsigned cycle = 0);
  extern function bit global_access(bit write, bit [15:0] addr, bit [31:0] wdata,
                                    bit [31:0] bytes, output bit [31:0] exp_rdata,
                                    output bit [31:0] cmp_mask);
  extern function bit cell_access(int unsigned cell_index, int unsigned offset, bit write,
                                  bit [31:0] wdata, bit [3:0] strb, output bit [31:0] exp_rdata,
                                  output bit [31:0] cmp_mask);
  extern function bit counter_access(int unsigned cell_index, int unsigned offset, bit write,
                                     bit [31:0] wdata, bit [3:0] strb,
                                     output bit [31:0] exp_rdata, output bit [31:0] cmp_mask);
  extern function bit [31:0] cell_status(int unsigned cell_index);
  extern function void commit_request(int unsigned cell_index);
  extern function void swap(int unsigned cell_index);
  extern function int unsigned swap_check(int unsigned cell_index);

  // ticks and plans
  extern function bit tick(longint unsigned cycle, bit [2:0] cell_index, bit [9:0] frame,
                           bit [6:0] slot, bit [2:0] numerology);
  extern function void tick_dropped(longint unsigned cycle);
  extern function void feedback_step(int unsigned cell_index);
  extern function cal_ref_plan build_plan(int unsigned cell_index, bit [9:0] frame, bit [6:0] slot,
                                          int unsigned numerology, bit [7:0] active_now);
  extern function void generate_part(cal_ref_plan plan, int unsigned carrier,
                                     int unsigned set_index, bit [MaxCells-1:0] configured_for,
                                     output cal_job_t jobs[$], output longint unsigned cces[$],
                                     output bit empty_level);
  extern function void record_plan(cal_ref_plan plan);
  extern function void resolve_undecided(int unsigned seq, longint unsigned cycle);
  extern function void close_swap_windows(int unsigned seq);

  // results and scoreboard
  extern function void result(longint unsigned cycle, bit [63:0] data);
  extern function void job(longint unsigned cycle, int unsigned lane, bit [127:0] data, bit last);
  extern function void ce(longint unsigned cycle, bit [31:0] data, bit [3:0] keep,
                          bit [15:0] user, bit last);
  extern function cal_ref_plan find_plan(longint signed after_seq, int unsigned cell_index,
                                         bit check_frame, bit [9:0] frame, bit [6:0] slot,
                                         bit want_jobs);
  extern function void observed(cal_ref_plan plan, longint unsigned cycle);
  extern function void settle_quiet_plan(cal_ref_plan plan, longint unsigned cycle);
  extern function void try_finalize(cal_ref_plan plan);
  extern function void finalize(cal_ref_plan plan);
  extern function void settle_status(cal_ref_plan plan);
  extern function void prune();
  extern function void drain_check();
  extern function int unsigned finish();
endclass
