// Top-level testbench for both builds
`timescale 1ns / 1ps

module tb_top;
  import cal_tb_pkg::*;

`ifdef CAL_REDUCED
  localparam int Cells = 1;
  localparam int Lanes = 1;
  localparam int JobWidth = 64;
  localparam int IdsPerLane = 2048;
  localparam bit CrossCarrier = 1'b0;
  localparam string BuildName = "reduced";
`else
  localparam int Cells = 8;
  localparam int Lanes = 2;
  localparam int JobWidth = 128;
  localparam int IdsPerLane = 8192;
  localparam bit CrossCarrier = 1'b1;
  localparam string BuildName = "flagship";
`endif

  logic                           clk;
  logic                           rst_n;
  logic                           test_mode;
  logic [15:0]                    paddr;
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic [31:0]                    pwdata;
  logic [3:0]                     pstrb;
  logic [2:0]                     pprot;
  logic [31:0]                    prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           tick_valid;
  logic [2:0]                     tick_cell;
  logic [9:0]                     tick_frame;
  logic [6:0]                     tick_slot;
  logic [2:0]                     tick_numerology;
  logic [Lanes-1:0]               job_tvalid;
  logic [Lanes-1:0]               job_tready;
  logic [Lanes-1:0][JobWidth-1:0] job_tdata;
  logic [Lanes-1:0]               job_tlast;
  logic                           ce_tvalid;
  logic                           ce_tready;
  logic [31:0]                    ce_tdata;
  logic [3:0]                     ce_tkeep;
  logic [15:0]                    ce_tuser;
  logic                           ce_tlast;
  logic                           res_tvalid;
  logic                           res_tready;
  logic [63:0]                    res_tdata;
  logic                           irq;
  logic [5:0]                     unit_clk_en;

  // Clock, 2.353 ns
  initial clk = 1'b0;
  always begin
    #1.176 clk = 1'b1;
    #1.177 clk = 1'b0;
  end

