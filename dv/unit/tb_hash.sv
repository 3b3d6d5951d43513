// Unit testbench of the hash engine
`timescale 1ns / 1ps

module tb_hash;
  import cal_pkg::*;

  localparam cal_cfg_t Cfg = CfgFlagship;
  localparam int unsigned Cells = Cfg.NumCells;

  // Clocks and reset
  logic clk;
  logic hash_clk;
  logic rst_n;
  logic hash_en;
  logic hash_en_latched;
  bit   gating_on = 1'b1;

  initial begin
    clk = 1'b0;
    hash_clk = 1'b0;
    hash_en_latched = 1'b1;
  end

  // The gated clock rises in the same step as clk, as behind the latch-and-AND clock gate
  always begin
    #1.176;
    clk = 1'b1;
    hash_clk = hash_en_latched;
    #1.177;
    clk = 1'b0;
    hash_clk = 1'b0;
    hash_en_latched = hash_en;
  end

  // Design under test
  cell_cfg_t [MaxCells-1:0] cell_cfg;
  n_cce_t    [MaxCells-1:0] coreset_n_cce;
  logic                     y_valid;
  logic                     y_ready;
  y_req_t                   y_req;
  logic                     desc_valid;
  logic                     desc_ready;
  desc_t                    desc;
  logic                     cand_valid;
  logic                     cand_ready;
  cand_t                    cand;
  logic                     level_empty_valid;
  logic [CellW-1:0]         level_empty_cell;
  logic                     y_idle;
  logic                     idle;

  cal_hash #(
      .Cfg   (Cfg),
      .desc_t(desc_t),
      .cand_t(cand_t)
  ) u_dut (
      .clk              (hash_clk),
      .rst_n            (rst_n),
      .cell_cfg         (cell_cfg),
      .coreset_n_cce    (coreset_n_cce),
      .y_valid          (y_valid),
      .y_ready          (y_ready),
      .y_req            (y_req),
      .desc_valid       (desc_valid),
      .desc_ready       (desc_ready),
      .desc             (desc),
      .cand_valid       (cand_valid),
      .cand_ready       (cand_ready),
      .cand             (cand),
      .level_empty_valid(level_empty_valid),
      .level_empty_cell (level_empty_cell),
      .y_idle           (y_idle),
      .idle             (idle)
  );

  // Clock enable and port masks as at the top level
  logic y_ready_seen;
  logic desc_ready_seen;
  logic cand_valid_seen;

  assign y_ready_seen = y_ready && hash_en;
  assign desc_ready_seen = desc_ready && hash_en;
  assign cand_valid_seen = cand_valid && hash_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_en <= 1'b1;
    end else begin
      hash_en <= !gating_on || y_valid || desc_valid || !idle;
    end
  end

  // Plans as the calendar and the budget engine send them
  class hash_plan;
    int unsigned     number;
    int unsigned     tag;
    int unsigned     cell_index;
    bit [FrameW-1:0] frame;
    bit [SlotW-1:0]  slot;
    bit              y_needed[NumCoresets];
    desc_t           descs[$];
    bit              y_sent;
    bit              descs_sent;
    int unsigned     descs_expanded;
    int unsigned     items_left;
    bit              done;
  endclass

  typedef struct {
    desc_t       desc;
    int unsigned plan;
    int unsigned serial;
  } desc_rec_t;

  typedef struct {
    cand_t       cand;
    int unsigned plan;
    int unsigned serial;
    int unsigned m;
    bit          last;
  } item_t;

  hash_plan        plans[$];
  int unsigned     desc_plan;
  int unsigned     y_gap_percent = 30;
  int unsigned     desc_gap_percent = 30;
  int unsigned     y_lead_cycles;
  desc_rec_t       desc_queue[$];
  item_t           expected[$];
  longint unsigned y_expected[NumContexts][NumCoresets];
  bit              y_requested[NumContexts][NumCoresets];
  bit              y_flag[MaxCells][NumCoresets];
  int unsigned     level_empty_expected[MaxCells];
  int unsigned     level_empty_seen[MaxCells];
  int unsigned     desc_serial;
  int unsigned     descs_finished;
  longint unsigned first_y_cycle;
  longint unsigned first_desc_cycle;
  bit              level_empty_due;
  logic [CellW-1:0] level_empty_due_cell;

  // Checks and counts
  longint unsigned cycle;
  longint unsigned watchdog_limit;
  longint unsigned last_progress;
  string           test_name;
  int unsigned     checks_passed;
  int unsigned     checks_failed;
  int unsigned     messages_left = 40;
  int unsigned     reset_count;
  bit              just_reset;
  int unsigned     ready_percent = 100;
  bit              finished;

  // Throughput
  longint unsigned first_cand_cycle;
  longint unsigned last_cand_cycle;
  int unsigned     last_cand_serial;
  int unsigned     last_cand_level;
  bit              last_cand_valid;
  longint unsigned cands_seen;
  longint unsigned level_steps;
  longint unsigned level_gaps;
  longint unsigned level_changes;
  longint unsigned level_change_gaps;
  longint unsigned desc_changes;
  longint unsigned desc_change_gaps;

  // Cycle of every output item, candidate or set-end marker
  typedef struct {
    longint unsigned cycle;
    bit              cand;
  } item_seen_t;

  item_seen_t      item_log[$];

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (messages_left > 0) begin
        messages_left--;
        $display("[%0d] CHECK FAILED: %s", cycle, what);
      end
    end
  endfunction

  function automatic void close_test(string reason);
    if (finished) return;
    finished = 1'b1;
    if (reason != "") begin
      checks_failed++;
      $display("[%0d] FAILED: %s", cycle, reason);
    end
    $display("hash %s: %0d plans, %0d descriptors, %0d cycles", test_name, plans.size(),
             desc_serial, cycle);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "hash %s failed", test_name);
    $finish;
  endfunction

  // Reference
  function automatic longint unsigned mod_pow(longint unsigned base, int unsigned exponent,
                                              longint unsigned modulus);
    longint unsigned result = 1 % modulus;
    longint unsigned square = base % modulus;
    for (int unsigned e = exponent; e != 0; e >>= 1) begin
      if (e[0]) result = (result * square) % modulus;
      square = (square * square) % modulus;
    end
    return result;
  endfunction

  // Y_p(n) = A_p^(n+1) * C-RNTI mod D
  function automatic longint unsigned y_of(int unsigned cell_index, int unsigned coreset,
                                           int unsigned slot);
    longint unsigned modulus = longint'(cell_cfg[cell_index].hash_d);
    longint unsigned power = mod_pow(longint'(cell_cfg[cell_index].hash_a[coreset]), slot + 1,
                                     modulus);
    return (power * longint'(cell_cfg[cell_index].c_rnti)) % modulus;
  endfunction

  function automatic int unsigned start_of(longint unsigned y, int unsigned m, int unsigned n,
                                           int unsigned size, int unsigned m_max,
                                           int unsigned n_ci);
    int unsigned positions = n / size;
    return size * int'((y + longint'((m * n) / (size * m_max)) + longint'(n_ci)) % positions);
  endfunction

  function automatic bit expandable(desc_t d);
    return d.common || y_requested[d.tag][d.coreset];
  endfunction

  function automatic void expand(desc_rec_t rec);
    item_t item;
    longint unsigned y;
    int unsigned size;
    int unsigned count = 0;
    y = rec.desc.common ? 0 : y_expected[rec.desc.tag][rec.desc.coreset];
    for (int unsigned level = 0; level < NumLevels; level++) begin
      size = 1 << level;
      if (rec.desc.n_cce / size == 0) continue;
      for (int unsigned m = 0; m < rec.desc.m[level]; m++) begin
        item.cand = '0;
        item.cand.tag = rec.desc.tag;
        item.cand.carrier = rec.desc.carrier;
        item.cand.set = rec.desc.set;
        item.cand.common = rec.desc.common;
        item.cand.occasion = rec.desc.occasion;
        item.cand.level = LevelW'(level);
        item.cand.start = CceW'(start_of(y, m, rec.desc.n_cce, size, rec.desc.m_max[level],
                                         rec.desc.common ? 0 : rec.desc.n_ci));
        item.cand.vids = rec.desc.vids;
        item.plan = rec.plan;
        item.serial = rec.serial;
        item.m = m;
        item.last = 1'b0;
        expected.push_back(item);
        count++;
      end
    end
    if (rec.desc.set_last) begin
      item.cand = '0;
      item.cand.set_end = 1'b1;
      item.cand.tag = rec.desc.tag;
      item.cand.set = rec.desc.set;
      item.cand.common = rec.desc.common;
      item.plan = rec.plan;
      item.serial = rec.serial;
      item.m = 0;
      item.last = 1'b0;
      expected.push_back(item);
      count++;
    end
    if (count == 0) descs_finished++;
    else expected[$].last = 1'b1;
    plans[rec.plan].descs_expanded++;
    plans[rec.plan].items_left += count;
    update_done(rec.plan);
  endfunction

  function automatic void update_done(int unsigned plan);
    if (plans[plan].descs_sent && plans[plan].descs_expanded == plans[plan].descs.size() &&
        plans[plan].items_left == 0)
      plans[plan].done = 1'b1;
  endfunction

  function automatic bit cand_matches(cand_t seen, cand_t want);
    if (want.set_end)
      return seen.set_end && seen.tag == want.tag && seen.set == want.set &&
             seen.common == want.common;
    return seen == want;
  endfunction

  function automatic string cand_text(cand_t c);
    if (c.set_end) return $sformatf("set_end tag %0d set %0d common %0d", c.tag, c.set, c.common);
    return $sformatf("tag %0d carrier %0d set %0d common %0d occ %0d level %0d start %0d vids %04h",
                     c.tag, c.carrier, c.set, c.common, c.occasion, c.level, c.start, c.vids);
  endfunction

  function automatic void flush_model();
    desc_queue.delete();
    expected.delete();
    foreach (plans[i]) plans[i].done = 1'b1;
    foreach (y_requested[t, p]) y_requested[t][p] = 1'b0;
    foreach (y_flag[c, p]) y_flag[c][p] = 1'b0;
    foreach (level_empty_expected[c]) begin
      level_empty_expected[c] = 0;
      level_empty_seen[c] = 0;
    end
    last_cand_valid = 1'b0;
    descs_finished = desc_serial;
    level_empty_due = 1'b0;
  endfunction

  // Descriptors taken at the port whose last item has not yet left
  function automatic int unsigned descs_in_flight();
    return desc_serial - descs_finished;
  endfunction

  // Monitor. Drivers change inputs at the falling edge and learn of their handshakes from
  // y_fired and desc_fired, because in Verilator a task resumed at the rising edge can see
  // values of the same edge.
  bit    y_fired;
  bit    desc_fired;
  bit    cand_stalled;
  cand_t cand_stalled_data;

  always @(posedge clk) begin
    item_t want;
    cycle++;
    y_fired = y_valid && y_ready_seen;
    desc_fired = desc_valid && desc_ready_seen;
    if (!rst_n) begin
      if (y_ready_seen || desc_ready_seen || cand_valid_seen)
        check(1'b0, $sformatf("ready or valid in reset: y_ready %0d desc_ready %0d cand_valid %0d",
                              y_ready_seen, desc_ready_seen, cand_valid_seen));
      cand_stalled = 1'b0;
      level_empty_due = 1'b0;
    end else begin
      if ($isunknown({y_ready, desc_ready, cand_valid, level_empty_valid, idle, y_idle}))
        check(1'b0, "control output unknown");

      // Level-empty pulse in the cycle after the handshake, with the descriptor's cell
      if (level_empty_valid != level_empty_due)
        check(1'b0, $sformatf("level_empty_valid %0d, expected %0d", level_empty_valid,
                              level_empty_due));
      else if (level_empty_due && level_empty_cell != level_empty_due_cell)
        check(1'b0, $sformatf("level_empty_cell %0d, expected %0d", level_empty_cell,
                              level_empty_due_cell));
      level_empty_due = 1'b0;

      // Y requests
      if (y_valid && y_ready_seen) begin
        if (first_y_cycle == 0) first_y_cycle = cycle;
        y_expected[y_req.tag][y_req.coreset] = y_of(y_req.cell_index, y_req.coreset, y_req.slot);
        y_requested[y_req.tag][y_req.coreset] = 1'b1;
        last_progress = cycle;
      end

      // Descriptors
      if (desc_valid && desc_ready_seen) begin
        desc_rec_t rec;
        if (first_desc_cycle == 0) first_desc_cycle = cycle;
        rec.desc = desc;
        rec.plan = desc_plan;
        rec.serial = desc_serial++;
        desc_queue.push_back(rec);
        // One pulse per descriptor with at least one empty level
        for (int unsigned level = 0; level < NumLevels; level++)
          if (desc.m[level] != 0 && desc.n_cce < (1 << level)) begin
            level_empty_expected[desc.cell_index]++;
            level_empty_due = 1'b1;
            level_empty_due_cell = desc.cell_index;
            break;
          end
        last_progress = cycle;
      end
      while (desc_queue.size() != 0 && expandable(desc_queue[0].desc))
        expand(desc_queue.pop_front());

      // Candidates
      if (cand_stalled)
        if (!(cand_valid_seen && cand == cand_stalled_data))
          check(1'b0, "candidate dropped or changed while stalled");
      if (cand_valid_seen && cand_ready) begin
        last_progress = cycle;
        if (expected.size() == 0) begin
          check(1'b0, $sformatf("unexpected %s", cand_text(cand)));
        end else begin
          want = expected.pop_front();
          check(cand_matches(cand, want.cand),
                $sformatf("descriptor %0d m %0d: got %s, expected %s", want.serial, want.m,
                          cand_text(cand), cand_text(want.cand)));
          plans[want.plan].items_left--;
          update_done(want.plan);
          if (want.last) descs_finished++;
          item_log.push_back('{cycle: cycle, cand: !want.cand.set_end});
          if (!want.cand.set_end) begin
            if (last_cand_valid && ready_percent >= 100) begin
              if (last_cand_serial != want.serial) begin
                desc_changes++;
                desc_change_gaps += cycle - last_cand_cycle - 1;
              end else if (last_cand_level != want.cand.level) begin
                level_changes++;
                level_change_gaps += cycle - last_cand_cycle - 1;
              end else begin
                level_steps++;
                if (cycle != last_cand_cycle + 1) level_gaps++;
              end
            end
            if (cands_seen == 0) first_cand_cycle = cycle;
            cands_seen++;
            last_cand_valid = 1'b1;
            last_cand_serial = want.serial;
            last_cand_level = want.cand.level;
            last_cand_cycle = cycle;
          end
        end
      end
      cand_stalled = cand_valid_seen && !cand_ready;
      cand_stalled_data = cand;

      // Level-empty pulses, counted on every clock edge where a consumer could see them
      if (level_empty_valid) level_empty_seen[level_empty_cell]++;
    end

    if (!finished && cycle > watchdog_limit)
      close_test($sformatf("watchdog, %0d cycles", watchdog_limit));
  end

  // Candidate consumer
  always @(negedge clk) begin
    cand_ready = (ready_percent >= 100) || (($urandom % 100) < ready_percent);
  end

  // Drivers
  task automatic send_y(input y_req_t request, input int unsigned run);
    while (!just_reset && y_gap_percent != 0 && ($urandom % 100) < y_gap_percent &&
           run == reset_count)
      @(negedge clk);
    just_reset = 1'b0;
    if (run != reset_count) return;
    y_req = request;
    y_valid = 1'b1;
    do @(negedge clk); while (!y_fired && run == reset_count);
    y_valid = 1'b0;
    y_req = y_req_t'($urandom);
  endtask

  task automatic send_desc(input desc_t value, input int unsigned plan, input int unsigned run);
    while (desc_gap_percent != 0 && ($urandom % 100) < desc_gap_percent && run == reset_count)
      @(negedge clk);
    if (run != reset_count) return;
    desc = value;
    desc_valid = 1'b1;
    desc_plan = plan;
    do @(negedge clk); while (!desc_fired && run == reset_count);
    desc_valid = 1'b0;
    desc = desc_t'($urandom);
  endtask

  // Y requests of plan k go out once plan k-4, the last user of the tag, has drained
  task automatic y_thread(input int unsigned first, input int unsigned run);
    y_req_t request;
    for (int unsigned k = first; k < plans.size() && run == reset_count; k++) begin
      while (k >= first + NumContexts && !plans[k-NumContexts].done && run == reset_count)
        @(negedge clk);
      for (int unsigned p = 0; p < NumCoresets && run == reset_count; p++) begin
        if (!plans[k].y_needed[p]) continue;
        request.tag = TagW'(plans[k].tag);
        request.cell_index = CellW'(plans[k].cell_index);
        request.coreset = CoresetW'(p);
        request.frame = plans[k].frame;
        request.slot = plans[k].slot;
        request.restart = !y_flag[plans[k].cell_index][p] || ($urandom % 8 == 0);
        send_y(request, run);
        if (run == reset_count) y_flag[plans[k].cell_index][p] = 1'b1;
      end
      if (run == reset_count) plans[k].y_sent = 1'b1;
    end
  endtask

  task automatic desc_thread(input int unsigned first, input int unsigned run);
    for (int unsigned k = first; k < plans.size() && run == reset_count; k++) begin
      while (!plans[k].y_sent && run == reset_count) @(negedge clk);
      repeat (y_lead_cycles) @(negedge clk);
      foreach (plans[k].descs[i]) begin
        if (run != reset_count) break;
        send_desc(plans[k].descs[i], k, run);
      end
      if (run == reset_count) begin
        plans[k].descs_sent = 1'b1;
        update_done(k);
      end
    end
  endtask

  // Runs plans first to the end of the list and waits until every one has drained
  task automatic run_plans(input int unsigned first, input longint unsigned max_cycles = 200000);
    int unsigned run = reset_count;
    longint unsigned started = cycle;
    fork
      y_thread(first, run);
      desc_thread(first, run);
    join_none
    last_progress = cycle;
    forever begin
      bit all_done = 1'b1;
      @(negedge clk);
      for (int unsigned k = first; k < plans.size(); k++) all_done &= plans[k].done;
      if (all_done && expected.size() == 0 && desc_queue.size() == 0) break;
      if (cycle - last_progress > 20000 || cycle - started > max_cycles) begin
        for (int unsigned k = first; k < plans.size(); k++)
          if (!plans[k].done)
            $display("%s", $sformatf(
                {"plan %0d: tag %0d, Y sent %0d, descriptors sent %0d, %0d of %0d expanded,",
                 " %0d items left"},
                k, plans[k].tag, plans[k].y_sent, plans[k].descs_sent, plans[k].descs_expanded,
                plans[k].descs.size(), plans[k].items_left));
        if (desc_queue.size() != 0)
          $display("waiting descriptor: tag %0d coreset %0d common %0d, Y requested %0d",
                   desc_queue[0].desc.tag, desc_queue[0].desc.coreset, desc_queue[0].desc.common,
                   y_requested[desc_queue[0].desc.tag][desc_queue[0].desc.coreset]);
        close_test($sformatf("no progress: %0d expected items, %0d descriptors waiting",
                             expected.size(), desc_queue.size()));
      end
    end
    wait fork;
  endtask

  // Waits for both idle outputs, then checks that nothing more comes out
  task automatic settle();
    int unsigned waited = 0;
    while (!(idle && y_idle) && waited < 3000) begin
      @(negedge clk);
      waited++;
    end
    check(idle && y_idle, $sformatf("idle %0d, y_idle %0d after draining", idle, y_idle));
    repeat (8) @(negedge clk);
    check(expected.size() == 0 && !cand_valid_seen, "output after draining");
    foreach (level_empty_expected[c])
      check(level_empty_seen[c] == level_empty_expected[c],
            $sformatf("cell %0d: %0d level_empty pulses, expected %0d", c, level_empty_seen[c],
                      level_empty_expected[c]));
  endtask

  // Reset, asserted at a random point inside a cycle and released at a falling edge after at
  // least one rising edge, as the reset synchronizer gives
  task automatic reset_dut(input int unsigned hold_cycles = 4);
    #(real'($urandom % 2353) / 1000.0);
    rst_n = 1'b0;
    reset_count++;
    flush_model();

    // Upstream units share the reset, so their valids drop with it
    y_valid = 1'b0;
    desc_valid = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    just_reset = 1'b1;
  endtask

  // Configuration
  function automatic void random_cell(int unsigned cell_index);
    cell_cfg_t c;
    logic [223:0] noise;
    int unsigned pick = $urandom % 8;
    noise = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    c = noise[$bits(cell_cfg_t)-1:0];
    c.configured = 1'b1;
    case (pick)
      0: c.hash_d = HashW'(65537);
      1: c.hash_d = HashW'(2);
      2: c.hash_d = HashW'((1 << HashW) - 1);
      3: c.hash_d = HashW'(2 + $urandom % 30);
      default: c.hash_d = HashW'(2 + $urandom % ((1 << HashW) - 2));
    endcase
    for (int unsigned p = 0; p < NumCoresets; p++) begin
      case ($urandom % 16)
        0: c.hash_a[p] = '0;
        1: c.hash_a[p] = 1;
        2, 3: c.hash_a[p] = c.hash_d - 1;
        default: c.hash_a[p] = HashW'($urandom % c.hash_d);
      endcase
    end
    if (pick == 0) begin
      c.hash_a[0] = HashW'(39827);
      c.hash_a[1] = HashW'(39829);
      c.hash_a[2] = HashW'(39839);
    end
    case ($urandom % 12)
      0: c.c_rnti = 16'hFFFF;
      1: c.c_rnti = 16'h0000;
      default: c.c_rnti = 16'($urandom);
    endcase
    c.numerology = 2'($urandom);
    cell_cfg[cell_index] = c;
    for (int unsigned p = 0; p < NumCoresets; p++) y_flag[cell_index][p] = 1'b0;
    random_coresets(cell_index);
  endfunction

  // Stimulus helpers
  bit [FrameW-1:0] cell_frame[MaxCells];
  bit [SlotW-1:0]  cell_slot[MaxCells];

  function automatic int unsigned slots_in_frame(int unsigned cell_index);
    return 10 << cell_cfg[cell_index].numerology;
  endfunction

  function automatic void advance_time(int unsigned cell_index);
    int unsigned per_frame = slots_in_frame(cell_index);
    int unsigned slot = cell_slot[cell_index];
    int unsigned frame = cell_frame[cell_index];
    case ($urandom % 10)
      0, 1, 2, 3: slot = slot + 1;
      4: slot = slot + 2 + $urandom % 9;
      5: slot = $urandom % per_frame;
      6: begin
        frame = frame + 1;
        slot = $urandom % per_frame;
      end
      7: frame = $urandom;
      8: slot = slot;
      default: begin
        frame = frame + 1 + $urandom % 4;
        slot = per_frame - 1 - $urandom % 3;
      end
    endcase
    if (slot >= per_frame) begin
      slot = slot % per_frame;
      frame = frame + 1;
    end
    cell_frame[cell_index] = FrameW'(frame);
    cell_slot[cell_index] = SlotW'(slot);
  endfunction

  function automatic int unsigned random_n_cce();
    case ($urandom % 12)
      0: return 1;
      1: return 2 + $urandom % 3;
      2: return 7 + $urandom % 3;
      3: return 15 + $urandom % 3;
      4: return 16;
      5: return 31 + $urandom % 3;
      6: return 255 + $urandom % 2;
      7: return 48;
      default: return 1 + $urandom % 256;
    endcase
  endfunction

  // N of each CORESET of a cell, as a commit sets it. The Y requests and the descriptors of a
  // cell and CORESET use the same N, and it changes only where the cell settings may change.
  function automatic void random_coresets(int unsigned cell_index, int unsigned lowest = 1);
    for (int unsigned p = 0; p < NumCoresets; p++) begin
      int unsigned n;
      do n = random_n_cce(); while (n < lowest);
      coreset_n_cce[cell_index][p] = NCceW'(n);
    end
  endfunction

  // Three different N values, so that descriptors on different CORESETs of a cell differ in N
  function automatic void distinct_coresets(int unsigned cell_index);
    int unsigned n[NumCoresets];
    for (int unsigned p = 0; p < NumCoresets; p++) begin
      bit repeated;
      do begin
        n[p] = $urandom_range(256, 1);
        repeated = 1'b0;
        for (int unsigned q = 0; q < p; q++) repeated |= n[q] == n[p];
      end while (repeated);
      coreset_n_cce[cell_index][p] = NCceW'(n[p]);
    end
  endfunction

  function automatic desc_t random_desc(hash_plan plan, int unsigned set, bit common);
    desc_t d;
    logic [127:0] noise;
    noise = {$urandom, $urandom, $urandom, $urandom};
    d = noise[$bits(desc_t)-1:0];
    d.tag = TagW'(plan.tag);
    d.cell_index = CellW'(plan.cell_index);
    d.carrier = common ? CellW'(plan.cell_index) : CellW'($urandom);
    d.set = SetW'(set);
    d.common = common;
    d.coreset = CoresetW'($urandom % NumCoresets);
    d.occasion = OccW'($urandom);
    d.n_cce = coreset_n_cce[plan.cell_index][d.coreset];
    d.n_ci = common ? '0 : CellW'($urandom);
    for (int unsigned level = 0; level < NumLevels; level++) begin
      int unsigned m_value;
      int unsigned m_max_value;
      case ($urandom % 6)
        0: m_value = 0;
        1: m_value = 8;
        default: m_value = $urandom % 9;
      endcase
      m_max_value = ($urandom % 3 == 0) ? m_value : m_value + $urandom % (9 - m_value);
      d.m[level] = MW'(m_value);
      d.m_max[level] = MW'(m_max_value);
    end
    d.vids = 16'($urandom);
    if (d.vids == 0) d.vids = 16'h0001;
    d.set_last = 1'b0;
    return d;
  endfunction

  function automatic hash_plan new_plan(int unsigned cell_index);
    hash_plan plan = new();
    plan.number = plans.size();
    plan.tag = plans.size() % NumContexts;
    plan.cell_index = cell_index;
    plan.frame = cell_frame[cell_index];
    plan.slot = cell_slot[cell_index];
    plans.push_back(plan);
    return plan;
  endfunction

  // Adds one set of a plan, with one descriptor per occasion and carrier
  function automatic void add_set(hash_plan plan, desc_t descs[$]);
    foreach (descs[i]) begin
      descs[i].set_last = (i == descs.size() - 1);
      if (!descs[i].common) plan.y_needed[descs[i].coreset] = 1'b1;
      plan.descs.push_back(descs[i]);
    end
  endfunction

  function automatic void random_plan(int unsigned cells_used);
    hash_plan plan;
    desc_t set_descs[$];
    int unsigned cell_index = $urandom % cells_used;
    int unsigned sets = 1 + $urandom % 4;
    advance_time(cell_index);
    plan = new_plan(cell_index);
    for (int unsigned s = 0; s < sets; s++) begin
      bit common = (s == 0) ? ($urandom % 2 == 0) : ($urandom % 5 == 0);
      int unsigned count = 1 + $urandom % 3;
      set_descs.delete();
      for (int unsigned i = 0; i < count; i++) set_descs.push_back(random_desc(plan, s, common));
      add_set(plan, set_descs);
    end
  endfunction

  function automatic desc_t fixed_desc(hash_plan plan, int unsigned set, bit common,
                                       int unsigned coreset, int unsigned n_cce,
                                       bit [NumLevels-1:0][MW-1:0] m,
                                       bit [NumLevels-1:0][MW-1:0] m_max, int unsigned n_ci);
    desc_t d = '0;
    d.tag = TagW'(plan.tag);
    d.cell_index = CellW'(plan.cell_index);
    d.carrier = CellW'(plan.cell_index);
    d.set = SetW'(set);
    d.common = common;
    d.coreset = CoresetW'(coreset);
    d.occasion = OccW'(set);
    d.n_cce = NCceW'(n_cce);
    d.n_ci = CellW'(n_ci);
    d.m = m;
    d.m_max = m_max;
    d.vids = 16'h0003;
    return d;
  endfunction

  // M values per level, L = 16 first as in the packed field
  function automatic bit [NumLevels-1:0][MW-1:0] levels(int unsigned l1, int unsigned l2,
                                                        int unsigned l4, int unsigned l8,
                                                        int unsigned l16);
    return {MW'(l16), MW'(l8), MW'(l4), MW'(l2), MW'(l1)};
  endfunction

  // Tests

  task automatic test_directed();
    hash_plan plan;
    desc_t one[$];
    cell_cfg[0].hash_d = HashW'(65537);
    cell_cfg[0].hash_a[0] = HashW'(39827);
    cell_cfg[0].hash_a[1] = HashW'(39829);
    cell_cfg[0].hash_a[2] = HashW'(39839);
    cell_cfg[0].c_rnti = 16'h4601;
    cell_cfg[0].numerology = 2'd1;
    cell_frame[0] = 10'd17;
    cell_slot[0] = 7'd13;
    coreset_n_cce[0] = {NCceW'(100), NCceW'(256), NCceW'(256)};
    coreset_n_cce[1] = {NCceW'(16), NCceW'(2), NCceW'(48)};
    plan = new_plan(0);

    // Fewer CCE positions than candidates: M = 8, N = 16, L = 4
    one = '{fixed_desc(plan, 0, 1'b1, 0, 16, levels(0, 0, 8, 0, 0), levels(0, 0, 8, 0, 0), 0)};
    add_set(plan, one);

    // floor(N/L) = 1 at every level that has candidates
    one = '{fixed_desc(plan, 1, 1'b1, 1, 1, levels(8, 0, 0, 0, 0), levels(8, 0, 0, 0, 0), 0),
            fixed_desc(plan, 1, 1'b1, 1, 3, levels(0, 8, 0, 0, 0), levels(0, 8, 0, 0, 0), 0),
            fixed_desc(plan, 1, 1'b1, 1, 7, levels(0, 0, 8, 0, 0), levels(0, 0, 8, 0, 0), 0),
            fixed_desc(plan, 1, 1'b1, 1, 15, levels(0, 0, 0, 8, 0), levels(0, 0, 0, 8, 0), 0),
            fixed_desc(plan, 1, 1'b1, 1, 31, levels(0, 0, 0, 0, 8), levels(0, 0, 0, 0, 8), 0)};
    add_set(plan, one);

    // Empty levels, one pulse each, and a set of them alone still ends
    one = '{fixed_desc(plan, 2, 1'b1, 2, 1, levels(0, 2, 2, 2, 2), levels(0, 2, 2, 2, 2), 0),
            fixed_desc(plan, 2, 1'b1, 2, 8, levels(1, 1, 1, 1, 1), levels(1, 1, 1, 1, 1), 0)};
    add_set(plan, one);

    // A set with no candidates at all sends its marker only
    one = '{fixed_desc(plan, 3, 1'b1, 0, 40, levels(0, 0, 0, 0, 0), levels(0, 0, 0, 0, 0), 0)};
    add_set(plan, one);

    // User-specific sets with Y, n_CI, M below Mmax and the largest CORESET
    one = '{fixed_desc(plan, 4, 1'b0, 0, 256, levels(8, 8, 8, 8, 8), levels(8, 8, 8, 8, 8), 0),
            fixed_desc(plan, 4, 1'b0, 1, 256, levels(3, 5, 2, 1, 1), levels(6, 8, 4, 2, 1), 5),
            fixed_desc(plan, 4, 1'b0, 2, 100, levels(6, 6, 6, 4, 2), levels(8, 8, 8, 8, 8), 7)};
    add_set(plan, one);

    // Small CORESETs of another cell
    plan = new_plan(1);
    one = '{fixed_desc(plan, 0, 1'b0, 2, 16, levels(8, 8, 8, 8, 8), levels(8, 8, 8, 8, 8), 3)};
    add_set(plan, one);
    one = '{fixed_desc(plan, 1, 1'b0, 1, 2, levels(8, 8, 8, 8, 8), levels(8, 8, 8, 8, 8), 1)};
    add_set(plan, one);
    run_plans(0);
    settle();
  endtask

  // Y jumps across slots and frames, restarts, swaps and several tags on one CORESET
  task automatic test_y_jumps();
    int unsigned cell_index;
    hash_plan plan;
    desc_t one[$];
    int unsigned first;
    y_req_t request;
    int unsigned slot;
    longint unsigned sent;
    bit [SlotW-1:0] slots[$] = '{7'd0, 7'd1, 7'd2, 7'd5, 7'd79, 7'd79, 7'd3, 7'd4, 7'd40, 7'd1};
    for (int unsigned c = 0; c < Cells; c++) random_cell(c);
    cell_cfg[0].numerology = 2'd3;
    // Every multiplier must stay below the new modulus, as validation would require
    cell_cfg[0].hash_d = HashW'(65537);
    cell_cfg[0].hash_a[0] = HashW'(39827);
    cell_cfg[0].hash_a[1] = HashW'(39829);
    cell_cfg[0].hash_a[2] = HashW'(39839);
    cell_cfg[0].c_rnti = 16'h3A5C;
    coreset_n_cce[0][1] = NCceW'(256);

    // One CORESET of one cell through a slot sequence, frames 5 and 6 and a wrap to 0
    for (int unsigned round = 0; round < 3; round++) begin
      first = plans.size();
      foreach (slots[i]) begin
        cell_slot[0] = slots[i];
        cell_frame[0] = (round == 0) ? 10'd5 : (round == 1) ? 10'd1023 : 10'd0;
        if (i >= 6) cell_frame[0] = cell_frame[0] + 10'd1;
        plan = new_plan(0);
        one = '{fixed_desc(plan, 0, 1'b0, 1, 256, levels(8, 8, 8, 8, 8), levels(8, 8, 8, 8, 8),
                           0)};
        add_set(plan, one);
      end
      y_lead_cycles = (round == 1) ? 600 : 0;
      run_plans(first);
    end
    y_lead_cycles = 0;

    // A swap once y_idle is high must not touch Y values already written
    for (int unsigned round = 0; round < 6; round++) begin
      cell_index = $urandom % 3;
      first = plans.size();
      advance_time(cell_index);
      plan = new_plan(cell_index);
      one = '{fixed_desc(plan, 0, 1'b0, round % 3, coreset_n_cce[cell_index][round % 3],
                         levels(8, 8, 8, 8, 8), levels(8, 8, 8, 8, 8), 0)};
      add_set(plan, one);
      y_thread(first, reset_count);
      while (!y_idle) @(negedge clk);
      random_cell(cell_index);
      cell_cfg[cell_index].c_rnti = ~cell_cfg[cell_index].c_rnti;
      desc_thread(first, reset_count);
      while (!plan.done && !finished) @(negedge clk);
    end

    // Several cells and CORESETs, requests running up to three plans ahead
    first = plans.size();
    for (int unsigned k = 0; k < 120; k++) begin
      cell_index = $urandom % 3;
      advance_time(cell_index);
      plan = new_plan(cell_index);
      for (int unsigned p = 0; p < NumCoresets; p++) begin
        if ($urandom % 2 == 0 && !(p == 2 && plan.descs.size() == 0)) continue;
        one = '{fixed_desc(plan, p, 1'b0, p, coreset_n_cce[cell_index][p],
                           levels(8, 4, 2, 1, 1), levels(8, 4, 2, 1, 1), $urandom % 8)};
        add_set(plan, one);
      end
      if (k % 40 == 39) begin
        run_plans(first);
        settle();
        random_cell($urandom % 3);
        first = plans.size();
      end
    end
    desc_gap_percent = 80;
    run_plans(first);
    settle();

    // A jump by zero or one slot from the stored Y takes at most one multiply, where a restart
    // from the C-RNTI at slot 40 or later would take six or more. The bound holds one multiply
    // and the HashW cycles of the remainder reduction.
    for (int unsigned round = 0; round < 6; round++) begin
      cell_index = round % 3;
      cell_cfg[cell_index].numerology = 2'd3;
      request = '0;
      request.tag = TagW'(round % NumContexts);
      request.cell_index = CellW'(cell_index);
      request.coreset = CoresetW'(round % NumCoresets);
      request.frame = FrameW'($urandom);
      slot = 40 + $urandom % 39;
      request.slot = SlotW'(slot);
      request.restart = 1'b1;
      y_gap_percent = 0;
      send_y(request, reset_count);
      while (!y_idle) @(negedge clk);
      request.slot = request.slot + SlotW'(round % 2);
      request.restart = 1'b0;
      sent = cycle;
      send_y(request, reset_count);
      while (!y_idle) @(negedge clk);
      check(cycle - sent <= 70, $sformatf("Y jump by %0d slot took %0d cycles", round % 2,
                                          cycle - sent));
      y_flag[cell_index][round % NumCoresets] = 1'b1;
    end
  endtask

  // A user-specific descriptor waits for its Y, and Y requests pass while it waits
  task automatic test_desc_waits_y();
    hash_plan plan;
    desc_t one[$];
    int unsigned first;
    for (int unsigned c = 0; c < Cells; c++) random_cell(c);
    cell_cfg[1].hash_d = HashW'(131071);
    cell_cfg[1].hash_a[2] = HashW'(131070);
    cell_cfg[1].c_rnti = 16'hBEEF;
    coreset_n_cce[1][2] = NCceW'(256);

    // Right behind its request, with an older Y of the same tag still stored
    for (int unsigned round = 0; round < 8; round++) begin
      first = plans.size();
      advance_time(1);
      plan = new_plan(1);
      one = '{fixed_desc(plan, 0, 1'b0, 2, 256, levels(8, 8, 8, 8, 8), levels(8, 8, 8, 8, 8),
                         round % 8)};
      add_set(plan, one);
      y_gap_percent = 0;
      desc_gap_percent = 0;
      run_plans(first);
    end

    // Before any request of its tag since reset, so only the later request can release it
    reset_dut();
    @(negedge clk);
    first = plans.size();
    while (plans.size() % NumContexts != 2) void'(new_plan(0));
    for (int unsigned k = first; k < plans.size(); k++) plans[k].done = 1'b1;
    first = plans.size();
    coreset_n_cce[1][2] = NCceW'(64);
    advance_time(1);
    plan = new_plan(1);
    one = '{fixed_desc(plan, 0, 1'b0, 2, 64, levels(8, 8, 8, 8, 8), levels(8, 8, 8, 8, 8), 2)};
    add_set(plan, one);
    one = '{fixed_desc(plan, 1, 1'b1, 0, 64, levels(2, 2, 2, 2, 2), levels(2, 2, 2, 2, 2), 0)};
    add_set(plan, one);
    fork
      desc_thread_unordered(plan, reset_count);
    join_none
    repeat (400) @(negedge clk);
    check(expected.size() == 0 && !cand_valid_seen, "candidates before the Y request");

    // Requests of other tags and CORESETs are taken while it waits
    begin
      y_req_t request;
      request = '0;
      request.tag = TagW'(3);
      request.cell_index = CellW'(1);
      request.coreset = CoresetW'(2);
      request.frame = plan.frame;
      request.slot = plan.slot;
      request.restart = 1'b1;
      send_y(request, reset_count);
      request.tag = TagW'(2);
      request.coreset = CoresetW'(0);
      send_y(request, reset_count);
      repeat (400) @(negedge clk);
      check(expected.size() == 0 && !cand_valid_seen,
            "candidates released by a request of another tag or CORESET");
      request.coreset = CoresetW'(2);
      send_y(request, reset_count);
    end
    plan.y_sent = 1'b1;
    while (!plan.done && !finished) @(negedge clk);
    wait fork;
    settle();
  endtask

  task automatic desc_thread_unordered(hash_plan plan, input int unsigned run);
    foreach (plan.descs[i]) send_desc(plan.descs[i], plan.number, run);
    plan.descs_sent = 1'b1;
    update_done(plan.number);
  endtask

  // One candidate per cycle with cand_ready held high
  task automatic test_throughput();
    hash_plan plan;
    desc_t one[$];
    for (int unsigned c = 0; c < Cells; c++) random_cell(c);
    ready_percent = 100;
    y_gap_percent = 0;
    desc_gap_percent = 0;
    for (int unsigned c = 0; c < 2; c++)
      coreset_n_cce[c] = {NCceW'(200), NCceW'(256), NCceW'(256)};
    for (int unsigned k = 0; k < 8; k++) begin
      advance_time(k % 2);
      plan = new_plan(k % 2);
      for (int unsigned s = 0; s < 3; s++) begin
        one = '{fixed_desc(plan, s, s == 0, s, coreset_n_cce[k % 2][s], levels(8, 8, 8, 8, 8),
                           levels(8, 8, 8, 8, 8), s),
                fixed_desc(plan, s, s == 0, s, coreset_n_cce[k % 2][s], levels(8, 8, 8, 8, 8),
                           levels(8, 8, 8, 8, 8), s)};
        add_set(plan, one);
      end
    end
    run_plans(0);
    $display("throughput: %0d candidates in %0d cycles", cands_seen,
             last_cand_cycle - first_cand_cycle + 1);
    $display("throughput: %0d steps inside a level, %0d of them with a gap", level_steps,
             level_gaps);
    $display("throughput: %0d level changes, %0d idle cycles at them", level_changes,
             level_change_gaps);
    $display("throughput: %0d descriptor changes, %0d idle cycles at them", desc_changes,
             desc_change_gaps);
    check(level_steps > 1000, "too few same-level steps measured");
    check(level_gaps == 0, $sformatf("%0d gaps inside a level with cand_ready high", level_gaps));
    settle();
  endtask

  // Candidates per cycle with the Y values of a batch of four plans ready before their
  // descriptors, the descriptors sent back to back and cand_ready held high. Every cycle from the
  // first candidate of the batch to its last must carry a candidate or a set-end marker.
  longint unsigned rate_cands;
  longint unsigned rate_items;
  longint unsigned rate_cycles;
  longint unsigned rate_idle;
  int unsigned     rate_descs;

  task automatic run_batch(input int unsigned first);
    int unsigned first_serial = desc_serial;
    bit seen = 1'b0;
    longint unsigned first_cand = 0;
    longint unsigned last_cand = 0;
    longint unsigned cands = 0;
    longint unsigned items = 0;
    longint unsigned span;
    item_log.delete();
    y_thread(first, reset_count);
    while (!y_idle) @(negedge clk);
    desc_thread(first, reset_count);
    for (int unsigned k = first; k < plans.size(); k++)
      while (!plans[k].done && !finished) @(negedge clk);

    foreach (item_log[i]) begin
      if (!item_log[i].cand) continue;
      if (!seen) first_cand = item_log[i].cycle;
      last_cand = item_log[i].cycle;
      seen = 1'b1;
    end
    foreach (item_log[i]) begin
      if (item_log[i].cycle < first_cand || item_log[i].cycle > last_cand) continue;
      items++;
      if (item_log[i].cand) cands++;
    end
    check(seen, "no candidate in the batch");
    if (!seen) return;
    span = last_cand - first_cand + 1;
    if (span != items) begin
      longint unsigned previous = first_cand;
      foreach (item_log[i]) begin
        if (item_log[i].cycle <= first_cand || item_log[i].cycle > last_cand) continue;
        if (item_log[i].cycle != previous + 1)
          $display("idle cycles %0d to %0d", previous + 1, item_log[i].cycle - 1);
        previous = item_log[i].cycle;
      end
    end
    check(span == items, $sformatf(
          "batch of descriptors %0d to %0d: %0d idle cycles between cycles %0d and %0d",
          first_serial, desc_serial - 1, span - items, first_cand, last_cand));
    rate_cands += cands;
    rate_items += items;
    rate_cycles += span;
    rate_idle += span - items;
    rate_descs += desc_serial - first_serial;
  endtask

  function automatic void report_rate(string what);
    $display("%s: %0d candidates and %0d set-end markers of %0d descriptors in %0d cycles", what,
             rate_cands, rate_items - rate_cands, rate_descs, rate_cycles);
    $display("%s: %0.3f candidates and %0.3f items per cycle, %0d idle cycles", what,
             real'(rate_cands) / real'(rate_cycles), real'(rate_items) / real'(rate_cycles),
             rate_idle);
    check(rate_cands > 0 && rate_idle == 0,
          $sformatf("%s: %0d idle cycles inside the batches", what, rate_idle));
  endfunction

  // Descriptors of one throughput set. Small ones each have their own Mmax and the N of their
  // cell and CORESET, new every batch, and some come without items. Single ones carry one
  // candidate each, with their own N, Mmax, level, CORESET and n_CI, several per set so that
  // set-end markers are a small share of the items. Consecutive single descriptors of a plan take
  // turns over the CORESETs of its cell, whose N values differ and change every batch.
  typedef enum {
    RateSmall,
    RateSingle
  } rate_shape_e;

  function automatic void rate_set(input rate_shape_e shape, input hash_plan plan,
                                   input int unsigned set, input int unsigned cell_index,
                                   inout int unsigned turn, output desc_t set_descs[$]);
    desc_t d;
    int unsigned m[NumLevels];
    int unsigned m_max[NumLevels];
    int unsigned total;
    int unsigned level;
    int unsigned top;
    int unsigned parts;
    set_descs.delete();
    if (shape == RateSmall) parts = (set < 2) ? 1 : 1 + $urandom % 4;
    else parts = $urandom_range(8, 2);
    for (int unsigned part = 0; part < parts; part++) begin
      d = random_desc(plan, set, set < 2);
      if (shape == RateSingle) begin
        d.coreset = CoresetW'(turn++ % NumCoresets);
        d.n_cce = coreset_n_cce[cell_index][d.coreset];
        top = 0;
        for (int unsigned l = 1; l < NumLevels; l++) if ((d.n_cce >> l) != 0) top = l;
        level = $urandom_range(top, 0);
        d.m = '0;
        d.m[level] = MW'(1);
        for (int unsigned l = 0; l < NumLevels; l++) d.m_max[l] = MW'($urandom_range(8, 1));
      end else begin
        total = 0;
        for (level = 0; level < NumLevels; level++) begin
          m[level] = ($urandom % 2 == 0) ? 0 : 1 + $urandom % 3;
          m_max[level] = m[level] + $urandom % (9 - m[level]);
          if (m_max[level] == 0) m_max[level] = 1 + $urandom % 8;
          total += m[level];
        end
        if (total == 0) m[2] = 1;
        if (m_max[2] < m[2]) m_max[2] = m[2];
        d.m = levels(m[0], m[1], m[2], m[3], m[4]);
        d.m_max = levels(m_max[0], m_max[1], m_max[2], m_max[3], m_max[4]);
        // Now and then a part without items first, which must cost no cycle
        if ($urandom % 8 == 0) begin
          desc_t none = d;
          none.m = '0;
          if ($urandom % 2 == 0) begin
            none.n_cce = NCceW'(4 + $urandom % 4);
            none.m = levels(0, 0, 0, 2, 2);
          end
          set_descs.push_back(none);
        end
      end
      set_descs.push_back(d);
    end
  endfunction

  // Ten batches of one plan per context. Small descriptors use the first cells with CORESETs
  // drawn anew, single ones alternate between two groups of cells with distinct CORESETs.
  task automatic test_rate(input string what, input rate_shape_e shape);
    hash_plan plan;
    desc_t set_descs[$];
    int unsigned first;
    int unsigned cell_index;
    int unsigned turn = 0;
    for (int unsigned c = 0; c < Cells; c++) random_cell(c);
    ready_percent = 100;
    y_gap_percent = 0;
    desc_gap_percent = 0;
    for (int unsigned batch = 0; batch < 10; batch++) begin
      first = plans.size();
      for (int unsigned k = 0; k < NumContexts; k++) begin
        cell_index = shape == RateSmall ? k : batch % 2 * NumContexts + k;
        advance_time(cell_index);
        if (shape == RateSmall) random_coresets(cell_index, 4);
        else distinct_coresets(cell_index);
        plan = new_plan(cell_index);
        for (int unsigned set = 0; set < 10; set++) begin
          rate_set(shape, plan, set, cell_index, turn, set_descs);
          add_set(plan, set_descs);
        end
      end
      run_batch(first);
    end
    report_rate(what);
    settle();
  endtask

  // The target 1 mix: eight cells of ten sets on three CORESETs, five levels of eight
  // candidates, two common sets first
  task automatic test_throughput_target1();
    int unsigned set_coreset[10] = '{0, 0, 0, 1, 1, 1, 2, 2, 0, 0};
    int unsigned set_coreset_n_cce[NumCoresets] = '{136, 160, 192};
    hash_plan plan;
    desc_t one[$];
    int unsigned first;
    int unsigned cell_index;
    int unsigned coreset;
    for (int unsigned c = 0; c < Cells; c++) begin
      random_cell(c);
      for (int unsigned p = 0; p < NumCoresets; p++)
        coreset_n_cce[c][p] = NCceW'(set_coreset_n_cce[p]);
    end
    ready_percent = 100;
    y_gap_percent = 0;
    desc_gap_percent = 0;
    for (int unsigned batch = 0; batch < Cells / NumContexts; batch++) begin
      first = plans.size();
      for (int unsigned k = 0; k < NumContexts; k++) begin
        cell_index = batch * NumContexts + k;
        advance_time(cell_index);
        plan = new_plan(cell_index);
        for (int unsigned set = 0; set < 10; set++) begin
          coreset = set_coreset[set];
          one = '{fixed_desc(plan, set, set < 2, coreset, set_coreset_n_cce[coreset],
                             levels(8, 8, 8, 8, 8), levels(8, 8, 8, 8, 8), 0)};
          one[0].carrier = CellW'(cell_index);
          add_set(plan, one);
        end
      end
      run_batch(first);
    end
    report_rate("throughput_target1");
    settle();
  endtask

  // Random plans, backpressure on every stream, several cells
  task automatic test_random(input int unsigned plan_count, input bit with_resets);
    int unsigned first = 0;
    int unsigned cells_used = 1 + $urandom % Cells;
    for (int unsigned c = 0; c < Cells; c++) begin
      random_cell(c);
      cell_frame[c] = FrameW'($urandom);
      cell_slot[c] = '0;
    end
    for (int unsigned batch = 0; batch < plan_count / 20; batch++) begin
      ready_percent = (batch % 4 == 0) ? 100 : 10 + $urandom % 90;
      y_gap_percent = $urandom % 60;
      desc_gap_percent = $urandom % 60;
      first = plans.size();
      for (int unsigned k = 0; k < 20; k++) random_plan(cells_used);
      if (with_resets && batch % 2 == 1) begin
        fork
          run_plans(first);
          begin
            repeat (50 + $urandom % 1500) @(negedge clk);
            reset_dut(1 + $urandom % 6);
          end
        join_any
        wait fork;
        // Keep the tags in step with the calendar, which restarts at tag 0 after reset
        while (plans.size() % NumContexts != 0) begin
          hash_plan filler = new_plan(0);
          filler.done = 1'b1;
        end
      end else begin
        run_plans(first);
        settle();
        if ($urandom % 3 == 0) random_cell($urandom % cells_used);
      end
    end
    settle();
  endtask

  // At slot 0, cell 0 gives Y = 0, 131070 (the largest) and 1 on CORESETs 0, 1 and 2, and cell 5
  // gives 131070, 0 and 1
  function automatic void extreme_y_cells();
    int unsigned modulus = (1 << HashW) - 1;
    for (int unsigned c = 0; c < Cells; c++) begin
      random_cell(c);
      cell_slot[c] = '0;
      cell_frame[c] = FrameW'($urandom);
    end
    foreach (cell_cfg[c]) begin
      if (c != 0 && c != 5) continue;
      cell_cfg[c].hash_d = HashW'(modulus);
      cell_cfg[c].c_rnti = 16'd1;
    end
    cell_cfg[0].hash_a[0] = '0;
    cell_cfg[0].hash_a[1] = HashW'(modulus - 1);
    cell_cfg[0].hash_a[2] = HashW'(1);
    cell_cfg[5].hash_a[0] = HashW'(modulus - 1);
    cell_cfg[5].hash_a[1] = '0;
    cell_cfg[5].hash_a[2] = HashW'(1);
    check(y_of(0, 0, 0) == 0 && y_of(0, 1, 0) == modulus - 1 && y_of(0, 2, 0) == 1,
          "cell 0 does not give the intended Y values");
    check(y_of(5, 0, 0) == modulus - 1 && y_of(5, 1, 0) == 0 && y_of(5, 2, 0) == 1,
          "cell 5 does not give the intended Y values");
  endfunction

  // M and Mmax of every level from plain arrays
  function automatic desc_t shaped_desc(hash_plan plan, int unsigned set, bit common,
                                        int unsigned coreset, int unsigned n_cce,
                                        int unsigned m[NumLevels], int unsigned m_max[NumLevels],
                                        int unsigned n_ci);
    bit [NumLevels-1:0][MW-1:0] m_packed;
    bit [NumLevels-1:0][MW-1:0] m_max_packed;
    for (int unsigned level = 0; level < NumLevels; level++) begin
      m_packed[level] = MW'(m[level]);
      m_max_packed[level] = MW'(m_max[level]);
    end
    return fixed_desc(plan, set, common, coreset, n_cce, m_packed, m_max_packed,
                      common ? 0 : n_ci);
  endfunction

  function automatic desc_t busy_desc(hash_plan plan, int unsigned set, bit common,
                                      int unsigned coreset, int unsigned n_ci);
    return fixed_desc(plan, set, common, coreset, 256, levels(8, 8, 8, 8, 8),
                      levels(8, 8, 8, 8, 8), common ? 0 : n_ci);
  endfunction

  // Copies the settings and time of a cell, so that both give the same Y values
  function automatic void copy_cell(int unsigned from, int unsigned to);
    cell_cfg[to] = cell_cfg[from];
    cell_frame[to] = cell_frame[from];
    cell_slot[to] = cell_slot[from];
    for (int unsigned p = 0; p < NumCoresets; p++) y_flag[to][p] = 1'b0;
  endfunction

  // Batches of at most one plan per tag, each plan on its own cell. A plan may set the N values of
  // its cell as it opens, because the batch before has drained and no other plan of the batch
  // uses that cell.
  int unsigned batch_cell[NumContexts] = '{0, 5, 6, 7};

  task automatic open_plan(inout int unsigned first, output hash_plan plan);
    if (plans.size() - first == NumContexts) begin
      run_batch(first);
      first = plans.size();
    end
    plan = new_plan(batch_cell[plans.size() - first]);
  endtask

  task automatic close_batch(inout int unsigned first);
    if (plans.size() != first) run_batch(first);
    first = plans.size();
  endtask

  function automatic void plan_coresets(hash_plan plan, int unsigned n0, int unsigned n1,
                                        int unsigned n2);
    coreset_n_cce[plan.cell_index] = {NCceW'(n2), NCceW'(n1), NCceW'(n0)};
  endfunction

  // Degenerate shapes from the design review, streamed back to back with cand_ready high. Cells 6
  // and 7 give the Y values of cells 0 and 5.
  task automatic test_degenerate();
    hash_plan plan;
    desc_t set_descs[$];
    desc_t d;
    int unsigned m[NumLevels];
    int unsigned m_max[NumLevels];
    int unsigned n_cce[NumCoresets];
    int unsigned first;
    int unsigned size;
    int unsigned level;
    int unsigned count;
    extreme_y_cells();
    copy_cell(0, 6);
    copy_cell(5, 7);
    ready_percent = 100;
    y_gap_percent = 0;
    desc_gap_percent = 0;
    first = plans.size();

    // K = 1 at one level, every n_CI, one plan per N with that N on all three CORESETs. The n_CI
    // of 6 and 7 run on all three Y values.
    for (int unsigned n = 1; n < 32; n++) begin
      level = 0;
      while ((2 << level) <= n) level++;
      open_plan(first, plan);
      plan_coresets(plan, n, n, n);
      set_descs.delete();
      for (int unsigned n_ci = 0; n_ci < 8; n_ci++) begin
        for (int unsigned coreset = 0; coreset < NumCoresets; coreset++) begin
          if (n_ci < 6 && coreset != (n + n_ci) % NumCoresets) continue;
          m = '{default: 0};
          m_max = '{default: 0};
          m[level] = 1 + (n + n_ci + coreset) % 8;
          m_max[level] = (n_ci % 2 == 0) ? m[level] : 8;
          set_descs.push_back(shaped_desc(plan, level, 1'b0, coreset, n, m, m_max, n_ci));
        end
      end
      add_set(plan, set_descs);

      // The review's examples: N = 20 with M16 = 1, and N = 8 to 15 at L = 8
      if (n != 20 && (n < 8 || n > 15)) continue;
      for (int unsigned n_ci = 6; n_ci < 8; n_ci++) begin
        for (int unsigned coreset = 0; coreset < NumCoresets; coreset++) begin
          if (n == 20)
            set_descs = '{fixed_desc(plan, 8, 1'b0, coreset, 20, levels(0, 0, 0, 0, 1),
                                     levels(0, 0, 0, 0, 1), n_ci),
                          fixed_desc(plan, 8, 1'b0, coreset, 20, levels(4, 3, 2, 1, 1),
                                     levels(8, 8, 8, 8, 1), n_ci)};
          else
            set_descs = '{fixed_desc(plan, 9, 1'b0, coreset, n, levels(0, 0, 0, n - 7, 0),
                                     levels(0, 0, 0, 8, 0), n_ci),
                          fixed_desc(plan, 9, 1'b0, coreset, n, levels(8, 8, 8, 8, 0),
                                     levels(8, 8, 8, 8, 0), n_ci)};
          add_set(plan, set_descs);
        end
      end
    end

    // The same shapes in common sets, where Y and n_CI are 0
    open_plan(first, plan);
    for (level = 0; level < NumLevels; level++) begin
      size = 1 << level;
      set_descs.delete();
      for (int unsigned n = size; n < 2 * size; n++) begin
        m = '{default: 0};
        m_max = '{default: 0};
        m[level] = 1 + n % 8;
        m_max[level] = m[level];
        set_descs.push_back(shaped_desc(plan, level, 1'b1, n % NumCoresets, n, m, m_max, 0));
      end
      add_set(plan, set_descs);
    end

    // K = 0 at L = 16: N = 8 with M = 2 at every level, then N = 4 to 15 on every CORESET over
    // twelve plans, with a different N on each CORESET of a plan
    open_plan(first, plan);
    plan_coresets(plan, 8, 8, 8);
    for (int unsigned n_ci = 0; n_ci < 8; n_ci++) begin
      set_descs.delete();
      for (int unsigned coreset = 0; coreset < NumCoresets; coreset++)
        set_descs.push_back(fixed_desc(plan, n_ci, 1'b0, coreset, 8, levels(2, 2, 2, 2, 2),
                                       levels(2, 2, 2, 2, 2), n_ci));
      add_set(plan, set_descs);
    end
    for (int unsigned k = 0; k < 12; k++) begin
      open_plan(first, plan);
      for (int unsigned coreset = 0; coreset < NumCoresets; coreset++)
        n_cce[coreset] = 4 + 3 * (k % 4) + (coreset + k / 4) % NumCoresets;
      plan_coresets(plan, n_cce[0], n_cce[1], n_cce[2]);
      set_descs.delete();
      for (int unsigned coreset = 0; coreset < NumCoresets; coreset++)
        set_descs.push_back(fixed_desc(plan, k % 10, 1'b0, coreset, n_cce[coreset],
                                       levels(2, 2, 2, 2, 2), levels(2, 3, 4, 8, 2),
                                       n_cce[coreset] % 8));
      add_set(plan, set_descs);
    end
    open_plan(first, plan);
    set_descs.delete();
    for (int unsigned n = 4; n < 16; n++)
      set_descs.push_back(fixed_desc(plan, 0, 1'b1, n % NumCoresets, n, levels(2, 2, 2, 2, 2),
                                     levels(2, 2, 2, 2, 2), 0));
    add_set(plan, set_descs);

    // Several empty levels in one descriptor, between busy ones. Shapes with N = 1: candidates
    // at L = 1 only, no candidates but set_last (marker only), and no items at all. In the
    // user-specific plans the CORESETs take turns at N = 256 (busy), N = 1 and N = 2 or 3.
    for (int unsigned k = 0; k < 5; k++) begin
      bit common = (k == 4);
      int unsigned busy = k % NumCoresets;
      int unsigned empty = (k + 1) % NumCoresets;
      int unsigned other = (k + 2) % NumCoresets;
      open_plan(first, plan);
      n_cce[busy] = 256;
      n_cce[empty] = 1;
      n_cce[other] = 2 + k % 2;
      if (!common) plan_coresets(plan, n_cce[0], n_cce[1], n_cce[2]);
      for (int unsigned round = 0; round < 8; round++) begin
        int unsigned n_ci = common ? 0 : 7 - round;
        if (common) begin
          busy = round % NumCoresets;
          empty = busy;
          other = busy;
        end
        set_descs = '{busy_desc(plan, round, common, busy, n_ci),
                      fixed_desc(plan, round, common, empty, 1, levels(3, 1, 2, 4, 8),
                                 levels(8, 1, 2, 4, 8), n_ci),
                      fixed_desc(plan, round, common, empty, 1, levels(0, 8, 8, 8, 8),
                                 levels(0, 8, 8, 8, 8), n_ci),
                      fixed_desc(plan, round, common, empty, 1, levels(0, 1, 1, 1, 1),
                                 levels(0, 1, 1, 1, 1), n_ci),
                      busy_desc(plan, round, common, busy, n_ci),
                      fixed_desc(plan, round, common, other, common ? 2 : n_cce[other],
                                 levels(1, 1, 1, 1, 1), levels(1, 1, 1, 1, 1), n_ci),
                      fixed_desc(plan, round, common, other, common ? 3 : n_cce[other],
                                 levels(0, 2, 2, 2, 2), levels(0, 2, 2, 2, 2), n_ci),
                      busy_desc(plan, round, common, busy, n_ci),
                      fixed_desc(plan, round, common, empty, 1, levels(0, 2, 3, 5, 7),
                                 levels(0, 8, 8, 8, 8), n_ci)};
        add_set(plan, set_descs);
      end
    end

    // Mmax above K, Mmax = 0 at levels without candidates, and M below Mmax
    for (level = 0; level < NumLevels; level++) begin
      size = 1 << level;
      for (int unsigned n = size; n < 2 * size && n <= 256; n += (level < 3) ? 1 : 3) begin
        open_plan(first, plan);
        plan_coresets(plan, n, n, n);
        set_descs.delete();
        for (int unsigned count_m = 1; count_m <= 8; count_m++) begin
          m = '{default: 0};
          m_max = '{default: 0};
          m[level] = count_m;
          m_max[level] = 8;
          set_descs.push_back(shaped_desc(plan, level, 1'b0, count_m % NumCoresets, n, m, m_max,
                                          (n + count_m) % 8));
        end
        add_set(plan, set_descs);
      end
    end

    // M = Mmax = 8 at every level for N = 3, 16, 29 and so on to 107, one N per CORESET
    for (level = 0; level < NumLevels; level++) begin
      m[level] = 8;
      m_max[level] = 8;
    end
    for (int unsigned k = 0; k < 3; k++) begin
      open_plan(first, plan);
      for (int unsigned coreset = 0; coreset < NumCoresets; coreset++)
        n_cce[coreset] = 3 + 13 * (NumCoresets * k + coreset);
      plan_coresets(plan, n_cce[0], n_cce[1], n_cce[2]);
      set_descs.delete();
      for (int unsigned coreset = 0; coreset < NumCoresets; coreset++)
        set_descs.push_back(shaped_desc(plan, 5, 1'b0, coreset, n_cce[coreset], m, m_max,
                                        n_cce[coreset] % 8));
      add_set(plan, set_descs);
    end

    // Mmax = 0 at one level at a time, with N = 200 and N = 37
    foreach (n_cce[i]) n_cce[i] = (i == 0) ? 200 : 37;
    for (int unsigned k = 0; k < 2; k++) begin
      open_plan(first, plan);
      plan_coresets(plan, n_cce[k], n_cce[k], n_cce[k]);
      for (int unsigned zero = 0; zero < NumLevels; zero++) begin
        for (level = 0; level < NumLevels; level++) begin
          m[level] = (level == zero) ? 0 : 1 + (zero + level) % 8;
          m_max[level] = (level == zero) ? 0 : 8;
        end
        set_descs = '{shaped_desc(plan, 6, 1'b0, zero % NumCoresets, n_cce[k], m, m_max,
                                  (k == 0) ? zero : 7)};
        add_set(plan, set_descs);
      end
    end

    // Every level at M = Mmax = 0: without set_last nothing comes out, with it only the marker
    open_plan(first, plan);
    plan_coresets(plan, 256, 64, 256);
    set_descs = '{busy_desc(plan, 7, 1'b0, 0, 3),
                  fixed_desc(plan, 7, 1'b0, 1, 64, '0, '0, 3),
                  busy_desc(plan, 7, 1'b0, 0, 3),
                  fixed_desc(plan, 7, 1'b0, 1, 64, '0, '0, 3)};
    add_set(plan, set_descs);

    // Random M below Mmax in common sets
    open_plan(first, plan);
    for (int unsigned set = 0; set < 10; set++) begin
      set_descs.delete();
      count = 1 + $urandom % 4;
      for (int unsigned part = 0; part < count; part++) begin
        for (level = 0; level < NumLevels; level++) begin
          m_max[level] = $urandom_range(8, 0);
          m[level] = $urandom_range(m_max[level], 0);
        end
        d = shaped_desc(plan, set, 1'b1, $urandom % NumCoresets, random_n_cce(), m, m_max, 0);
        set_descs.push_back(d);
      end
      add_set(plan, set_descs);
    end
    close_batch(first);

    report_rate("degenerate");
    settle();
  endtask

  // Every N from 1 to 256 at every level, with Mmax = M from 1 to 8 rotated over the levels and
  // every n_CI, on six Y values and in common sets. Cells 0 and 5 give Y = 0, 131070 and 1, and
  // cells 1 and 6 the same three random values, so each Y value sits on two CORESETs of every
  // batch. Each batch gives those two CORESETs the next two N values, counted from an offset of
  // the Y value, so 128 batches take every N.
  task automatic test_sweep();
    hash_plan plan;
    desc_t set_descs[$];
    int unsigned m[NumLevels];
    int unsigned first;
    int unsigned n;
    int unsigned cell_index;
    int unsigned modulus = (1 << HashW) - 1;
    int unsigned sweep_cell[NumContexts] = '{0, 5, 1, 6};
    int unsigned y_number[NumContexts][NumCoresets] = '{'{0, 1, 2}, '{1, 0, 2}, '{3, 4, 5},
                                                         '{3, 4, 5}};
    bit swept[6][256];
    int unsigned missed = 0;
    extreme_y_cells();
    cell_cfg[1].hash_d = HashW'(modulus);
    cell_cfg[1].c_rnti = 16'($urandom_range(65535, 1));
    for (int unsigned p = 0; p < NumCoresets; p++)
      cell_cfg[1].hash_a[p] = HashW'($urandom_range(modulus - 2, 2));
    cell_slot[1] = SlotW'($urandom % slots_in_frame(1));
    copy_cell(1, 6);
    for (int unsigned p = 0; p < NumCoresets; p++)
      $display("sweep: cells 1 and 6 CORESET %0d have Y %0d", p, y_of(1, p, cell_slot[1]));
    ready_percent = 100;
    y_gap_percent = 0;
    desc_gap_percent = 0;

    for (int unsigned batch = 0; batch < 128; batch++) begin
      first = plans.size();
      for (int unsigned k = 0; k < NumContexts; k++) begin
        cell_index = sweep_cell[k];
        plan = new_plan(cell_index);
        for (int unsigned coreset = 0; coreset < NumCoresets; coreset++) begin
          n = 1 + (2 * batch + k % 2 + 43 * y_number[k][coreset]) % 256;
          coreset_n_cce[cell_index][coreset] = NCceW'(n);
          swept[y_number[k][coreset]][n-1] = 1'b1;
          set_descs.delete();
          for (int unsigned base = 0; base < 8; base++) begin
            for (int unsigned level = 0; level < NumLevels; level++)
              m[level] = 1 + (base + level) % 8;
            for (int unsigned n_ci = 0; n_ci < 8; n_ci++)
              set_descs.push_back(shaped_desc(plan, coreset, 1'b0, coreset, n, m, m, n_ci));
          end
          add_set(plan, set_descs);
        end
      end
      run_batch(first);
    end
    foreach (swept[y, i]) if (!swept[y][i]) missed++;
    check(missed == 0, $sformatf("%0d pairs of Y value and N not swept", missed));

    // Common sets, where Y and n_CI are 0
    first = plans.size();
    plan = new_plan(2);
    for (n = 1; n <= 256; n++) begin
      set_descs.delete();
      for (int unsigned base = 0; base < 8; base++) begin
        for (int unsigned level = 0; level < NumLevels; level++) m[level] = 1 + (base + level) % 8;
        set_descs.push_back(shaped_desc(plan, n % 10, 1'b1, 2, n, m, m, 0));
      end
      add_set(plan, set_descs);
    end
    run_batch(first);

    report_rate("sweep");
    settle();
  endtask

  // Reset while every stage of the engine holds a descriptor, with the stream stalled or
  // running, then traffic from the first cycle after reset
  task automatic test_reset_full();
    hash_plan plan;
    desc_t set_descs[$];
    desc_t d;
    y_req_t request;
    int unsigned first;
    int unsigned cell_index;
    int unsigned coreset;
    int unsigned small_coreset;
    int unsigned waited;
    int unsigned in_flight_at_reset;
    longint unsigned released;
    // Port register, two queue entries, 11 set-up stages and the stream's descriptor register
    int unsigned capacity = 15;
    for (int unsigned c = 0; c < Cells; c++) random_cell(c);
    for (int unsigned round = 0; round < 12; round++) begin
      bit stalled = (round % 2 == 0);

      // Fill: busy descriptors, some with an empty level, marked by their vids. In the
      // user-specific sets those come from the one CORESET of N = 8 to 15.
      first = plans.size();
      cell_index = $urandom % Cells;
      advance_time(cell_index);
      small_coreset = $urandom % NumCoresets;
      for (int unsigned p = 0; p < NumCoresets; p++)
        coreset_n_cce[cell_index][p] = NCceW'((p == small_coreset) ? 8 + $urandom % 8 : 256);
      plan = new_plan(cell_index);
      for (int unsigned set = 0; set < 4; set++) begin
        set_descs.delete();
        for (int unsigned part = 0; part < 10; part++) begin
          if (set == 0) begin
            d = busy_desc(plan, set, 1'b1, $urandom % NumCoresets, 0);
            if (part % 3 == 2) d.n_cce = NCceW'(8 + $urandom % 8);
          end else begin
            coreset = (part % 3 == 2) ? small_coreset
                                      : (small_coreset + 1 + $urandom % 2) % NumCoresets;
            d = busy_desc(plan, set, 1'b0, coreset, $urandom % 8);
            d.n_cce = coreset_n_cce[cell_index][coreset];
          end
          d.vids = 16'hDEAD;
          set_descs.push_back(d);
        end
        add_set(plan, set_descs);
      end
      ready_percent = stalled ? 0 : 100;
      y_gap_percent = 0;
      desc_gap_percent = 0;
      fork
        run_plans(first);
      join_none
      waited = 0;
      while (descs_in_flight() < capacity && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      check(descs_in_flight() >= capacity,
            $sformatf("round %0d: %0d descriptors in flight before the reset, expected %0d",
                      round, descs_in_flight(), capacity));
      if (stalled) repeat ($urandom % 20) @(negedge clk);

      in_flight_at_reset = descs_in_flight();

      // Two or more edges in reset, so the old drivers have let go before it ends
      reset_dut(2 + $urandom % 4);
      released = cycle;
      first_desc_cycle = 0;
      first_y_cycle = 0;
      ready_percent = 100;
      while (plans.size() % NumContexts != 0) begin
        hash_plan filler = new_plan(0);
        filler.done = 1'b1;
      end

      // New plan on tag 0: a common set and a user-specific set on a CORESET of N = 8 to 15.
      // The reset has emptied the engine, so the N may change here.
      cell_index = $urandom % Cells;
      advance_time(cell_index);
      coreset = $urandom % NumCoresets;
      coreset_n_cce[cell_index][coreset] = NCceW'(8 + $urandom % 8);
      plan = new_plan(cell_index);
      set_descs = '{fixed_desc(plan, 0, 1'b1, $urandom % NumCoresets, 1 + $urandom % 256,
                               levels(2, 2, 2, 2, 2), levels(4, 4, 4, 4, 4), 0)};
      add_set(plan, set_descs);
      set_descs = '{busy_desc(plan, 1, 1'b0, coreset, $urandom % 8),
                    fixed_desc(plan, 1, 1'b0, coreset, coreset_n_cce[cell_index][coreset],
                               levels(1, 2, 3, 4, 5), levels(8, 8, 8, 8, 8), $urandom % 8),
                    busy_desc(plan, 1, 1'b0, coreset, $urandom % 8)};
      set_descs[0].n_cce = coreset_n_cce[cell_index][coreset];
      set_descs[2].n_cce = coreset_n_cce[cell_index][coreset];
      add_set(plan, set_descs);
      request = '0;
      request.tag = TagW'(plan.tag);
      request.cell_index = CellW'(cell_index);
      request.coreset = CoresetW'(coreset);
      request.frame = plan.frame;
      request.slot = plan.slot;
      request.restart = 1'b1;

      // First access: Y request and common descriptor together, a user-specific descriptor
      // ahead of its Y request, or the Y request alone
      case (round % 3)
        0: begin
          fork
            send_y(request, reset_count);
            send_desc(plan.descs[0], plan.number, reset_count);
          join
          for (int unsigned i = 1; i < plan.descs.size(); i++)
            send_desc(plan.descs[i], plan.number, reset_count);
        end
        1: begin
          fork
            for (int unsigned i = 1; i < plan.descs.size(); i++)
              send_desc(plan.descs[i], plan.number, reset_count);
            begin
              repeat (20) @(negedge clk);
              send_y(request, reset_count);
            end
          join
          send_desc(plan.descs[0], plan.number, reset_count);
        end
        default: begin
          send_y(request, reset_count);
          foreach (plan.descs[i]) send_desc(plan.descs[i], plan.number, reset_count);
        end
      endcase
      y_flag[cell_index][coreset] = 1'b1;
      plan.y_sent = 1'b1;
      plan.descs_sent = 1'b1;
      update_done(plan.number);
      wait fork;
      waited = 0;
      while (!plan.done && !finished && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
      check(plan.done, $sformatf("round %0d: plan after the reset did not drain", round));
      settle();
      $display("%s", $sformatf(
               {"reset_full round %0d: %0s stream, %0d descriptors in flight at the reset,",
                " first Y and descriptor taken %0d and %0d cycles after release"},
               round, stalled ? "stalled" : "running", in_flight_at_reset,
               first_y_cycle - released, first_desc_cycle - released));
    end
  endtask

  initial begin
    longint unsigned watchdog_arg;
    int unsigned gating_arg;
    rst_n = 1'b1;
    y_valid = 1'b0;
    desc_valid = 1'b0;
    y_req = '0;
    desc = '0;
    cand_ready = 1'b0;
    cycle = 0;
    for (int unsigned c = 0; c < MaxCells; c++) cell_cfg[c] = '0;
    coreset_n_cce = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed";
    if ($value$plusargs("GATING=%d", gating_arg)) gating_on = (gating_arg != 0);
    watchdog_limit = (test_name == "sweep") ? 4_000_000 : 2_000_000;
    if ($value$plusargs("WATCHDOG=%d", watchdog_arg)) watchdog_limit = watchdog_arg;
    $display("hash %s: watchdog %0d cycles, clock gating %0s", test_name, watchdog_limit,
             gating_on ? "on" : "off");
    for (int unsigned c = 0; c < Cells; c++) random_cell(c);
    flush_model();

    // Power-on reset, asserted before the first clock edge
    #0.1;
    rst_n = 1'b0;
    repeat (4 + $urandom % 8) @(negedge clk);
    rst_n = 1'b1;
    just_reset = 1'b1;

    case (test_name)
      "directed": test_directed();
      "y_jumps": test_y_jumps();
      "desc_waits_y": test_desc_waits_y();
      "throughput": test_throughput();
      "throughput_small": test_rate("throughput_small", RateSmall);
      "throughput_single": test_rate("throughput_single", RateSingle);
      "throughput_target1": test_throughput_target1();
      "random": test_random(400, 1'b0);
      "reset_traffic": test_random(300, 1'b1);
      "degenerate": test_degenerate();
      "sweep": test_sweep();
      "reset_full": test_reset_full();
      default: close_test($sformatf("unknown test %s", test_name));
    endcase
    close_test("");
  end

endmodule
