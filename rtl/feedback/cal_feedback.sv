// Feedback unit: decode results, per-cell group and skip state, counters and the interrupt
//
// Results are taken one a cycle and delayed by one cycle, so that each travels beside the tick
// event of its own port cycle. Both then run down one fixed pipeline through the id check at
// the emitter, and at the apply stage the tick steps its cell before the result is applied. Every
// other event input is registered once and counted a cycle later.
module cal_feedback #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship,
    parameter type reg_req_t = cal_pkg::reg_req_t,
    parameter type reg_rsp_t = cal_pkg::reg_rsp_t
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          init_done,
    input  logic                                          res_tvalid,
    output logic                                          res_tready,
    input  logic                 [                  63:0] res_tdata,
    input  logic                 [   cal_pkg::EpochW-1:0] epoch,
    input  logic                 [   cal_pkg::StampW-1:0] deadline,
    input  logic                 [   cal_pkg::StampW-1:0] now,
    input  cal_pkg::cell_cfg_t   [ cal_pkg::MaxCells-1:0] cell_cfg,
    input  cal_pkg::cell_cfg_t   [ cal_pkg::MaxCells-1:0] pending_cfg,
    input  cal_pkg::cal_event_t                           cal_event,
    input  cal_pkg::emit_event_t                          emit_event,
    input  logic                                          plan_sum_valid,
    input  cal_pkg::plan_sum_t                            plan_sum,
    input  logic                                          level_empty_valid,
    input  logic                 [    cal_pkg::CellW-1:0] level_empty_cell,
    input  logic                                          commit_refused_valid,
    input  logic                 [    cal_pkg::CellW-1:0] commit_refused_cell,
    input  logic                                          commit_refused_at_swap,
    output logic                                          ret_valid,
    output cal_pkg::id_ret_t                              ret,
    input  logic                                          ret_rsp_valid,
    input  logic                                          ret_rsp_outstanding,
    output logic                                          snap_valid,
    output logic                 [cal_pkg::QueueIdxW-1:0] snap_index,
    output cal_pkg::cell_state_t                          snap_state,
    input  logic                                          reg_req_valid,
    input  reg_req_t                                      reg_req,
    output logic                                          reg_rsp_valid,
    output reg_rsp_t                                      reg_rsp,
    output logic                                          irq,
    output logic                                          idle
);

  import cal_pkg::*;
  import cal_regs_pkg::*;

  localparam int unsigned NumCells = Cfg.NumCells;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumCellEvents = EventLatePlan + 1;
  localparam int unsigned NumGlobalCounters = 3;
  localparam int unsigned AmountW = CandCntW;

  // From a tick event to its snapshot: p2, p3, p4, apply, snapshot flop
  localparam int unsigned SnapLatency = 5;

  // Counter kinds, in the order of the cell counter block
  localparam int unsigned KindTicks = int'(CntTicks) >> 2;
  localparam int unsigned KindPlannedSlots = int'(CntPlannedSlots) >> 2;
  localparam int unsigned KindKeptCandidates = int'(CntKeptCandidates) >> 2;
  localparam int unsigned KindJobs = int'(CntJobs) >> 2;
  localparam int unsigned KindCeRequests = int'(CntCeRequests) >> 2;
  localparam int unsigned KindDroppedSets = int'(CntDroppedSets) >> 2;
  localparam int unsigned KindCommonOverflows = int'(CntCommonOverflows) >> 2;
  localparam int unsigned KindResultsFound = int'(CntResultsFound) >> 2;
  localparam int unsigned KindSwitches = int'(CntSwitches) >> 2;
  localparam int unsigned KindSkips = int'(CntSkips) >> 2;
  localparam int unsigned KindFallbacks = int'(CntFallbacks) >> 2;
  localparam int unsigned KindLatePlans = int'(CntLatePlans) >> 2;

  localparam int unsigned GlobalTickErrors = (int'(RegTickErrors) - int'(RegTickErrors)) >> 2;
  localparam int unsigned GlobalStaleResults = (int'(RegStaleResults) - int'(RegTickErrors)) >> 2;
  localparam int unsigned GlobalBadResults = (int'(RegBadResults) - int'(RegTickErrors)) >> 2;

  typedef struct packed {
    logic [CellW-1:0] cell_index;
    logic             found;
    indication_e      indication;
  } res_info_t;

  typedef struct packed {
    job_id_t   id;
    res_info_t info;
  } res_head_t;

  function automatic logic [NumCells-1:0] cell_onehot(logic valid, logic [CellW-1:0] cell_index);
    logic [NumCells-1:0] hit;
    for (int c = 0; c < NumCells; c++) begin
      hit[c] = valid && (cell_index == CellW'(c));
    end
    return hit;
  endfunction

  // Result intake
  result_t res_in;
  logic    res_take;

  assign res_in     = result_t'(res_tdata);
  assign res_tready = init_done;
  assign res_take   = res_tvalid && res_tready;

  // Stage p1: the result waits one cycle for the tick event of its port cycle
  logic      res_valid_p1;
  res_head_t res_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_p1 <= 1'b0;
    end else begin
      res_valid_p1 <= res_take;
    end
  end

  always_ff @(posedge clk) begin
    if (res_take) begin
      res_p1.id              <= res_in.id;
      res_p1.info.cell_index <= res_in.cell_index;
      res_p1.info.found      <= res_in.found;
      res_p1.info.indication <= res_in.indication;
    end
  end

  // Settings of an accepted tick
  //
  // A tick that finds a commit pending carries it, and we copy the pending settings it saw (the
  // store keeps the shadow still while a commit is pending). The next tick of the cell takes the
  // copy if a commit is still pending at its acceptance, and the live settings otherwise. That
  // pending commit may already be a newer one, which is why the copy is taken at the carrying tick.
  // A refusal at the swap ends the carry, and wins over a carry of the same cycle, because the tick
  // of that cycle was accepted before the refusal.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fb_settings_t settings_of(cell_cfg_t source);
    fb_settings_t settings;
    settings.switch_delay   = source.switch_delay;
    settings.skip_delay     = source.skip_delay;
    settings.fallback_delay = source.fallback_delay;
    settings.fallback_timer = source.fallback_timer;
    settings.timer_nonzero  = (source.fallback_timer != '0);
    settings.timer_one      = (source.fallback_timer == TimerW'(1));
    settings.skip_duration  = source.skip_duration;
    return settings;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic         [NumCells-1:0] carried;
  fb_settings_t [NumCells-1:0] carry_settings;
  logic         [NumCells-1:0] tick_hit;
  logic                        take_carried;
  fb_settings_t                carried_settings;
  fb_settings_t                tick_settings;
  fb_settings_t                tick_settings_p2;
  fb_settings_t                tick_settings_p3;
  fb_settings_t                tick_settings_p4;
  fb_settings_t                tick_settings_p5;

  assign tick_hit = cell_onehot(cal_event.tick, cal_event.tick_cell);
  assign take_carried = cal_event.tick_commit && (|(carried & tick_hit));

  always_comb begin
    carried_settings = '0;
    for (int c = 0; c < NumCells; c++) begin
      if (tick_hit[c]) begin
        carried_settings = carried_settings | carry_settings[c];
      end
    end
  end

  assign tick_settings = take_carried ? carried_settings
      : settings_of(cell_cfg[cal_event.tick_cell]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carried <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (commit_refused_valid && commit_refused_at_swap
            && commit_refused_cell == CellW'(c)) begin
          carried[c] <= 1'b0;
        end else if (tick_hit[c]) begin
          carried[c] <= cal_event.tick_commit;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCells; c++) begin
      if (tick_hit[c] && cal_event.tick_commit) begin
        carry_settings[c] <= settings_of(pending_cfg[c]);
      end
    end
  end

  // Stages p2 to p4: epoch check, id check at the emitter
  logic                      tick_p2;
  logic                      tick_p3;
  logic                      tick_p4;
  logic      [    CellW-1:0] tick_cell_p2;
  logic      [    CellW-1:0] tick_cell_p3;
  logic      [    CellW-1:0] tick_cell_p4;
  logic      [QueueIdxW-1:0] tick_index_p2;
  logic      [QueueIdxW-1:0] tick_index_p3;
  logic      [QueueIdxW-1:0] tick_index_p4;
  logic                      check_p2;
  logic                      check_p3;
  logic                      check_p4;
  logic                      stale_p2;
  res_info_t                 info_p2;
  res_info_t                 info_p3;
  res_info_t                 info_p4;
  id_ret_t                   ret_p2;
  logic                      epoch_match;

  assign epoch_match = (res_p1.id.epoch == epoch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_p2  <= 1'b0;
      tick_p3  <= 1'b0;
      tick_p4  <= 1'b0;
      check_p2 <= 1'b0;
      check_p3 <= 1'b0;
      check_p4 <= 1'b0;
      stale_p2 <= 1'b0;
    end else begin
      tick_p2  <= cal_event.tick;
      tick_p3  <= tick_p2;
      tick_p4  <= tick_p3;
      check_p2 <= res_valid_p1 && epoch_match;
      check_p3 <= check_p2;
      check_p4 <= check_p3;
      stale_p2 <= res_valid_p1 && !epoch_match;
    end
  end

  always_ff @(posedge clk) begin
    if (cal_event.tick) begin
      tick_cell_p2     <= cal_event.tick_cell;
      tick_index_p2    <= cal_event.tick_slot_index;
      tick_settings_p2 <= tick_settings;
    end
    if (tick_p2) begin
      tick_cell_p3     <= tick_cell_p2;
      tick_index_p3    <= tick_index_p2;
      tick_settings_p3 <= tick_settings_p2;
    end
    if (tick_p3) begin
      tick_cell_p4     <= tick_cell_p3;
      tick_index_p4    <= tick_index_p3;
      tick_settings_p4 <= tick_settings_p3;
    end
    if (res_valid_p1 && epoch_match) begin
      info_p2      <= res_p1.info;
      ret_p2.lane  <= res_p1.id.lane;
      ret_p2.index <= res_p1.id.index;
    end
    if (check_p2) begin
      info_p3 <= info_p2;
    end
    if (check_p3) begin
      info_p4 <= info_p3;
    end
  end

  assign ret_valid = check_p2;
  assign ret       = ret_p2;

  // Stage p5: verdict and cell decode, then apply
  logic                        tick_p5;
  logic        [ NumCells-1:0] tick_hit_p5;
  logic        [QueueIdxW-1:0] tick_index_p5;
  logic        [ NumCells-1:0] found_hit_p5;
  logic                        bad_p5;
  indication_e                 indication_p5;
  logic        [ NumCells-1:0] res_cell_p4;
  logic                        res_good_p4;

  assign res_cell_p4 = cell_onehot(1'b1, info_p4.cell_index);
  assign res_good_p4 = ret_rsp_valid && ret_rsp_outstanding && (|res_cell_p4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_p5      <= 1'b0;
      tick_hit_p5  <= '0;
      found_hit_p5 <= '0;
      bad_p5       <= 1'b0;
    end else begin
      tick_p5      <= tick_p4;
      tick_hit_p5  <= cell_onehot(tick_p4, tick_cell_p4);
      found_hit_p5 <= res_cell_p4 & {NumCells{check_p4 && res_good_p4 && info_p4.found}};
      bad_p5       <= check_p4 && !res_good_p4;
    end
  end

  always_ff @(posedge clk) begin
    if (tick_p4) begin
      tick_index_p5    <= tick_index_p4;
      tick_settings_p5 <= tick_settings_p4;
    end
    if (check_p4) begin
      indication_p5 <= info_p4.indication;
    end
  end

  // Cell state
  logic [NumCells-1:0]               group1;
  logic [NumCells-1:0][SkipDurW-1:0] skip_count;
  logic [NumCells-1:0][  TimerW-1:0] timer;
  logic [NumCells-1:0]               snap_group1;
  logic [NumCells-1:0]               snap_skipping;
  logic [NumCells-1:0]               skipping_captured;
  logic [NumCells-1:0]               switch_taken;
  logic [NumCells-1:0]               skip_taken;
  logic [NumCells-1:0]               fallback_taken;
  logic [NumCells-1:0][        31:0] cell_state_word;

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    cal_fb_cell u_cell (
        .clk              (clk),
        .rst_n            (rst_n),
        .tick             (tick_hit_p5[c]),
        .tick_settings    (tick_settings_p5),
        .result           (found_hit_p5[c]),
        .indication       (indication_p5),
        .group1           (group1[c]),
        .skip_count       (skip_count[c]),
        .timer            (timer[c]),
        .snap_group1      (snap_group1[c]),
        .snap_skipping    (snap_skipping[c]),
        .skipping_captured(skipping_captured[c]),
        .switch_taken     (switch_taken[c]),
        .skip_taken       (skip_taken[c]),
        .fallback_taken   (fallback_taken[c])
    );

    assign cell_state_word[c] = {timer[c], skip_count[c], 6'b0, skipping_captured[c], group1[c]};
  end

  // Snapshot to the calendar
  logic [NumCells-1:0] switch_p6;
  logic [NumCells-1:0] skip_p6;
  logic [NumCells-1:0] fallback_p6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid  <= 1'b0;
      switch_p6   <= '0;
      skip_p6     <= '0;
      fallback_p6 <= '0;
    end else begin
      snap_valid  <= tick_p5;
      switch_p6   <= switch_taken;
      skip_p6     <= skip_taken;
      fallback_p6 <= fallback_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (tick_p5) begin
      snap_index          <= tick_index_p5;
      snap_state.group1   <= MaxCells'(snap_group1);
      snap_state.skipping <= MaxCells'(snap_skipping);
    end
  end

  // Event inputs
  logic                              tick_error_q;
  logic [NumCells-1:0]               plan_hit_q;
  logic [NumLanes-1:0][NumCells-1:0] job_hit_q;
  logic [NumCells-1:0]               ce_hit_q;
  logic [         2:0]               ce_count_q;
  logic [NumCells-1:0]               sum_hit_q;
  logic [NumCells-1:0]               overflow_hit_q;
  logic [CandCntW-1:0]               kept_cands_q;
  logic [ CceCntW-1:0]               kept_cces_q;
  logic [    SetW-1:0]               dropped_sets_q;
  logic [   CellW-1:0]               sum_cell_q;
  logic [  FrameW-1:0]               sum_frame_q;
  logic [   SlotW-1:0]               sum_slot_q;
  logic [NumCells-1:0]               level_empty_hit_q;
  logic                              commit_refused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_error_q      <= 1'b0;
      plan_hit_q        <= '0;
      job_hit_q         <= '0;
      ce_hit_q          <= '0;
      sum_hit_q         <= '0;
      overflow_hit_q    <= '0;
      level_empty_hit_q <= '0;
      commit_refused_q  <= 1'b0;
    end else begin
      tick_error_q <= cal_event.tick_error;
      plan_hit_q   <= cell_onehot(cal_event.plan, cal_event.plan_cell);
      for (int lane = 0; lane < NumLanes; lane++) begin
        job_hit_q[lane] <= cell_onehot(emit_event.job[lane], emit_event.job_cell[lane]);
      end
      ce_hit_q          <= cell_onehot(emit_event.ce, emit_event.ce_cell);
      sum_hit_q         <= cell_onehot(plan_sum_valid, plan_sum.carrier);
      overflow_hit_q    <= cell_onehot(plan_sum_valid && plan_sum.common_overflow,
                                       plan_sum.cell_index);
      level_empty_hit_q <= cell_onehot(level_empty_valid, level_empty_cell);
      commit_refused_q  <= commit_refused_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_event.ce) begin
      ce_count_q <= emit_event.ce_count;
    end
    if (plan_sum_valid) begin
      kept_cands_q   <= plan_sum.kept_cands;
      kept_cces_q    <= plan_sum.kept_cces;
      dropped_sets_q <= plan_sum.dropped_sets;
      sum_cell_q     <= plan_sum.cell_index;
      sum_frame_q    <= plan_sum.frame;
      sum_slot_q     <= plan_sum.slot;
    end
  end

  // Age classes of ticks and plans in flight
  //
  // Stamps wrap every 2^16 cycles, so a plan that waits longer would look young at completion. We
  // follow every accepted tick to its decision, and every plan on to its completion, and mark each
  // once it is 2^15 cycles old (class 0) and once it is 2^16 cycles old (class 1). Marks of a class
  // form a prefix in age order, so one watcher per class only looks at the oldest entry it has not
  // passed. Marks wait 16 cycles past each boundary, so that none lands after a completion that is
  // still on its way from the emitter.
  //
  // The watchers take the stamp at each push and every 2048 cycles after that, and the unit wakes
  // for them only then. A mark can therefore come up to 2048 cycles late, which the windows of
  // 2^14 cycles and more easily absorb.
  localparam int unsigned WaitDepth = 2 * TickQueueDepth;
  localparam int unsigned WaitIdxW = $clog2(WaitDepth);
  localparam int unsigned PlanDepth = 2 ** PlanSeqW;
  localparam int unsigned NumClasses = 2;

  typedef struct packed {
    logic [StampW-1:0]     stamp;
    logic [NumClasses-1:0] old;
  } aged_t;

  aged_t [ WaitDepth-1:0]                 wait_q;
  logic  [  WaitIdxW-1:0]                 wait_head;
  logic  [    WaitIdxW:0]                 wait_count;
  aged_t [ PlanDepth-1:0]                 plan_q;
  logic  [ PlanDepth-1:0]                 plan_complete;
  logic  [  PlanSeqW-1:0]                 plan_head;
  logic  [    PlanSeqW:0]                 plan_count;
  logic                                   wait_push;
  logic                                   wait_pop;
  logic                                   plan_push;
  logic                                   plan_pop;
  logic                                   moved;
  logic  [NumClasses-1:0][    WaitIdxW:0] wait_pass;
  logic  [NumClasses-1:0][    PlanSeqW:0] plan_pass;
  logic  [NumClasses-1:0]                 target_valid_q;
  logic  [NumClasses-1:0]                 target_in_plan_q;
  logic  [NumClasses-1:0][  WaitIdxW-1:0] target_index_q;
  aged_t [NumClasses-1:0]                 target_q;
  logic  [NumClasses-1:0]                 target_complete_q;
  logic  [NumClasses-1:0]                 target_fresh_q;
  logic  [NumClasses-1:0][    StampW-1:0] target_age;
  logic  [NumClasses-1:0]                 target_due;
  logic  [NumClasses-1:0]                 can_advance;
  logic  [NumClasses-1:0]                 advance;
  logic  [NumClasses-1:0]                 mark;
  logic                                   watch_any;
  logic                                   watch_strobe;
  logic                                   watch_seen;
  logic  [    StampW-1:0]                 watch_now;

  assign wait_push = cal_event.tick;
  assign wait_pop = cal_event.decided;
  assign plan_push = cal_event.decided_plan;
  assign plan_pop = (plan_count != '0) && plan_complete[plan_head];
  assign moved = wait_push || wait_pop || plan_pop;
  assign watch_any = (wait_count != '0) || (plan_count != '0);
  assign watch_strobe = watch_any && (now[11] != watch_seen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_seen <= 1'b0;
    end else if (watch_strobe || wait_push) begin
      watch_seen <= now[11];
    end
  end

  always_ff @(posedge clk) begin
    if (watch_strobe || wait_push) begin
      watch_now <= now;
    end
  end

  // Each watcher registers its target and acts on it a cycle later. A target that an entry
  // movement or the watcher's own step may have changed is taken again before it is acted on.
  for (genvar k = 0; k < NumClasses; k++) begin : g_watch
    logic                in_plan;
    logic                in_wait;
    logic [PlanSeqW-1:0] plan_index;
    logic [WaitIdxW-1:0] wait_index;
    logic [  PlanSeqW:0] plan_pass_next;
    logic [  WaitIdxW:0] wait_pass_next;

    assign in_plan = (plan_pass[k] < plan_count);
    assign in_wait = (wait_pass[k] < wait_count);

    always_comb begin
      plan_pass_next = plan_pass[k];
      wait_pass_next = wait_pass[k];
      if (advance[k]) begin
        if (target_in_plan_q[k]) begin
          plan_pass_next = plan_pass[k] + 1'b1;
        end else begin
          wait_pass_next = wait_pass[k] + 1'b1;
        end
      end else begin
        // A marked tick that leaves with a plan stays passed, at the new end of the plans
        if (wait_pop && wait_pass[k] != '0) begin
          wait_pass_next = wait_pass[k] - 1'b1;
        end
        if (wait_pop && wait_pass[k] != '0 && plan_push) begin
          plan_pass_next = plan_pass[k] + 1'b1 - (PlanSeqW + 1)'(plan_pop);
        end else if (plan_pop && plan_pass[k] != '0) begin
          plan_pass_next = plan_pass[k] - 1'b1;
        end
      end
    end

    // The target's place in each list is kept in flops, so the target mux has a flop select
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_pass[k]      <= '0;
        plan_pass[k]      <= '0;
        wait_index        <= '0;
        plan_index        <= '0;
        target_valid_q[k] <= 1'b0;
        target_fresh_q[k] <= 1'b0;
      end else begin
        wait_pass[k]      <= wait_pass_next;
        plan_pass[k]      <= plan_pass_next;
        wait_index        <= wait_head + WaitIdxW'(wait_pop) + wait_pass_next[WaitIdxW-1:0];
        plan_index        <= plan_head + PlanSeqW'(plan_pop) + plan_pass_next[PlanSeqW-1:0];
        target_valid_q[k] <= in_plan || in_wait;
        target_fresh_q[k] <= !moved && !advance[k];
      end
    end

    always_ff @(posedge clk) begin
      target_in_plan_q[k]  <= in_plan;
      target_index_q[k]    <= in_plan ? WaitIdxW'(plan_index) : wait_index;
      target_q[k]          <= in_plan ? plan_q[plan_index] : wait_q[wait_index];
      target_complete_q[k] <= in_plan && plan_complete[plan_index];
    end

    assign target_age[k] = watch_now - target_q[k].stamp;

    if (k == 0) begin : g_class0
      assign target_due[k] = target_age[k][15] && (target_age[k][14:4] != '0);
    end else begin : g_class1
      assign target_due[k] = target_q[k].old[0] && (target_age[k][15:14] == 2'b00)
          && (target_age[k][13:4] != '0);
    end

    assign can_advance[k] = target_valid_q[k] && (target_complete_q[k] || target_due[k]);
    // A watcher also pauses while an entry moves, which keeps its counts simple
    assign advance[k] = can_advance[k] && target_fresh_q[k] && !moved;
    assign mark[k] = advance[k] && !target_complete_q[k];

`ifndef SYNTHESIS
    /* verilator lint_off SYNCASYNCNET */
    assert property (@(posedge clk) disable iff (!rst_n)
                     wait_index == WaitIdxW'(wait_head + wait_pass[k][WaitIdxW-1:0])
                     && plan_index == PlanSeqW'(plan_head + plan_pass[k][PlanSeqW-1:0]));
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_head     <= '0;
      wait_count    <= '0;
      plan_head     <= '0;
      plan_count    <= '0;
      plan_complete <= '0;
    end else begin
      wait_head  <= wait_head + WaitIdxW'(wait_pop);
      wait_count <= wait_count + (WaitIdxW + 1)'(wait_push) - (WaitIdxW + 1)'(wait_pop);
      plan_head  <= plan_head + PlanSeqW'(plan_pop);
      plan_count <= plan_count + (PlanSeqW + 1)'(plan_push) - (PlanSeqW + 1)'(plan_pop);
      if (plan_push) begin
        plan_complete[plan_head+plan_count[PlanSeqW-1:0]] <= 1'b0;
      end
      if (emit_event.plan_done) begin
        plan_complete[emit_event.plan_seq] <= 1'b1;
      end
    end
  end

  // The stamp is taken in the acceptance cycle, one after the port cycle, within the margins
  always_ff @(posedge clk) begin
    if (wait_push) begin
      wait_q[wait_head+wait_count[WaitIdxW-1:0]] <= '{stamp: now, old: '0};
    end
    if (plan_push) begin
      plan_q[plan_head+plan_count[PlanSeqW-1:0]] <= wait_q[wait_head];
    end
    for (int k = 0; k < NumClasses; k++) begin
      if (mark[k] && target_in_plan_q[k]) begin
        plan_q[target_index_q[k][PlanSeqW-1:0]].old[k] <= 1'b1;
      end
      if (mark[k] && !target_in_plan_q[k]) begin
        wait_q[target_index_q[k]].old[k] <= 1'b1;
      end
    end
  end

  // Deadline check at completion
  //
  // The emitter stamps a completion one cycle after the handshake of the last beat, so the wait is
  // finish - arrival - 1, which is finish + ~arrival. The age classes say how often it wrapped.
  logic                  done_q;
  logic [     CellW-1:0] done_cell_q;
  logic [NumClasses-1:0] done_old_q;
  logic [    StampW-1:0] elapsed_q;
  logic                  late;
  logic [  NumCells-1:0] late_hit_q;

  assign late = done_old_q[1] || (done_old_q[0] && elapsed_q[15:14] == 2'b00)
      || (elapsed_q > deadline);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q     <= 1'b0;
      late_hit_q <= '0;
    end else begin
      done_q     <= emit_event.plan_done;
      late_hit_q <= cell_onehot(done_q && late, done_cell_q);
    end
  end

  always_ff @(posedge clk) begin
    if (emit_event.plan_done) begin
      done_cell_q <= emit_event.plan_cell;
      done_old_q  <= plan_q[emit_event.plan_seq].old;
      elapsed_q   <= emit_event.plan_finish + ~emit_event.plan_arrival;
    end
  end

  // Cell counters
  logic [NumCellCounters-1:0][       NumCells-1:0]       bump_hit;
  logic [NumCellCounters-1:0][        AmountW-1:0]       bump_amount;
  logic [NumCellCounters-1:0][       NumCells-1:0][31:0] kind_count;
  logic [       NumCells-1:0][NumCellCounters-1:0][31:0] cell_count;

  always_comb begin
    bump_hit                         = '0;
    bump_amount                      = '0;

    bump_hit[KindTicks]              = tick_hit_p5;
    bump_amount[KindTicks]           = AmountW'(1);
    bump_hit[KindPlannedSlots]       = plan_hit_q;
    bump_amount[KindPlannedSlots]    = AmountW'(1);
    bump_hit[KindKeptCandidates]     = sum_hit_q;
    bump_amount[KindKeptCandidates]  = AmountW'(kept_cands_q);
    bump_hit[KindJobs]               = job_hit_q[0];
    bump_amount[KindJobs]            = AmountW'(1);
    bump_hit[KindCeRequests]         = ce_hit_q;
    bump_amount[KindCeRequests]      = AmountW'(ce_count_q);
    bump_hit[KindDroppedSets]        = sum_hit_q;
    bump_amount[KindDroppedSets]     = AmountW'(dropped_sets_q);
    bump_hit[KindCommonOverflows]    = overflow_hit_q;
    bump_amount[KindCommonOverflows] = AmountW'(1);
    bump_hit[KindResultsFound]       = found_hit_p5;
    bump_amount[KindResultsFound]    = AmountW'(1);
    bump_hit[KindSwitches]           = switch_p6;
    bump_amount[KindSwitches]        = AmountW'(1);
    bump_hit[KindSkips]              = skip_p6;
    bump_amount[KindSkips]           = AmountW'(1);
    bump_hit[KindFallbacks]          = fallback_p6;
    bump_amount[KindFallbacks]       = AmountW'(1);
    bump_hit[KindLatePlans]          = late_hit_q;
    bump_amount[KindLatePlans]       = AmountW'(1);
  end

  for (genvar kind = 0; kind < NumCellCounters; kind++) begin : g_kind
    if (kind == KindJobs && NumLanes > 1) begin : g_lanes
      logic [NumLanes-2:0][AmountW-1:0] lane_amount;

      always_comb begin
        for (int lane = 0; lane < NumLanes - 1; lane++) begin
          lane_amount[lane] = AmountW'(1);
        end
      end

      cal_fb_counter #(
          .NumCells(NumCells),
          .NumPorts(NumLanes),
          .AmountW (AmountW)
      ) u_counter (
          .clk        (clk),
          .rst_n      (rst_n),
          .bump_hit   ({job_hit_q[NumLanes-1:1], bump_hit[kind]}),
          .bump_amount({lane_amount, bump_amount[kind]}),
          .count      (kind_count[kind])
      );
    end else begin : g_single
      cal_fb_counter #(
          .NumCells(NumCells),
          .NumPorts(1),
          .AmountW (AmountW)
      ) u_counter (
          .clk        (clk),
          .rst_n      (rst_n),
          .bump_hit   (bump_hit[kind]),
          .bump_amount(bump_amount[kind]),
          .count      (kind_count[kind])
      );
    end

    for (genvar c = 0; c < NumCells; c++) begin : g_transpose
      assign cell_count[c][kind] = kind_count[kind][c];
    end
  end

  // Global counters
  logic [NumGlobalCounters-1:0]       global_bump;
  logic [NumGlobalCounters-1:0][31:0] global_count;

  always_comb begin
    global_bump                     = '0;
    global_bump[GlobalTickErrors]   = tick_error_q;
    global_bump[GlobalStaleResults] = stale_p2;
    global_bump[GlobalBadResults]   = bad_p5;
  end

  for (genvar index = 0; index < NumGlobalCounters; index++) begin : g_global
    cal_fb_counter #(
        .NumCells(1),
        .NumPorts(1),
        .AmountW (1)
    ) u_counter (
        .clk        (clk),
        .rst_n      (rst_n),
        .bump_hit   (global_bump[index]),
        .bump_amount(1'b1),
        .count      (global_count[index])
    );
  end

  // Interrupt causes and cell events
  logic [NumIrqCauses-1:0]                    irq_set;
  logic [    NumCells-1:0][NumCellEvents-1:0] event_set;
  logic [    NumCells-1:0]                    overflow_hit;
  logic [    NumCells-1:0]                    dropped_hit;

  assign overflow_hit = overflow_hit_q;
  assign dropped_hit  = sum_hit_q & {NumCells{dropped_sets_q != '0}};

  always_comb begin
    irq_set                    = '0;
    irq_set[IrqCommitRefused]  = commit_refused_q;
    irq_set[IrqTickError]      = tick_error_q;
    irq_set[IrqCommonOverflow] = |overflow_hit;
    irq_set[IrqLatePlan]       = |late_hit_q;
    irq_set[IrqBadResult]      = bad_p5;

    for (int c = 0; c < NumCells; c++) begin
      event_set[c]                      = '0;
      event_set[c][EventCommonOverflow] = overflow_hit[c];
      event_set[c][EventSetDropped]     = dropped_hit[c];
      event_set[c][EventLevelEmpty]     = level_empty_hit_q[c];
      event_set[c][EventLatePlan]       = late_hit_q[c];
    end
  end

  // Registers
  logic regs_idle;

  cal_fb_regs #(
      .NumCells (NumCells),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_req_valid (reg_req_valid),
      .reg_req       (reg_req),
      .reg_rsp_valid (reg_rsp_valid),
      .reg_rsp       (reg_rsp),
      .irq_set       (irq_set),
      .event_set     (event_set),
      .last_plan_load(sum_hit_q),
      .last_plan_word({dropped_sets_q, kept_cces_q, kept_cands_q}),
      .last_plan_slot({1'b1, sum_cell_q, 2'b00, sum_frame_q, 9'b0, sum_slot_q}),
      .cell_count    (cell_count),
      .global_count  (global_count),
      .cell_state    (cell_state_word),
      .irq           (irq),
      .idle          (regs_idle)
  );

  // Idle
  logic inputs_arriving;
  logic pipeline_busy;
  logic events_busy;

  assign inputs_arriving = res_take || cal_event.tick || cal_event.tick_error || cal_event.plan
      || cal_event.decided || (|emit_event.job[NumLanes-1:0]) || emit_event.ce
      || emit_event.plan_done || plan_sum_valid || level_empty_valid || commit_refused_valid
      || reg_req_valid || ret_rsp_valid;
  assign pipeline_busy = res_valid_p1 || tick_p2 || tick_p3 || tick_p4 || tick_p5 || check_p2
      || check_p3 || check_p4 || stale_p2 || (|found_hit_p5) || bad_p5 || snap_valid
      || (|switch_p6) || (|skip_p6) || (|fallback_p6);
  assign events_busy = tick_error_q || (|plan_hit_q) || (|job_hit_q) || (|ce_hit_q)
      || (|sum_hit_q) || (|overflow_hit_q) || (|level_empty_hit_q) || commit_refused_q || done_q
      || (|late_hit_q);
  assign idle = !inputs_arriving && !pipeline_busy && !events_busy && regs_idle && !watch_strobe
      && !(|can_advance) && (&target_fresh_q);

  // Inputs that carry nothing for this unit
  logic unused_inputs;

  assign unused_inputs = ^{res_in.reserved, emit_event, plan_sum, cell_cfg, pending_cfg,
      cal_event};

`ifndef SYNTHESIS
  // Checkers sample rst_n in delayed terms, which are not flops of the design
  /* verilator lint_off SYNCASYNCNET */

  // Id check answers exactly two cycles after the request
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> ##IdCheckLatency ret_rsp_valid);
  // The emitter counts on this delay to leave out jobs handed to a lane after the result arrived
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> $past(
      res_take, ResultCheckDelay
  ));
  assert property (@(posedge clk) disable iff (!rst_n) ret_rsp_valid |-> $past(
      ret_valid, IdCheckLatency
  ));

  // One snapshot per tick event, in order
  assert property (@(posedge clk) disable iff (!rst_n) cal_event.tick |-> ##SnapLatency snap_valid);
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |-> $past(
      cal_event.tick, SnapLatency
  ));

  // No result before the store has cleared its tables
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !res_tready);

  // Result stream: valid holds with stable data until taken
  assert property (@(posedge clk) disable iff (!rst_n) res_tvalid && !res_tready |=> res_tvalid);
  assert property (@(posedge clk) disable iff (!rst_n) res_tvalid && !res_tready |=> $stable(
      res_tdata
  ));

  // Ticks and results only name cells of the build, and at most one cell acts at a time
  assert property (@(posedge clk) disable iff (!rst_n) tick_p4 |-> |cell_onehot(
      1'b1, tick_cell_p4
  ));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tick_hit_p5));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(found_hit_p5));
  assert property (@(posedge clk) disable iff (!rst_n) !((|found_hit_p5) && bad_p5));

  // Snapshot bits of cells outside the build stay clear
  if (NumCells < MaxCells) begin : g_snap_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     snap_valid |-> snap_state.group1[MaxCells-1:NumCells] == '0
                     && snap_state.skipping[MaxCells-1:NumCells] == '0);
  end

  // Nothing reaches the idle unit without waking it
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !ret_valid && !snap_valid);

  // Ticks in flight stay within the queue and the evaluator, and plans within the contexts
  assert property (@(posedge clk) disable iff (!rst_n)
                   wait_count <= (WaitIdxW + 1)'(TickQueueDepth + 2));
  assert property (@(posedge clk) disable iff (!rst_n) plan_count < (PlanSeqW + 1)'(PlanDepth));
  assert property (@(posedge clk) disable iff (!rst_n) cal_event.decided |-> wait_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   cal_event.decided_plan |-> cal_event.decided);

  // A completion names a plan in flight that has not completed
  assert property (@(posedge clk) disable iff (!rst_n)
                   emit_event.plan_done
                   |-> (PlanSeqW + 1)'(PlanSeqW'(emit_event.plan_seq - plan_head)) < plan_count
                   && !plan_complete[emit_event.plan_seq]);

  // Watchers never pass the end of their lists
  for (genvar k = 0; k < NumClasses; k++) begin : g_watch_check
    assert property (@(posedge clk) disable iff (!rst_n) plan_pass[k] <= plan_count);
    assert property (@(posedge clk) disable iff (!rst_n) wait_pass[k] <= wait_count);
    assert property (@(posedge clk) disable iff (!rst_n)
                     wait_pass[k] != '0 |-> plan_pass[k] == plan_count);
  end

  cov_stale_result: cover property (@(posedge clk) disable iff (!rst_n) stale_p2);
  cov_bad_result: cover property (@(posedge clk) disable iff (!rst_n) bad_p5);
  cov_late_after_wrap: cover property (@(posedge clk) disable iff (!rst_n)
                                       done_q && done_old_q[1] && !(elapsed_q > deadline));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