`ifdef CAL_REDUCED
  cal_reduced u_dut (
`else
  cal_flagship u_dut (
`endif
      .clk            (clk),
      .rst_n          (rst_n),
      .test_mode      (test_mode),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .tick_valid     (tick_valid),
      .tick_cell      (tick_cell),
      .tick_frame     (tick_frame),
      .tick_slot      (tick_slot),
      .tick_numerology(tick_numerology),
      .job_tvalid     (job_tvalid),
      .job_tready     (job_tready),
      .job_tdata      (job_tdata),
      .job_tlast      (job_tlast),
      .ce_tvalid      (ce_tvalid),
      .ce_tready      (ce_tready),
      .ce_tdata       (ce_tdata),
      .ce_tkeep       (ce_tkeep),
      .ce_tuser       (ce_tuser),
      .ce_tlast       (ce_tlast),
      .res_tvalid     (res_tvalid),
      .res_tready     (res_tready),
      .res_tdata      (res_tdata),
      .irq            (irq),
      .unit_clk_en    (unit_clk_en)
  );

  // Bus-functional models

  int unsigned quiet_cycles;
  int unsigned planner_quiet;
  logic units_idle;
  int unsigned plan_backlog;

  cal_apb_manager u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  cal_timing_unit #(
      .Cells(Cells)
  ) u_timing (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick_valid     (tick_valid),
      .tick_cell      (tick_cell),
      .tick_frame     (tick_frame),
      .tick_slot      (tick_slot),
      .tick_numerology(tick_numerology),
      .quiet_cycles   (quiet_cycles),
      .units_idle     (units_idle),
      .dut_ready      (res_tready),
      .backlog        (plan_backlog)
  );

  cal_decode_lanes #(
      .Lanes   (Lanes),
      .JobWidth(JobWidth),
      .Cells   (Cells)
  ) u_lanes (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_tvalid(job_tvalid),
      .job_tready(job_tready),
      .job_tdata (job_tdata),
      .job_tlast (job_tlast),
      .res_tvalid(res_tvalid),
      .res_tready(res_tready),
      .res_tdata (res_tdata),
      .tick_valid(tick_valid),
      .tick_cell (tick_cell),
      .tick_frame(tick_frame),
      .tick_slot (tick_slot)
  );

  cal_estimator u_estimator (
      .clk      (clk),
      .ce_tvalid(ce_tvalid),
      .ce_tready(ce_tready)
  );

  // Checks and counts

  cal_ref_pkg::cal_ref_model model;
  longint unsigned cycle;
  longint unsigned test_start_cycle;
  longint unsigned watchdog_limit;
  string test_name;
  int unsigned checks_passed;
  int unsigned checks_failed;
  int unsigned messages_left = 40;
  bit finished;
  bit abort_test;
  bit reset_seen;
  bit trace;
  longint unsigned trace_from;
  longint unsigned dump_at;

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

  function automatic void note(string what);
    $display("[%0d] %s", cycle, what);
  endfunction

  // Closing line and verdict
  function automatic void close_test(string reason);
    int unsigned model_errors;
    longint unsigned model_checks;
    if (finished) return;
    finished = 1'b1;
    if (reason != "") begin
      checks_failed++;
      $display("[%0d] FAILED: %s", cycle, reason);
      $display("  job_tvalid %b job_tready %b ce_tvalid %b ce_tready %b res_tvalid %b res_tready %b",
               job_tvalid, job_tready, ce_tvalid, ce_tready, res_tvalid, res_tready);
      $display("  pready %b unit_clk_en %b, %0d jobs held in the lanes, %0d plans unfinished",
               pready, unit_clk_en, u_lanes.pending.size(), model.pending_plans());
    end
    model_errors = model.finish();
    model_checks = model.plans_checked + model.jobs_checked + model.ce_checked;
    $display("%s %s: model checked %0d plans, %0d jobs, %0d CE requests, %0d errors", BuildName,
             test_name, model.plans_checked, model.jobs_checked, model.ce_checked,
             model_errors);
    $display("%0d passed, %0d failed", checks_passed + model_checks,
             checks_failed + model_errors);
    if (checks_failed + model_errors != 0)
      $fatal(1, "%s %s failed", BuildName, test_name);
    $finish;
  endfunction

  // Monitor. Every handshake goes to the model in one fixed order per cycle: tick, result,
  // APB, jobs, CE. A register write that completes in the cycle of a tick therefore reaches the
  // model after that tick, which is how we read the specification for a tick sampling
  // CELL_ACTIVE and the pending commit.
  bit dut_up;
  longint unsigned init_drops;
  longint unsigned same_cycle_tick_results;
  longint unsigned ticks_offered;
  longint unsigned ticks_rejected_expected;
  bit [Lanes-1:0] job_stalled;
  logic [Lanes-1:0][JobWidth-1:0] job_stalled_data;
  logic [Lanes-1:0] job_stalled_last;
  bit ce_stalled;
  logic [52:0] ce_stalled_beat;
  int unsigned idle_output_errors;
  int unsigned stream_rule_errors;
  int unsigned unknown_errors;

  // Ticks held back from the model while the tick queue is driven full, and one APB read kept
  // from it to learn how many were dropped
  bit tick_buffer_on;
  longint unsigned buffered_cycle[$];
  bit [22:0] buffered_tick[$];
  bit apb_bypass_next;

  // Back-to-back APB transfers seen at the pins, a setup phase right after a completed access
  bit apb_done_before;
  int unsigned apb_back_to_back_pins;

  // Plan timing seen at the ports, by cell and slot
  longint unsigned plan_tick_cycle[8][128];
  longint unsigned plan_done_cycle[8][128];
  bit plan_open[8][128];
  bit plan_timing_on;

  // Candidate stream from the hash engine into the tracker. The gate-level runs define
  // CAL_GATE_LEVEL, because the flat netlist has no unit hierarchy to probe.
  logic tracker_cand_valid;
  logic tracker_cand_ready;
  logic tracker_set_end;
  // The calendar's cycle stamp, which should stand still in quiet slots
  logic [31:0] stamp_now;
`ifdef CAL_GATE_LEVEL
  assign tracker_cand_valid = 1'b0;
  assign tracker_cand_ready = 1'b0;
  assign tracker_set_end = 1'b0;
  assign stamp_now = '0;
`else
  assign tracker_cand_valid = u_dut.u_top.u_tracker.cand_valid;
  assign tracker_cand_ready = u_dut.u_top.u_tracker.cand_ready;
  assign tracker_set_end = u_dut.u_top.u_tracker.cand.set_end;
  assign stamp_now = 32'(u_dut.u_top.now);
`endif

  // Handshakes counted while the probe is on, between the first and the last of a window
  bit tracker_probe_on;
  longint unsigned tracker_first;
  longint unsigned tracker_last;
  longint unsigned tracker_items;
  longint unsigned tracker_candidates;

  // Clock enable duty
  bit duty_on;
  longint unsigned duty_cycles;
  longint unsigned duty_count[7];
  longint unsigned stamp_steps;
  logic [31:0] stamp_before;
  longint unsigned test_mode_enable_errors;

  always @(posedge clk) begin
    bit [31:0] exp_rdata;
    bit [31:0] cmp_mask;
    bit exp_error;
    bit tick_seen;
    bit [127:0] wide;
    int unsigned job_cell;
    int unsigned job_slot;

    tick_seen = 1'b0;
    if (psel && !penable && apb_done_before) apb_back_to_back_pins++;
    apb_done_before = psel && penable && pready === 1'b1;
    if (trace_from != 0 && cycle == trace_from) trace = 1'b1;
    if (dump_at != 0 && cycle == dump_at) dump_config();
    if (!reset_seen) begin
      // nothing is defined before the first reset
    end else if (!rst_n) begin
      // Reset drops unsent beats, so nothing stalled is carried over
      dut_up = 1'b0;
      job_stalled = '0;
      ce_stalled = 1'b0;
      if (|job_tvalid || ce_tvalid || pready || res_tready) idle_output(1'b1);
    end else begin
      if (res_tready) dut_up = 1'b1;
      if (!dut_up && (|job_tvalid || ce_tvalid || pready)) idle_output(1'b0);
      if (dut_up && $isunknown({job_tvalid, ce_tvalid, res_tready, pready, irq, unit_clk_en}))
        unknown_errors++;

      // Ticks
      if (tick_valid) begin
        ticks_offered++;
        tick_seen = 1'b1;
        if (dut_up && tick_buffer_on) begin
          buffered_cycle.push_back(cycle);
          buffered_tick.push_back({tick_cell, tick_frame, tick_slot, tick_numerology});
        end else if (dut_up) begin
          if (!model.tick(cycle, tick_cell, tick_frame, tick_slot, tick_numerology)) begin
            ticks_rejected_expected++;
          end else if (plan_timing_on && tick_cell < 8) begin
            plan_tick_cycle[tick_cell][tick_slot] = cycle;
            plan_done_cycle[tick_cell][tick_slot] = cycle;
            plan_open[tick_cell][tick_slot] = 1'b1;
          end
        end else begin
          model.tick_dropped(cycle);
          init_drops++;
        end
      end

      if (trace && tick_valid)
        note($sformatf("tick cell %0d frame %0d slot %0d numerology %0d%s%s", tick_cell,
                       tick_frame, tick_slot, tick_numerology, dut_up ? "" : " (start-up)",
                       res_tvalid && !res_tready ? " (result waits)" : ""));

      // Results
      if (res_tvalid && res_tready) begin
        if (trace && res_tdata[19])
          note($sformatf("result id 0x%04h cell %0d found %0d indication %0d", res_tdata[15:0],
                         res_tdata[18:16], res_tdata[19], res_tdata[22:20]));
        model.result(cycle, res_tdata);
        if (tick_seen) same_cycle_tick_results++;
      end

      // APB
      if (psel && penable && pready && apb_bypass_next) begin
        apb_bypass_next = 1'b0;
      end else if (psel && penable && pready) begin
        if (trace)
          note($sformatf("apb %s 0x%04h data 0x%08h strb %b%s", pwrite ? "write" : "read", paddr,
                         pwrite ? pwdata : prdata, pstrb, pslverr ? " pslverr" : ""));
        exp_error = model.apb(pwrite, paddr, pwdata, pstrb, exp_rdata, cmp_mask, cycle);
        check(pslverr == exp_error, $sformatf("%s 0x%04h: pslverr %0d, expected %0d",
                                              pwrite ? "write" : "read", paddr, pslverr,
                                              exp_error));
        if (pwrite || pslverr)
          check(prdata == '0, $sformatf("%s 0x%04h%s: prdata 0x%08h, expected 0",
                                        pwrite ? "write" : "read", paddr,
                                        pslverr ? " with pslverr" : "", prdata));
        if (!pwrite && !exp_error)
          check((prdata & cmp_mask) == (exp_rdata & cmp_mask),
                $sformatf("read 0x%04h: 0x%08h, expected 0x%08h under mask 0x%08h", paddr,
                          prdata, exp_rdata, cmp_mask));
      end

      // Jobs
      for (int l = 0; l < Lanes; l++) begin
        if (job_stalled[l] && (!job_tvalid[l] || job_tdata[l] !== job_stalled_data[l] ||
                               job_tlast[l] !== job_stalled_last[l]))
          stream_rule_errors++;
        if (job_tvalid[l] && job_tready[l]) begin
          if (trace)
            note($sformatf("job lane %0d 0x%032h%s", l, 128'(job_tdata[l]),
                           job_tlast[l] ? " last" : ""));
          model.job(cycle, l, 128'(job_tdata[l]), job_tlast[l]);
          if (plan_timing_on) begin
            wide = 128'(job_tdata[l]);
            job_cell = (JobWidth == 128) ? int'(wide[18:16]) : 0;
            job_slot = (JobWidth == 128) ? int'(wide[101:95]) : int'(wide[53:47]);
            if (plan_open[job_cell][job_slot]) plan_done_cycle[job_cell][job_slot] = cycle;
          end
        end
        job_stalled[l] = job_tvalid[l] && !job_tready[l];
        job_stalled_data[l] = job_tdata[l];
        job_stalled_last[l] = job_tlast[l];
      end

      // CE requests
      if (ce_stalled &&
          (!ce_tvalid || {ce_tdata, ce_tkeep, ce_tuser, ce_tlast} !== ce_stalled_beat))
        stream_rule_errors++;
      if (ce_tvalid && ce_tready) begin
        model.ce(cycle, ce_tdata, ce_tkeep, ce_tuser, ce_tlast);
        if (plan_timing_on && plan_open[ce_tuser[2:0]][ce_tuser[15:9]])
          plan_done_cycle[ce_tuser[2:0]][ce_tuser[15:9]] = cycle;
      end
      ce_stalled = ce_tvalid && !ce_tready;
      ce_stalled_beat = {ce_tdata, ce_tkeep, ce_tuser, ce_tlast};
    end

    if (tracker_probe_on && rst_n && unit_clk_en[2] && tracker_cand_valid && tracker_cand_ready)
    begin
      if (tracker_items == 0) tracker_first = cycle;
      tracker_last = cycle;
      tracker_items++;
      if (!tracker_set_end) tracker_candidates++;
    end

    if (|job_tvalid || ce_tvalid) quiet_cycles = 0;
    else if (quiet_cycles < 32'hFFFF_FFFF) quiet_cycles++;
    if (tick_valid || unit_clk_en[3:1] != '0) planner_quiet = 0;
    else if (planner_quiet < 32'hFFFF_FFFF) planner_quiet++;
    units_idle = (unit_clk_en == '0);
    plan_backlog = u_timing.throttle ? model.pending_plans() : 0;

    if (duty_on) begin
      duty_cycles++;
      for (int u = 0; u < 6; u++) if (unit_clk_en[u]) duty_count[u]++;
      if (|unit_clk_en) duty_count[6]++;
      if (stamp_now != stamp_before) stamp_steps++;
    end
    stamp_before = stamp_now;
    if (test_mode && rst_n && dut_up && unit_clk_en !== 6'h3F) test_mode_enable_errors++;

    if (!finished && cycle - test_start_cycle > watchdog_limit)
      close_test($sformatf("watchdog, %0d cycles", watchdog_limit));
    if (!finished && abort_test) close_test("an APB access did not complete");

    cycle++;
  end

  // Hands the held ticks to the model in order, the first ones accepted and the rest dropped
  function automatic void replay_ticks(int unsigned accepted);
    foreach (buffered_cycle[i]) begin
      bit [22:0] t = buffered_tick[i];
      if (i < accepted) void'(model.tick(buffered_cycle[i], t[22:20], t[19:10], t[9:3], t[2:0]));
      else model.tick_dropped(buffered_cycle[i]);
    end
    buffered_cycle.delete();
    buffered_tick.delete();
  endfunction

  function automatic void idle_output(bit in_reset);
    if (idle_output_errors++ < 4)
      note($sformatf("%s: job_tvalid %b ce_tvalid %b pready %b res_tready %b",
                     in_reset ? "in reset" : "in start-up", job_tvalid, ce_tvalid, pready,
                     res_tready));
  endfunction

  // Reset, asserted at a random point inside a cycle and released likewise. The power-on reset
  // falls between 0.1 ns and the first clock edge, and test mode is dropped 50 ps after it, once
  // the synchronizer's own flops are cleared.
  task automatic reset_dut(input int unsigned hold_cycles = 6, input bit before_first_edge = 1'b0);
    if (before_first_edge) #(0.1 + real'($urandom % 1000) / 1000.0);
    else #(real'($urandom % 2353) / 1000.0);
    rst_n = 1'b0;
    reset_seen = 1'b1;
    model.reset();
    note($sformatf("reset asserted at %0t", $realtime));
    if (before_first_edge) #0.05 test_mode = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    #(real'($urandom % 2353) / 1000.0);
    rst_n = 1'b1;
    note($sformatf("reset released at %0t", $realtime));
    @(posedge clk);
  endtask

  // Waits for the end of the start-up clear, seen as res_tready rising
  task automatic wait_up();
    while (!dut_up) @(posedge clk);
  endtask

  // Test processes start once the main process has reset the design
  bit test_started;
  bit test_claimed;
  string test_randstate;

  `include "cal_firmware.svh"
  `include "cal_tests.svh"

  initial begin
    longint unsigned watchdog_arg;

    // Reset starts released and test mode passes the pin around the synchronizer, so that the
    // first assertion is an edge at every flop. The synchronizer's output can start low, and the
    // flops below it would then keep their random start values until the first clock edge.
    rst_n = 1'b1;
    test_mode = 1'b1;
    cycle = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_one_cell";
    trace = $test$plusargs("TRACE");
    if ($value$plusargs("TRACE_FROM=%d", trace_from)) trace = 1'b0;
    void'($value$plusargs("DUMP_AT=%d", dump_at));
    model = new(Cells, Lanes, CrossCarrier, IdsPerLane, JobWidth);

    // Mismatches are printed and counted, and the verdict comes once at the end, because one
    // simulator stops at the first $error.
    model.quiet_errors = 1'b1;
    watchdog_limit = default_watchdog(test_name);
    if ($value$plusargs("WATCHDOG=%d", watchdog_arg)) watchdog_limit = watchdog_arg;
    $display("%s %s: watchdog %0d cycles", BuildName, test_name, watchdog_limit);

    test_start_cycle = 0;
    fork
      outcome_server();
    join_none
    reset_dut(4 + $urandom % 8, 1'b1);
    test_randstate = process::self().get_randstate();
    test_started = 1'b1;
    @(posedge clk);
    if (!test_claimed) close_test({"no test named ", test_name});
  end

  // One process per test. Verilator builds each process as a function of its own, and one
  // process that called every test made a function too large to compile with optimization.
  // The test takes over the random state of the process above, so that it draws the numbers it
  // drew when that process called it. These processes stand after that one because the simulator
  // seeds static processes in the order they are declared. Verilator draws every process from one
  // generator, so there the stream simply runs on.
`ifdef VERILATOR
`define CAL_TOP_RANDSTATE
`else
`define CAL_TOP_RANDSTATE process::self().set_randstate(test_randstate);
`endif
`define CAL_TOP_TEST(name, call) \
  initial begin \
    wait (test_started); \
    if (test_name == name) begin \
      test_claimed = 1'b1; \
      `CAL_TOP_RANDSTATE \
      call; \
      end_test(); \
    end \
  end

  `CAL_TOP_TEST("smoke_one_cell", test_smoke_one_cell())
  `CAL_TOP_TEST("one_cell_directed", test_one_cell_directed())
  `CAL_TOP_TEST("commit_during_planning", test_commit_during_planning())
  `CAL_TOP_TEST("commit_refusals", test_commit_refusals())
  `CAL_TOP_TEST("reset_traffic", test_reset_traffic())
  `CAL_TOP_TEST("slow_job", test_slow_job())
  `CAL_TOP_TEST("eight_cells", test_eight_cells())
  `CAL_TOP_TEST("cross_carrier", test_cross_carrier())
  `CAL_TOP_TEST("feedback_rules", test_feedback_rules())
  `CAL_TOP_TEST("drx_gap", test_drx_gap())
  `CAL_TOP_TEST("bad_results", test_bad_results())
  `CAL_TOP_TEST("target1", test_target1())
  `CAL_TOP_TEST("random_slots", test_random_slots())
  `CAL_TOP_TEST("idle_slots", test_idle_slots())
  `CAL_TOP_TEST("test_mode", test_test_mode())
  `CAL_TOP_TEST("y_restart", test_y_restart())
  `CAL_TOP_TEST("sched_limits_example", test_sched_limits_example())
  `CAL_TOP_TEST("sched_identical_carriers", test_sched_identical_carriers())
  `CAL_TOP_TEST("sched_shared_rollback", test_sched_shared_rollback())
  `CAL_TOP_TEST("sched_common_overflow", test_sched_common_overflow())
  `CAL_TOP_TEST("sched_zero_limits", test_sched_zero_limits())
  `CAL_TOP_TEST("sched_p2", test_sched_p2())
  `CAL_TOP_TEST("sched_own_absent", test_sched_own_absent())
  `CAL_TOP_TEST("sched_own_overflow_mmax", test_sched_own_overflow_mmax())
  `CAL_TOP_TEST("small_parts_burst", test_small_parts_burst())
  `CAL_TOP_TEST("p1_consecutive", test_p1_consecutive())
  `CAL_TOP_TEST("settings_queue", test_settings_queue())
  `CAL_TOP_TEST("late_order", test_late_order())
  `CAL_TOP_TEST("id_exhaustion", test_id_exhaustion())
  `CAL_TOP_TEST("active_mid_plan", test_active_mid_plan())
  `CAL_TOP_TEST("reserved_bits", test_reserved_bits())
  `CAL_TOP_TEST("ce_before_jobs", test_ce_before_jobs())
  `CAL_TOP_TEST("lane_choice", test_lane_choice())
`undef CAL_TOP_TEST
`undef CAL_TOP_RANDSTATE

  // Cover points of the test plan, seen at the ports
  localparam int LevelTop = (JobWidth == 128) ? 35 : 29;
  logic [JobWidth-1:0] lane0_job;
  assign lane0_job = job_tdata[0];

  cover property (@(posedge clk) disable iff (!rst_n) tick_valid && res_tvalid && res_tready);
  cover property (@(posedge clk) disable iff (!rst_n) res_tvalid && !res_tready);
  cover property (@(posedge clk) disable iff (!rst_n) ce_tvalid && ce_tready && ce_tlast);
  cover property (@(posedge clk) disable iff (!rst_n) ce_tvalid && ce_tready && ce_tkeep == 4'hF);
  cover property (@(posedge clk) disable iff (!rst_n) ce_tvalid && !ce_tready);
  cover property (@(posedge clk) disable iff (!rst_n) job_tvalid[0] && !job_tready[0]);
  cover property (@(posedge clk) disable iff (!rst_n) job_tvalid[0] && job_tready[0] && job_tlast[0]);
  cover property (@(posedge clk) disable iff (!rst_n)
                  job_tvalid[0] && job_tready[0] && lane0_job[LevelTop-:3] == 3'd4);
  cover property (@(posedge clk) disable iff (!rst_n) &(job_tvalid & job_tready));
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);
  cover property (@(posedge clk) disable iff (!rst_n) tick_valid && !dut_up);
  cover property (@(posedge clk) disable iff (!rst_n) irq);
  cover property (@(posedge clk) disable iff (!rst_n) test_mode && tick_valid);

  cal_coverage #(.Lanes(Lanes)) u_coverage (.*);

  cal_ce_order #(
      .Lanes   (Lanes),
      .JobWidth(JobWidth)
  ) u_ce_order (
      .*
  );

endmodule
