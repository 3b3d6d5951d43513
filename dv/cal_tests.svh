// Tests, included in tb_top and selected with +TEST=name. Each test runs in a process of its own,
// listed in tb_top after the main process.

localparam int unsigned Target1Limit = 8000;
localparam int unsigned Target3SlotCycles = 53125;

function automatic int unsigned plusarg_or(string name, int unsigned fallback);
  int unsigned value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

function automatic longint unsigned default_watchdog(string name);
  case (name)
    "random_slots":
    return longint'(plusarg_or("SLOTS", 20000)) * (Cells == 1 ? 3000 : 6000) + 5_000_000;
    "idle_slots": return longint'(plusarg_or("SLOTS", 1000)) * (Target3SlotCycles + 2000) + 5_000_000;
    "drx_gap", "reset_traffic", "target1": return 20_000_000;
    default: return 10_000_000;
  endcase
endfunction

function automatic bit [31:0] build_word();
  return {15'd0, CrossCarrier, 8'(JobWidth / 8), 4'(Lanes), 4'(Cells)};
endfunction

function automatic bit [7:0] all_cells();
  return 8'((1 << Cells) - 1);
endfunction

// Traffic knobs

function automatic void traffic_defaults();
  u_lanes.set_busy(20);
  u_lanes.min_latency = 2;
  u_lanes.max_latency = 150;
  u_lanes.found_percent = 40;
  u_lanes.indication_percent = 25;
  u_lanes.auto_results = 1'b1;
  u_lanes.paused = 1'b0;
  u_estimator.busy_percent = 20;
endfunction

function automatic void traffic_clean();
  u_lanes.set_busy(0);
  u_lanes.min_latency = 1;
  u_lanes.max_latency = 24;
  u_lanes.found_percent = 0;
  u_lanes.indication_percent = 0;
  u_lanes.auto_results = 1'b1;
  u_lanes.paused = 1'b0;
  u_estimator.busy_percent = 0;
endfunction

// Waits until every plan the model expects output from has finished and the lanes have
// answered every job. A block that stops short is given 20,000 quiet cycles before the model
// reports what is missing.
task automatic wait_drained(input int unsigned quiet = 64);
  forever begin
    @(posedge clk);
    if (u_lanes.idle() && !res_tvalid && quiet_cycles >= quiet && model.pending_plans() == 0)
      break;
    if (quiet_cycles >= 20000) break;
  end
endtask

// Outputs quiet, for tests that hold results back
task automatic wait_outputs_quiet(input int unsigned quiet = 24);
  forever begin
    @(posedge clk);
    if (quiet_cycles >= quiet && !res_tvalid) break;
  end
endtask

task automatic check_last_plan(input int unsigned cell_index, input int unsigned candidates,
                               input int unsigned cces, input int unsigned dropped,
                               input string what);
  wait_drained(48);
  rd_expect(counter_reg(cell_index, OffLastPlan), {4'(dropped), 12'(cces), 16'(candidates)}, '1,
            {"LAST_PLAN ", what});
endtask

// Per-cell plan outcome

longint unsigned outcome_checks;
longint unsigned outcome_skips;
longint unsigned outcomes_recorded;
longint unsigned outcomes_compared;
int unsigned outcome_count_seen[8];
bit state_reads = $test$plusargs("STATE_READS");

// Settled: no plan with output is open, the streams are quiet and the planning units have been
// gated for long enough that every LAST_PLAN write has landed
function automatic bit block_settled();
  return dut_up && rst_n && !tick_buffer_on && model.pending_plans() == 0 &&
      quiet_cycles >= 16 && planner_quiet >= 24;
endfunction

// Reads LAST_PLAN and LAST_PLAN_SLOT of every cell that took part in a plan since the last
// look, and once in a while of every cell. The monitor compares each read with the model.
task automatic read_outcomes(input bit every_cell = 1'b0);
  outcome_checks++;
  outcomes_recorded += model.outcomes.size();
  model.outcomes.delete();
  for (int c = 0; c < Cells; c++) begin
    bit [31:0] data;
    bit fresh = model.outcome_count[c] != outcome_count_seen[c];
    if (!fresh && !every_cell) continue;
    outcome_count_seen[c] = model.outcome_count[c];
    if (fresh && model.outcome_settled(c, cycle)) outcomes_compared++;
    rd(counter_reg(c, OffLastPlan), data, SourceOutcomes);
    rd(counter_reg(c, OffLastPlanSlot), data, SourceOutcomes);
  end
  if (state_reads) read_states();
endtask

// CELL_STATE of every cell with results held back, so that no restart races the read. Used to
// find where a feedback difference starts.
task automatic read_states();
  bit [31:0] data;
  bit was_paused = u_lanes.paused;
  u_lanes.paused = 1'b1;
  while (res_tvalid) @(posedge clk);
  repeat (32) @(posedge clk);
  for (int c = 0; c < Cells; c++) rd(counter_reg(c, OffCellState), data, SourceOutcomes);
  u_lanes.paused = was_paused;
endtask

// The reads share the bus with random firmware, so the two meet back to back
task automatic settle_and_read(input int unsigned budget);
  for (int i = 0; i < budget && !block_settled(); i++) @(posedge clk);
  if (block_settled()) begin
    read_outcomes(outcome_checks % 64 == 0);
  end else begin
    outcome_skips++;
  end
endtask

// Serves the timing unit's requests between slots
task automatic outcome_server();
  forever begin
    wait (u_timing.outcome_requests != u_timing.outcome_served);
    settle_and_read(u_timing.outcome_budget);
    u_timing.outcome_served++;
  end
endtask

function automatic bit [31:0] plan_slot_word(int unsigned sched_cell);
  return {1'b1, 3'(sched_cell), 2'd0, 10'(u_timing.last_frame[sched_cell]), 9'd0,
          7'(u_timing.last_slot[sched_cell])};
endfunction

// Stated outcome of the latest plan of sched_cell for one carrier, on top of the model's check
task automatic expect_outcome(input int unsigned carrier, input int unsigned sched_cell,
                              input int unsigned candidates, input int unsigned cces,
                              input int unsigned dropped, input string what,
                              input bit [31:0] mask = '1);
  wait_drained(48);
  repeat (24) @(posedge clk);
  rd_expect(counter_reg(carrier, OffLastPlan), {4'(dropped), 12'(cces), 16'(candidates)}, mask,
            $sformatf("LAST_PLAN of cell %0d, %s", carrier, what));
  rd_expect(counter_reg(carrier, OffLastPlanSlot), plan_slot_word(sched_cell), '1,
            $sformatf("LAST_PLAN_SLOT of cell %0d, %s", carrier, what));
endtask

task automatic expect_cell_status(input int unsigned cell_index, input bit [31:0] expected,
                                  input bit [31:0] mask, input string what);
  rd_expect(cell_reg(cell_index, OffCellStatus), expected, mask, what);
endtask

// Common closing: drain, registers, model
task automatic end_test();
  note("end_test");
  u_lanes.release_held();
  u_lanes.freeze = 1'b0;
  u_lanes.paused = 1'b0;
  u_lanes.auto_results = 1'b1;
  u_lanes.stale_percent = 0;
  u_lanes.bogus_percent = 0;
  u_lanes.bad_cell_percent = 0;
  u_estimator.freeze = 1'b0;
  wait_drained(64);
  repeat (32) @(posedge clk);
  model.drain_check();
  fw_read_all();
  // A cause cleared while a plan that sets it was running may or may not be set again, so the
  // model cannot always say. The pin is then checked against the status and enable registers.
  if (model.irq_known()) begin
    check(irq == model.irq_expected(), $sformatf("irq pin %0d", irq));
  end else begin
    bit [31:0] status;
    bit [31:0] enable;
    rd(RegIrqStatus, status);
    rd(RegIrqEnable, enable);
    check(irq == |(status[4:0] & enable[4:0]),
          $sformatf("irq pin %0d, IRQ_STATUS 0x%02h, IRQ_ENABLE 0x%02h", irq, status, enable));
  end
  check(idle_output_errors == 0,
        $sformatf("%0d cycles with a transfer offered in reset or start-up", idle_output_errors));
  check(stream_rule_errors == 0,
        $sformatf("%0d stream beats changed or dropped before ready", stream_rule_errors));
  check(unknown_errors == 0, $sformatf("%0d cycles with unknown outputs", unknown_errors));
  check(u_ce_order.errors == 0,
        $sformatf("%0d jobs offered before their CE requests", u_ce_order.errors));
  check(u_lanes.lane_bit_errors == 0,
        $sformatf("%0d jobs on the wrong lane", u_lanes.lane_bit_errors));
  check(u_lanes.id_reuse_errors == 0,
        $sformatf("%0d job ids reused while outstanding", u_lanes.id_reuse_errors));
  check(u_apb.stuck_accesses == 0, $sformatf("%0d APB accesses stuck", u_apb.stuck_accesses));
  check(apb_back_to_back_pins == u_apb.back_to_back,
        $sformatf("%0d back-to-back APB transfers at the pins, %0d sent", apb_back_to_back_pins,
                  u_apb.back_to_back));
  outcomes_recorded += model.outcomes.size();
  model.outcomes.delete();
  note($sformatf("plan outcomes: %0d carrier records, %0d compared between slots, %0d skipped",
                 outcomes_recorded, outcomes_compared, outcome_skips));
  close_test("");
endtask

// y_restart

// A commit that changes the C-RNTI must restart the Y of every CORESET, including one that is not
// monitored at the tick that carries the commit, and including a carrying tick that plans nothing
task automatic y_restart_commit(input bit [15:0] rnti, input int unsigned ticks_before);
  bit [31:0] status;
  for (int i = 0; i < ticks_before; i++) u_timing.tick_cell_now(0);
  wait_drained(32);
  fw_cfg[0].rnti = rnti;
  fw_update_cell(0, fw_cfg[0]);
  fw_request_commit(0, status);
  check(status[0], "C-RNTI commit pending");
  u_timing.tick_cell_now(0);
  fw_wait_commit(0, 200, status);
  check(!status[2], "C-RNTI commit taken");
endtask

task automatic test_y_restart();
  cell_cfg_t cfg;
  fw_start(1);
  traffic_clean();
  cfg = empty_cell(0);
  // CORESET 0 in slots 2 and 12 of every 20, CORESET 1 in slots 1, 5, 9 and on
  cfg.sets[0] = every_slot_set(0, 0, 1'b0, 0, 8'd40, 8'd0, levels(4, 2, 1, 0, 0));
  cfg.sets[0].periodicity = 12'd10;
  cfg.sets[0].offset = 12'd2;
  cfg.sets[1] = every_slot_set(1, 0, 1'b0, 1, 8'd44, 8'd0, levels(4, 2, 1, 0, 0));
  cfg.sets[1].periodicity = 12'd4;
  cfg.sets[1].offset = 12'd1;
  fw_cfg[0] = cfg;
  u_timing.set_cell(0, 0, 100, 0);
  fw_configure_cells(8'h01);
  fw_set_active(8'h01);
  u_timing.set_cell(0, 0, 101, 0);

  // Slots 0 and 1, then the commit rides on slot 2, where only CORESET 0 monitors
  y_restart_commit(16'h1234, 2);
  // Slots 3 to 9 use CORESET 1 with the new C-RNTI
  for (int i = 0; i < 7; i++) u_timing.tick_cell_now(0);
  wait_drained(32);

  // The next commit rides on slot 3, where nothing monitors
  u_timing.set_cell(0, 0, 102, 0);
  y_restart_commit(16'h5678, 3);
  for (int i = 0; i < 16; i++) u_timing.tick_cell_now(0);
  wait_drained(32);
endtask

// Configurations used by several tests

function automatic cell_cfg_t smoke_cell(int unsigned numerology);
  cell_cfg_t cfg = empty_cell(numerology);
  cfg.sets[0] = every_slot_set(0, 0, 1'b1, 0, 8'd41, 8'd0, levels(0, 0, 4, 2, 1));
  cfg.sets[1] = every_slot_set(1, 2, 1'b0, 0, 8'd41, 8'd57, levels(2, 2, 2, 1, 0));
  return cfg;
endfunction

// Ten sets of five levels with eight candidates, two DCI sizes, eight occasions
function automatic cell_cfg_t worst_cell(int unsigned numerology, bit all_256);
  cell_cfg_t cfg = empty_cell(numerology);
  int unsigned occasion_coreset[8] = '{0, 0, 0, 1, 1, 1, 2, 2};
  int unsigned occasion_symbol[8] = '{0, 3, 6, 1, 4, 9, 0, 10};
  cfg.coreset[0].n_cce = all_256 ? 9'd256 : 9'd136;
  cfg.coreset[0].duration = 2'd1;
  cfg.coreset[1].n_cce = all_256 ? 9'd256 : 9'd160;
  cfg.coreset[1].duration = 2'd1;
  cfg.coreset[2].n_cce = all_256 ? 9'd256 : 9'd192;
  cfg.coreset[2].duration = 2'd2;
  for (int k = 0; k < NumSets; k++) begin
    bit common = (k < 2);
    bit [7:0] size0 = (k < 8) ? 8'd40 : 8'd44;
    bit [7:0] size1 = (k < 8) ? 8'd56 : 8'd60;
    cfg.sets[k] = every_slot_set(occasion_coreset[k % 8], occasion_symbol[k % 8], common,
                                 common ? 0 : k - 2, size0, size1, levels(8, 8, 8, 8, 8));
  end
  return cfg;
endfunction

// A dense random cell that plans in most slots
function automatic cell_cfg_t busy_cell(int unsigned numerology, int unsigned limit_mode);
  gen_knobs_t knobs = default_knobs(numerology);
  knobs.dense_percent = 90;
  knobs.limit_mode = limit_mode;
  knobs.enabled_sets = urange(3, NumSets);
  return random_cell(knobs);
endfunction

// Bring-up of a set of cells with given configurations
task automatic bring_up(input bit [7:0] mask, input int unsigned epoch);
  fw_start(epoch);
  for (int c = 0; c < Cells; c++) if (mask[c]) fw_follow_cell(c, $urandom);
  fw_configure_cells(mask);
  fw_set_active(mask);
endtask

// smoke_one_cell

task automatic test_smoke_one_cell();
  fw_start(1);

  rd_expect(RegId, 32'h43414C31, '1, "ID");
  rd_expect(RegBuild, build_word(), '1, "BUILD");
  rd_expect(RegDeadline, 32'd8000, '1, "DEADLINE after reset");
  rd_expect(RegEpoch, 32'd1, '1, "EPOCH");
  wr_expect(RegId, 32'h0, 1'b1, "write to ID");
  wr_expect(RegStatus, 32'h0, 1'b1, "write to STATUS");
  wr_expect(16'h0200, 32'h0, 1'b1, "unmapped global address");
  wr_expect(counter_reg(0, OffTicks), 32'h0, 1'b1, "write to TICKS");
  if (Cells == 1) begin
    wr_expect(cell_reg(1, OffLimits), 32'h0, 1'b1, "cell 1 outside the build");
    rd_expect(RegCellActive, 32'h0, '1, "CELL_ACTIVE before");
    wr(RegCellActive, 32'hFF);
    rd_expect(RegCellActive, 32'h1, '1, "CELL_ACTIVE bits outside the build");
    wr(RegCellActive, 32'h0);
  end

  fw_cfg[0] = smoke_cell(1);
  fw_follow_cell(0);
  fw_configure_cells(8'h01);
  rd_expect(RegStatus, 32'h0001_0001, 32'h00FF_FF01, "STATUS configured");
  fw_set_active(8'h01);
  traffic_defaults();
  u_timing.run_slots(24, 1500);
endtask

// one_cell_directed

task automatic test_one_cell_directed();
  cell_cfg_t cfg;
  bit accepted;

  fw_start(2);
  traffic_defaults();
  u_lanes.indication_percent = 0;
  u_timing.set_cell(0, 0, 17, 3);

  // Three CORESETs, several first symbols, two DCI sizes
  cfg = empty_cell(0);
  cfg.coreset[0].n_cce = 9'd48;
  cfg.coreset[0].duration = 2'd1;
  cfg.coreset[1].n_cce = 9'd24;
  cfg.coreset[1].duration = 2'd2;
  cfg.coreset[2].n_cce = 9'd96;
  cfg.coreset[2].duration = 2'd3;
  cfg.sets[0] = every_slot_set(0, 0, 1'b1, 0, 8'd39, 8'd0, levels(0, 0, 4, 2, 1));
  cfg.sets[0].symbols[7] = 1'b1;
  cfg.sets[1] = every_slot_set(1, 0, 1'b0, 3, 8'd39, 8'd51, levels(6, 6, 2, 2, 1));
  cfg.sets[1].symbols[4] = 1'b1;
  cfg.sets[1].symbols[10] = 1'b1;
  cfg.sets[2] = every_slot_set(2, 0, 1'b0, 1, 8'd51, 8'd0, levels(1, 2, 4, 3, 2));
  cfg.sets[2].symbols[11] = 1'b1;
  cfg.sets[3] = every_slot_set(2, 0, 1'b1, 0, 8'd39, 8'd51, levels(0, 0, 2, 1, 1));
  fw_configure(0, cfg, accepted);
  check(accepted, "three CORESET configuration accepted");
  fw_set_active(8'h01);
  u_timing.run_slots(6, 2500);

  // Fewer CCE positions than candidates: N = 6 wraps L = 1, 2, 4 and empties L = 8, 16
  cfg = empty_cell(0);
  cfg.coreset[0].n_cce = 9'd6;
  cfg.sets[0] = every_slot_set(0, 0, 1'b0, 0, 8'd44, 8'd0, levels(8, 8, 8, 2, 1));
  cfg.sets[1] = every_slot_set(0, 5, 1'b1, 0, 8'd44, 8'd0, levels(8, 4, 3, 1, 0));
  fw_clear_irq();
  fw_configure(0, cfg, accepted);
  check(accepted, "small CORESET configuration accepted");
  u_timing.run_slots(4, 2500);
  wait_drained(48);
  rd_expect(counter_reg(0, OffCellEvents), 32'h4, 32'h4, "level_empty event");

  // Identical candidates from two common sets and from two user-specific sets. Each set
  // covers its CORESET fully (N = L·M), so the counts do not depend on Y.
  cfg = empty_cell(0);
  cfg.coreset[1].n_cce = 9'd8;
  cfg.coreset[2].n_cce = 9'd8;
  cfg.sets[0] = every_slot_set(1, 0, 1'b1, 0, 8'd40, 8'd0, levels(8, 4, 2, 1, 0));
  cfg.sets[1] = every_slot_set(1, 0, 1'b1, 0, 8'd40, 8'd0, levels(8, 4, 2, 1, 0));
  cfg.sets[2] = every_slot_set(2, 0, 1'b0, 0, 8'd40, 8'd0, levels(8, 4, 2, 1, 0));
  cfg.sets[3] = every_slot_set(2, 0, 1'b0, 1, 8'd40, 8'd0, levels(8, 4, 2, 1, 0));
  fw_configure(0, cfg, accepted);
  check(accepted, "duplicate sets accepted");
  u_timing.run_slots(3, 2500);
  check_last_plan(0, 30, 16, 0, "identical sets merge");

  // Limits. Set 1 fills both limits to 16, set 2 adds one candidate and no CCE, set 3 adds one
  // candidate and one CCE, set 4 repeats set 1 and would fit on its own.
  cfg = empty_cell(0);
  cfg.coreset[0].n_cce = 9'd8;
  cfg.coreset[1].n_cce = 9'd8;
  cfg.coreset[2].n_cce = 9'd1;
  cfg.sets[0] = every_slot_set(0, 0, 1'b1, 0, 8'd40, 8'd0, levels(8, 0, 0, 0, 0));
  cfg.sets[1] = every_slot_set(1, 0, 1'b0, 0, 8'd40, 8'd0, levels(8, 0, 0, 0, 0));
  cfg.sets[2] = every_slot_set(1, 0, 1'b0, 1, 8'd40, 8'd0, levels(0, 0, 0, 1, 0));
  cfg.sets[3] = every_slot_set(2, 0, 1'b0, 2, 8'd40, 8'd0, levels(1, 0, 0, 0, 0));
  cfg.sets[4] = every_slot_set(1, 0, 1'b0, 3, 8'd40, 8'd0, levels(8, 0, 0, 0, 0));

  cfg.cand_limit = 11'd16;
  cfg.cce_limit = 12'd100;
  fw_configure(0, cfg, accepted);
  u_timing.run_slots(3, 2500);
  check_last_plan(0, 16, 16, 3, "exact candidate limit, next set over by one candidate");

  cfg.cand_limit = 11'd100;
  cfg.cce_limit = 12'd16;
  fw_configure(0, cfg, accepted);
  u_timing.run_slots(3, 2500);
  check_last_plan(0, 17, 16, 2, "exact CCE limit, next set over by one CCE");

  cfg.cand_limit = 11'd17;
  cfg.cce_limit = 12'd16;
  fw_configure(0, cfg, accepted);
  u_timing.run_slots(3, 2500);
  check_last_plan(0, 17, 16, 2, "both limits exact");

  cfg.cand_limit = 11'd0;
  cfg.cce_limit = 12'd0;
  cfg.sets[0].enable = 1'b0;
  fw_configure(0, cfg, accepted);
  u_timing.run_slots(2, 2500);
  check_last_plan(0, 0, 0, 4, "zero limits drop every user-specific set");

  // Common sets alone over a limit
  cfg.sets[0].enable = 1'b1;
  cfg.sets[5] = every_slot_set(1, 0, 1'b1, 0, 8'd40, 8'd0, levels(8, 0, 0, 0, 0));
  cfg.cand_limit = 11'd10;
  cfg.cce_limit = 12'd100;
  fw_clear_irq();
  fw_configure(0, cfg, accepted);
  u_timing.run_slots(2, 2500);
  check_last_plan(0, 16, 16, 4, "common overflow keeps common sets, drops the rest");
  rd_expect(RegIrqStatus, 32'h4, 32'h4, "IRQ_STATUS.common_overflow");
  rd_expect(counter_reg(0, OffCellEvents), 32'h3, 32'h3, "common_overflow and set_dropped");
endtask

// commit_during_planning

task automatic test_commit_during_planning();
  cell_cfg_t first;
  cell_cfg_t second;
  cell_cfg_t third;
  bit [31:0] status;
  bit [31:0] data;
  longint unsigned jobs_before;

  // Results carry no indication and find nothing, so the feedback state does not depend on
  // when a swap lands inside the block
  fw_start(0);
  traffic_defaults();
  u_lanes.found_percent = 0;
  u_lanes.set_busy(70);
  u_estimator.busy_percent = 60;
  first = worst_cell(2, 1'b0);
  fw_cfg[0] = first;
  fw_follow_cell(0);
  fw_configure_cells(8'h01);
  fw_set_active(8'h01);

  // Commit while the plan is streaming
  second = busy_cell(2, LimitMedium);
  fw_update_cell(0, second);
  fw_cfg[0] = second;
  jobs_before = u_lanes.jobs_seen[0];
  u_timing.tick_cell_now(0);
  while (u_lanes.jobs_seen[0] == jobs_before) @(posedge clk);
  fw_request_commit(0, status);
  check(status[0], "commit pending while the plan streams");
  check(job_tvalid != '0 || ce_tvalid, "plan still streaming at the commit");

  // Shadow write after the commit bit: refused, shadow unchanged
  wr_expect(cell_reg(0, OffLimits), 32'h0000_0001, 1'b1, "shadow write while pending");
  rd(cell_reg(0, OffLimits), data);
  check(data == setting_value(second, 0), "shadow kept after the refused write");
  wr_expect(RegEpoch, 32'd3, 1'b1, "EPOCH after a commit request");

  // The next tick carries the commit
  u_timing.tick_cell_now(0);
  fw_wait_commit(0, 200, status);
  check(status[1] && !status[2], "commit took effect");
  u_timing.run_slots(3, 3000);

  // Withdrawal before the next tick
  third = busy_cell(2, LimitAny);
  fw_update_cell(0, third);
  fw_request_commit(0, status);
  if (status[0]) begin
    wr(cell_reg(0, OffCommit), 32'd0);
    expect_cell_status(0, 32'h0, 32'h1, "commit withdrawn");
  end
  fw_cfg[0] = third;
  u_timing.run_slots(3, 3000);

  // Commit requests racing ticks at small random offsets
  for (int attempt = 0; attempt < 12; attempt++) begin
    cell_cfg_t next = busy_cell(2, LimitAny);
    wait_drained(8);
    fw_update_cell(0, next);
    fw_cfg[0] = next;
    fork
      fw_request_commit(0, status);
      begin
        repeat ($urandom % 24) @(posedge clk);
        u_timing.tick_cell_now(0);
      end
    join
    u_timing.run_slots(2, 2000);
    fw_wait_commit(0, 50, status);
  end
  u_timing.run_slots(3, 3000);
endtask

// commit_refusals

function automatic cell_cfg_t refusal_base();
  cell_cfg_t cfg = empty_cell(1);
  cfg.sets[0] = every_slot_set(0, 0, 1'b1, 0, 8'd40, 8'd0, levels(0, 0, 2, 1, 0));
  cfg.sets[1] = every_slot_set(1, 2, 1'b0, 0, 8'd40, 8'd52, levels(2, 2, 2, 1, 1));
  cfg.sets[2] = every_slot_set(2, 0, 1'b0, 1, 8'd52, 8'd0, levels(1, 1, 1, 1, 0));
  return cfg;
endfunction

// Breaks exactly one validation rule, or two for the lowest-code case (code 0). Draws go through
// a local first, as in random_cell.
function automatic cell_cfg_t break_rule(cell_cfg_t cfg, int unsigned code);
  int unsigned draw;
  int unsigned index;
  case (code)
    ReasonNumerology: begin
      draw = urange(4, 7);
      cfg.numerology = 3'(draw);
    end
    ReasonPeriodicity: begin
      draw = chance(50) ? 0 : urange(2561, 4095);
      cfg.sets[1].periodicity = 12'(draw);
    end
    ReasonOffset: begin
      draw = chance(50) ? 20 : 21;
      cfg.sets[1].periodicity = 12'd20;
      cfg.sets[1].offset = 12'(draw);
    end
    ReasonDuration: begin
      draw = chance(50) ? 0 : 11;
      cfg.sets[2].periodicity = 12'd10;
      cfg.sets[2].duration = 12'(draw);
    end
    ReasonM: begin
      index = urange(0, 4);
      draw = urange(9, 15);
      cfg.sets[1].m[index] = 4'(draw);
    end
    ReasonNcce: begin
      draw = chance(50) ? 0 : urange(257, 511);
      cfg.coreset[1].n_cce = 9'(draw);
    end
    ReasonLimit: begin
      if (chance(50)) begin
        draw = urange(1001, 2047);
        cfg.cand_limit = 11'(draw);
      end else begin
        draw = urange(2049, 4095);
        cfg.cce_limit = 12'(draw);
      end
    end
    ReasonSymbol: begin
      draw = 1 << urange(12, 13);
      cfg.coreset[2].duration = 2'd3;
      cfg.sets[2].symbols = 14'(draw);
    end
    ReasonHash: begin
      if (chance(50)) begin
        draw = urange(0, 1);
        cfg.hash_d = 17'(draw);
      end else begin
        index = urange(0, 2);
        draw = cfg.hash_d + urange(0, 3);
        cfg.hash_a[index] = 17'(draw);
      end
    end
    ReasonPriority: cfg.sets[2].prio = cfg.sets[1].prio;
    ReasonOccasions: cfg.sets[0].symbols = 14'h01FF;
    ReasonDciSize: cfg.sets[2].dci_size0 = 8'd0;
    ReasonCoreset: begin
      case (urange(0, 2))
        0: cfg.coreset[2].enable = 1'b0;
        1: cfg.sets[2].coreset = 2'd3;
        default: cfg.coreset[2].duration = 2'd0;
      endcase
    end
    ReasonVariants: begin
      for (int k = 3; k < NumSets; k++)
        cfg.sets[k] = every_slot_set(0, 0, 1'b0, k, 8'(60 + 2 * k), 8'(61 + 2 * k),
                                     levels(1, 0, 0, 0, 0));
    end
    default: begin
      cfg.sets[2].m[0] = 4'd12;
      cfg.sets[1].dci_size0 = 8'd0;
    end
  endcase
  return cfg;
endfunction

task automatic refuse_at_request(input int unsigned cell_index, input int unsigned code,
                                 input int unsigned expected);
  cell_cfg_t bad = break_rule(fw_cfg[cell_index], code);
  bit [31:0] status;
  check(shadow_reason(bad) == expected,
        $sformatf("testbench rule check for code %0d gives %0d", code, shadow_reason(bad)));
  fw_write_cell(cell_index, bad);
  fw_request_commit(cell_index, status);
  check(status[0] == 1'b0 && status[2] && !status[3] && status[7:4] == 4'(expected),
        $sformatf("cell %0d refusal code %0d: CELL_STATUS 0x%08h", cell_index, expected, status));
  rd_expect(cell_reg(cell_index, OffCommit), 32'h0, 32'h1, "COMMIT clear after refusal");
  rd_expect(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.commit_refused");
  check(irq, "irq raised by a refusal");
  wr(RegIrqStatus, 32'h1);
  rd_expect(RegIrqStatus, 32'h0, 32'h1, "IRQ_STATUS.commit_refused cleared");
endtask

// Commits a cell that passes the request and expects the swap to refuse it
task automatic refuse_at_swap(input int unsigned cell_index, input cell_cfg_t cfg,
                              input int unsigned expected, input string what);
  bit [31:0] status;
  bit was_configured = fw_configured[cell_index];
  fw_write_cell(cell_index, cfg);
  fw_request_commit(cell_index, status);
  check(status[0], {what, ": commit passes validation"});
  u_timing.tick_cell_now(cell_index);
  fw_wait_commit(cell_index, 50, status);
  check(status[2] && status[3] && status[7:4] == 4'(expected) && status[1] == was_configured,
        $sformatf("%s: CELL_STATUS 0x%08h, expected refusal %0d at the swap", what, status,
                  expected));
  wr(RegIrqStatus, 32'h1);
endtask

task automatic test_commit_refusals();
  int unsigned codes[14] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 15};
  cell_cfg_t cfg;
  cell_cfg_t base;
  bit accepted;

  fw_start(1);
  wr(RegIrqEnable, 32'h01);
  traffic_defaults();
  for (int c = 0; c < Cells; c++) u_timing.set_cell(c, 1, c * 3, c);

  // Refusals at the request on an unconfigured cell
  fw_cfg[0] = refusal_base();
  check(shadow_reason(fw_cfg[0]) == ReasonNone, "base configuration valid");
  foreach (codes[i]) refuse_at_request(0, codes[i], codes[i]);
  refuse_at_request(0, 0, ReasonM);
  wr_expect(RegEpoch, 32'd2, 1'b1, "EPOCH after the first commit request");

  // The same on a live cell, whose old tables keep planning
  fw_configure(0, fw_cfg[0], accepted);
  check(accepted, "cell 0 configured");
  fw_set_active(8'h01);
  for (int i = 0; i < 5; i++) begin
    int unsigned code = codes[$urandom % 14];
    refuse_at_request(0, code, code);
    u_timing.run_slots(2, 1500);
  end
  fw_cfg[0] = refusal_base();
  fw_write_cell(0, fw_cfg[0]);

  if (Cells == 1) begin
    cfg = fw_cfg[0];
    cfg.scheduled = 1'b1;
    cfg.sched_cell = 3'd0;
    refuse_at_swap(0, cfg, ReasonScheduling, "scheduling in the reduced build");
    cfg.sched_cell = 3'd1;
    refuse_at_swap(0, cfg, ReasonScheduling, "scheduled by a cell outside the build");
    fw_write_cell(0, fw_cfg[0]);
    u_timing.run_slots(4, 1500);
    return;
  end

  // Scheduling rules at the swap
  base = refusal_base();
  cfg = scheduled_member(base, 2, 1, 4);
  refuse_at_swap(2, cfg, ReasonScheduling, "scheduled by itself");
  cfg = scheduled_member(base, 5, 1, 4);
  refuse_at_swap(2, cfg, ReasonScheduling, "scheduled by an unconfigured cell");

  fw_configure(1, scheduled_member(base, 0, 2, 4), accepted);
  check(accepted, "cell 1 scheduled by cell 0");
  cfg = scheduled_member(base, 1, 3, 4);
  refuse_at_swap(2, cfg, ReasonScheduling, "scheduled by a scheduled cell");
  fw_configure(3, base, accepted);
  cfg = scheduled_member(base, 3, 1, 4);
  refuse_at_swap(0, cfg, ReasonScheduling, "cell 0 schedules cell 1");
  // Scheduled by itself while configured and self-scheduled, so no other rule refuses it
  cfg = scheduled_member(base, 3, 1, 4);
  refuse_at_swap(3, cfg, ReasonScheduling, "configured cell scheduled by itself");
  fw_set_active(8'h0B);
  u_timing.run_slots(4, 2000);

  // Group variants: cell 0 and seven members with two sizes each make 16, one more is 17
  base = refusal_base();
  for (int k = 0; k < NumSets; k++) base.sets[k].enable = 1'b0;
  base.sets[0] = every_slot_set(0, 0, 1'b0, 0, 8'd20, 8'd21, levels(1, 1, 0, 0, 0));
  base.sets[1] = every_slot_set(1, 0, 1'b0, 1, 8'd20, 8'd21, levels(1, 0, 0, 0, 0));
  base.sets[0].scrambling_class = 1'b1;
  base.sets[1].scrambling_class = 1'b1;
  fw_configure(0, base, accepted);
  check(accepted, "group base configured");
  for (int c = 1; c < 8; c++) begin
    cfg = scheduled_member(base, 0, c, 2);
    cfg.sets[0].enable = 1'b1;
    cfg.sets[0].dci_size0 = 8'(20 + 2 * c);
    cfg.sets[0].dci_size1 = 8'(21 + 2 * c);
    cfg.sets[1].enable = 1'b0;
    fw_configure(c, cfg, accepted);
    check(accepted, $sformatf("member %0d accepted, group variants %0d", c, 2 * c + 2));
  end
  cfg = fw_cfg[7];
  cfg.sets[1].enable = 1'b1;
  cfg.sets[1].dci_size0 = 8'd20;
  cfg.sets[1].dci_size1 = 8'd36;
  refuse_at_swap(7, cfg, ReasonVariants, "17 group variants");
  fw_write_cell(7, fw_cfg[7]);
  fw_set_active(8'hFF);
  u_timing.run_slots(6, 2500);
endtask

// reset_traffic

localparam int ResetMidTraffic = 0;
localparam int ResetDuringAccess = 1;
localparam int ResetDuringCommit = 2;
localparam int ResetDuringClear = 3;
localparam int ResetDuringResults = 4;
localparam int ResetStalled = 5;
localparam int ResultsWaitSlots = 64;

// Runs the first cycles out of reset: a tick and an APB read wait through the clear and
// land in the first cycle after it, and a held result is accepted there too.
task automatic first_cycle_after_reset(input bit [63:0] held_result);
  bit [31:0] status;
  repeat (24) @(posedge clk);
  fork
    begin
      u_timing.hold_until_ready(0, u_timing.frame[0], u_timing.slot[0], 1);
      u_timing.advance(0);
    end
    rd(RegStatus, status);
    u_lanes.send_word(held_result);
  join
  check(status[0], "STATUS read in the first cycle reports init_done");
endtask

// The results case needs plans that keep jobs. Drawn limits can roll back nearly every plan,
// and a switch to a group with no sets stops planning for good when the fallback is off.
function automatic cell_cfg_t results_case_cell();
  cell_cfg_t cfg = busy_cell(1, LimitLoose);
  for (int k = 0; k < NumSets; k++) cfg.sets[k].group_mask = 2'b11;
  return cfg;
endfunction

task automatic test_reset_traffic();
  int unsigned epoch = 1;
  bit [7:0] mask;
  bit [31:0] status;
  bit [63:0] held;

  mask = (Cells == 1) ? 8'h01 : 8'h0F;
  for (int c = 0; c < Cells; c++) fw_cfg[c] = busy_cell(1, LimitAny);
  fw_start(epoch);
  for (int c = 0; c < Cells; c++) if (mask[c]) fw_follow_cell(c, $urandom);
  fw_configure_cells(mask);
  fw_set_active(mask);

  for (int kind = 0; kind < 6; kind++) begin
    traffic_defaults();
    u_lanes.min_latency = 1500;
    u_lanes.max_latency = 4000;
    note($sformatf("reset case %0d", kind));
    u_timing.run_slots(3, 400);

    case (kind)
      ResetMidTraffic: begin
        repeat (urange(1, 300)) @(posedge clk);
        u_lanes.paused = 1'b1;
        reset_dut(urange(1, 12));
      end
      ResetDuringAccess: begin
        u_lanes.paused = 1'b1;
        fork
          wr(cell_reg(3 % Cells, OffLimits), $urandom);
          begin
            while (!psel) @(posedge clk);
            repeat ($urandom % 2) @(posedge clk);
            reset_dut(urange(1, 12));
          end
        join
      end
      ResetDuringCommit: begin
        u_lanes.paused = 1'b1;
        fw_write_cell(0, busy_cell(1, LimitAny));
        fork
          wr(cell_reg(0, OffCommit), 32'd1);
          begin
            while (!(psel && paddr == cell_reg(0, OffCommit))) @(posedge clk);
            repeat ($urandom % 3) @(posedge clk);
            reset_dut(urange(1, 12));
          end
        join
      end
      ResetDuringClear: begin
        u_lanes.paused = 1'b1;
        reset_dut(urange(1, 12));
        repeat (urange(5, 150)) @(posedge clk);
        reset_dut(urange(1, 12));
      end
      ResetDuringResults: begin
        u_lanes.min_latency = 1;
        u_lanes.max_latency = 10;
        // Results are held until a job is outstanding, since short latencies drain the lanes
        // within a slot. A running skip can mute the cell for a while, so the wait is bounded
        // and the reset then comes with no result in flight.
        u_lanes.paused = 1'b1;
        for (int i = 0; i < ResultsWaitSlots && u_lanes.pending.size() == 0; i++)
          u_timing.run_slots(1, 400);
        if (u_lanes.pending.size() == 0) begin
          note($sformatf("no job outstanding after %0d slots, reset with no result in flight",
                         ResultsWaitSlots));
        end else begin
          u_lanes.paused = 1'b0;
          while (!(res_tvalid && res_tready)) @(posedge clk);
          repeat ($urandom % 4) @(posedge clk);
          u_lanes.paused = 1'b1;
        end
        reset_dut(urange(1, 12));
      end
      default: begin
        u_timing.throttle = 1'b0;
        u_lanes.freeze = 1'b1;
        u_estimator.freeze = 1'b1;
        u_timing.run_slots(2, 300);
        u_lanes.paused = 1'b1;
        reset_dut(urange(1, 12));
        u_lanes.freeze = 1'b0;
        u_estimator.freeze = 1'b0;
        u_timing.throttle = 1'b1;
      end
    endcase

    // A result of a job from before the reset, under the old epoch
    held = u_lanes.result_word({2'(epoch), 14'($urandom)}, 0, 1'b1, 3'd0);
    if (u_lanes.pending.size() > 0) held = u_lanes.result_word(u_lanes.pending[0].id, 0, 1'b1, 0);
    first_cycle_after_reset(held);

    // Recovery: new epoch, tables again, then let the old results come back as stale
    epoch = (epoch + 1) % 4;
    fw_start(epoch);
    for (int c = 0; c < Cells; c++) begin
      if (!mask[c]) continue;
      if (kind + 1 == ResetDuringResults) fw_cfg[c] = results_case_cell();
      else fw_cfg[c] = busy_cell(1, LimitAny);
    end
    fw_configure_cells(mask);
    fw_set_active(mask);
    u_lanes.paused = 1'b0;
    u_lanes.min_latency = 2;
    u_lanes.max_latency = 200;
    u_timing.run_slots(4, 1200);
    wait_drained(32);
  end
endtask

// slow_job

task automatic test_slow_job();
  bit [7:0] mask = (Cells == 1) ? 8'h01 : 8'h03;
  for (int c = 0; c < Cells; c++) fw_cfg[c] = busy_cell(0, LimitLoose);
  bring_up(mask, 3);
  traffic_defaults();
  u_lanes.hold_next[0] = 1'b1;
  while (u_lanes.held_count == 0) u_timing.run_slot(0, 1500);
  note($sformatf("holding job 0x%04h on lane 0", u_lanes.held_id));
  while (u_lanes.jobs_since_hold[0] < 600) u_timing.run_slot(0, 1500);
  check(u_lanes.pending_held() == 1, "held job still outstanding after 600 jobs");
  u_lanes.release_held();
  u_timing.run_slots(4, 1500);
endtask

// eight_cells

int unsigned late_seen[8];
bit late_timed[8];

task automatic test_eight_cells();
  int unsigned numerologies[8] = '{0, 0, 1, 1, 2, 2, 3, 3};
  for (int c = 0; c < Cells; c++) fw_cfg[c] = busy_cell(numerologies[c], LimitAny);
  bring_up(all_cells(), 1);
  traffic_defaults();

  // Every cell in consecutive cycles
  u_timing.run_slots(16, 900, 1'b1);

  // Lanes and estimator stalled while 16 ticks arrive, so plans pile up in the block
  wait_drained(32);
  u_timing.throttle = 1'b0;
  u_lanes.freeze = 1'b1;
  u_estimator.freeze = 1'b1;
  u_timing.run_slots(4, 40);
  repeat (3000) @(posedge clk);
  u_lanes.freeze = 1'b0;
  u_estimator.freeze = 1'b0;
  wait_drained(32);
  u_timing.throttle = 1'b1;

  // Heavier backpressure with short slots and a tight deadline, so that plans run late
  wait_drained(32);
  wr(RegDeadline, 32'd300);
  u_lanes.set_busy(60);
  u_estimator.busy_percent = 50;
  plan_timing_reset();
  plan_timing_on = 1'b1;
  u_timing.run_slots(24, 600, 1'b1);
  wait_drained(32);
  plan_timing_on = 1'b0;
  rd_expect(RegIrqStatus, 32'h8, 32'h8, "IRQ_STATUS.late_plan");
  for (int c = 0; c < Cells; c++) begin
    int unsigned late = 0;
    late_timed[c] = 1'b1;
    for (int s = 0; s < 128; s++) begin
      if (!plan_open[c][s]) continue;
      // A plan that sends nothing cannot be timed at the ports
      if (plan_done_cycle[c][s] == plan_tick_cycle[c][s]) late_timed[c] = 1'b0;
      if (plan_done_cycle[c][s] == plan_tick_cycle[c][s]) continue;
      if (plan_done_cycle[c][s] - plan_tick_cycle[c][s] > 300) late++;
      if (plan_done_cycle[c][s] - plan_tick_cycle[c][s] inside {[298 : 302]})
        note($sformatf("cell %0d slot %0d took %0d cycles", c, s,
                       plan_done_cycle[c][s] - plan_tick_cycle[c][s]));
    end
    late_seen[c] = late;
  end
  wr(RegDeadline, 32'd8000);
  for (int c = 0; c < Cells; c++)
    if (late_timed[c])
      rd_expect(counter_reg(c, OffLatePlans), late_seen[c], '1,
                $sformatf("cell %0d LATE_PLANS against the plans timed at the ports", c));

  // Tick queue driven full. Every tick plans a common set and nothing can leave while the
  // streams are frozen. Fifteen ticks go first and the block is given time to take what it can
  // into planning, so that no tick of the burst after them can free a place. Every drop is
  // then in a suffix of the burst.
  for (int c = 0; c < Cells; c++) fw_cfg[c] = smoke_cell(numerologies[c]);
  fw_configure_cells(all_cells());
  wait_drained(32);
  queue_full_burst(48);
endtask

task automatic queue_full_burst(input int unsigned count);
  bit [31:0] errors_seen;
  int unsigned dropped;
  u_timing.throttle = 1'b0;
  u_lanes.freeze = 1'b1;
  u_estimator.freeze = 1'b1;
  tick_buffer_on = 1'b1;
  for (int i = 0; i < count; i++) begin
    u_timing.tick_cell_now(i % Cells);
    repeat (i == 14 ? 8000 : 40) @(posedge clk);
  end
  tick_buffer_on = 1'b0;
  repeat (32) @(posedge clk);
  apb_bypass_next = 1'b1;
  rd(RegTickErrors, errors_seen);
  dropped = errors_seen - model.tick_errors;
  note($sformatf("queue full: %0d of %0d ticks dropped", dropped, count));
  check(dropped >= 1 && dropped <= count - 16,
        $sformatf("queue full: %0d of %0d ticks dropped, queue holds 16", dropped, count));
  if (dropped > count) dropped = count;
  replay_ticks(count - dropped);
  u_lanes.freeze = 1'b0;
  u_estimator.freeze = 1'b0;
  wait_drained(32);
  u_timing.throttle = 1'b1;
endtask

// cross_carrier

task automatic test_cross_carrier();
  cell_cfg_t base;
  bit sent;

  if (Cells == 1) begin
    note("no cross-carrier scheduling in this build");
    fw_start(0);
    return;
  end

  // Cell 0 schedules 1 and 2, cell 3 schedules 4, the rest stand alone
  base = busy_cell(1, LimitLoose);
  for (int k = 0; k < NumSets; k++) base.sets[k].common = 1'b0;
  for (int k = 0; k < NumSets; k++) base.sets[k].prio = 4'(k);
  base.sets[0].common = 1'b1;
  fw_cfg[0] = base;
  // Cell 1 has cell 0's rows on another n_CI. With the same n_CI every candidate of cell 1
  // would also be cell 0's, and its jobs would all carry carrier 0.
  fw_cfg[1] = base;
  fw_cfg[1].scheduled = 1'b1;
  fw_cfg[1].sched_cell = 3'd0;
  fw_cfg[1].n_ci = base.n_ci + 3'd1;
  fw_cfg[1].rnti = 16'h0777;
  fw_cfg[2] = scheduled_member(base, 0, (base.n_ci + 3) % 8, 8);
  fw_cfg[3] = busy_cell(1, LimitMedium);
  fw_cfg[4] = scheduled_member(fw_cfg[3], 3, 5, 6);
  for (int c = 5; c < 8; c++) fw_cfg[c] = busy_cell(1, LimitAny);

  fw_start(2);
  for (int c = 0; c < 8; c++) fw_follow_cell(c, 7);
  fw_configure_cells(8'b1110_1001);
  fw_configure_cells(8'b0001_0110);
  fw_set_active(8'hFF);
  traffic_defaults();
  u_lanes.indication_percent = 0;
  u_timing.run_slots(6, 1500);

  // Group switch of scheduled cell 1 and skip of scheduled cell 2, cell 0 keeps monitoring
  u_lanes.auto_results = 1'b0;
  wait_outputs_quiet(24);
  u_lanes.answer_all_empty();
  for (int i = 0; i < 10 && (u_lanes.pending_for(1) == 0 || u_lanes.pending_for(2) == 0); i++)
  begin
    u_lanes.answer_all_empty();
    u_timing.run_slot(0, 1500);
  end
  u_lanes.answer_carrier(1, 1'b1, 3'd2, sent);
  if (!sent) note("no job of carrier 1 to answer");
  u_lanes.answer_carrier(2, 1'b1, 3'd5, sent);
  if (!sent) note("no job of carrier 2 to answer");
  u_lanes.auto_results = 1'b1;
  u_timing.run_slots(8, 1500);

  // Back to group 0, then random indications everywhere
  u_lanes.auto_results = 1'b0;
  for (int i = 0; i < 10 && u_lanes.pending_for(1) == 0; i++) u_timing.run_slot(0, 1500);
  u_lanes.answer_carrier(1, 1'b1, 3'd1, sent);
  u_lanes.auto_results = 1'b1;
  u_lanes.indication_percent = 30;
  u_lanes.found_percent = 60;
  u_timing.run_slots(24, 1200, 1'b1);
endtask

// feedback_rules

task automatic answer_now(input int unsigned cell_index, input bit found, input bit [2:0] indication);
  bit sent;
  u_lanes.answer_carrier(cell_index, found, indication, sent);
  check(sent, $sformatf("a job of cell %0d to answer", cell_index));
endtask

task automatic test_feedback_rules();
  cell_cfg_t cfg;
  bit sent;
  bit [31:0] state;
  longint unsigned count_before;
  bit [31:0] unmapped;

  cfg = empty_cell(1);
  cfg.sets[0] = every_slot_set(0, 0, 1'b1, 0, 8'd40, 8'd0, levels(0, 0, 2, 1, 0));
  cfg.sets[1] = every_slot_set(1, 0, 1'b0, 0, 8'd40, 8'd0, levels(2, 2, 0, 0, 0));
  cfg.sets[1].group_mask = 2'b01;
  cfg.sets[2] = every_slot_set(2, 0, 1'b0, 1, 8'd52, 8'd0, levels(2, 1, 1, 0, 0));
  cfg.sets[2].group_mask = 2'b10;
  cfg.sets[3] = every_slot_set(1, 4, 1'b0, 2, 8'd40, 8'd0, levels(1, 1, 1, 1, 0));
  cfg.sets[3].periodicity = 12'd10;
  cfg.sets[3].offset = 12'd3;
  cfg.switch_delay = 4'd2;
  cfg.skip_delay = 4'd1;
  cfg.fallback_delay = 4'd0;
  cfg.fallback_timer = 16'd2;
  cfg.skip_duration[0] = 8'd2;
  cfg.skip_duration[1] = 8'd3;
  cfg.skip_duration[2] = 8'd5;
  fw_cfg[0] = cfg;
  bring_up(8'h01, 1);
  // Unmapped addresses of the feedback unit's ranges answer with an error and no data
  rd(16'h010C, unmapped);
  rd(16'h8050, unmapped);
  rd(16'h8002, unmapped);
  rd(16'h8006, unmapped);
  traffic_clean();
  u_lanes.auto_results = 1'b0;
  u_timing.run_slots(2, 1500);

  // Switch to group 1 with delay 2. The found result also restarts the fallback timer at 2, but
  // the timer only runs in group 1.
  answer_now(0, 1'b1, 3'd2);
  u_timing.run_slots(3, 1500);
  wait_outputs_quiet(24);
  rd_expect(counter_reg(0, OffCellState), 32'h1, 32'h1, "group 1 three ticks after the switch");

  // The next found switch restarts the timer, which runs out two ticks later, so the fallback
  // and the switch fall due at the same tick. The switch wins, and a fallback follows later.
  answer_now(0, 1'b1, 3'd2);
  u_timing.run_slots(3, 1500);
  wait_outputs_quiet(24);
  rd_expect(counter_reg(0, OffSwitches), 32'd2, '1, "second switch taken");
  rd_expect(counter_reg(0, OffFallbacks), 32'd0, '1, "fallback lost to the switch");
  u_timing.run_slots(2, 1500);
  wait_outputs_quiet(24);
  rd_expect(counter_reg(0, OffFallbacks), 32'd1, '1, "later fallback");
  rd_expect(counter_reg(0, OffCellState), 32'h0, 32'h1, "group 0 after the fallback");

  // Skip with index 1 (three slots) after delay 1
  answer_now(0, 1'b1, 3'd5);
  u_timing.run_slots(2, 1500);
  wait_outputs_quiet(24);
  rd_expect(counter_reg(0, OffSkips), 32'd1, '1, "skip taken");
  rd_expect(counter_reg(0, OffCellState), 32'h2, 32'h2, "skipping");
  u_timing.run_slots(4, 1500);

  // Found clear ignores the indication, values 3 and 7 mean none
  u_lanes.answer_all_empty();
  u_timing.run_slot(0, 1500);
  answer_now(0, 1'b0, 3'd2);
  answer_now(0, 1'b1, 3'd3);
  answer_now(0, 1'b1, 3'd7);
  u_timing.run_slots(4, 1500);

  // Two switches of one kind due at one tick: the later one wins
  answer_now(0, 1'b1, 3'd2);
  answer_now(0, 1'b1, 3'd1);
  u_timing.run_slots(4, 1500);

  u_lanes.answer_all_empty();

  // A result in the same cycle as a tick of its cell. Both are started on the same falling
  // edge and both ports register what they are given, so they meet on the next cycle but one.
  // A read of a feedback register runs alongside, because it keeps the feedback unit clocked,
  // and a result can only be taken in a tick's cycle while that unit is awake.
  for (int attempt = 0; attempt < 8; attempt++) begin
    bit [31:0] irq_status;
    count_before = same_cycle_tick_results;
    if (u_lanes.pending_for(0) == 0) u_timing.run_slot(0, 1500);
    @(negedge clk);
    fork
      rd(16'h0100, irq_status);
      begin
        repeat (2) @(negedge clk);
        fork
          answer_now(0, 1'b1, 3'd2);
          u_timing.tick_cell_now(0);
        join
      end
    join
    repeat (1500) @(posedge clk);
    if (same_cycle_tick_results != count_before) break;
  end
  check(same_cycle_tick_results != 0, "a result landed in the cycle of a tick");

  // Set 3 every 10 slots, with decode latency past the next tick
  u_lanes.auto_results = 1'b1;
  u_lanes.found_percent = 50;
  u_lanes.indication_percent = 60;
  u_lanes.min_latency = 1700;
  u_lanes.max_latency = 2600;
  u_timing.run_slots(40, 1500);
endtask

// drx_gap

task automatic test_drx_gap();
  int unsigned numerology = 3;
  int unsigned start;
  for (int c = 0; c < Cells; c++) begin
    fw_cfg[c] = busy_cell(numerology, LimitAny);
    for (int k = 0; k < NumSets; k++) fw_cfg[c].sets[k].common = 1'b0;
  end
  fw_start(1);

  for (int c = 0; c < Cells; c++) u_timing.set_cell(c, numerology, 100 + c, 0);
  fw_configure_cells(all_cells());
  fw_set_active(all_cells());
  traffic_defaults();
  u_timing.run_slots(2, 1200);

  // Inactive for 70 slots, then the first active slot late in the frame
  fw_set_active(8'h00);
  u_timing.run_slots(70, 60);
  fw_set_active(all_cells());
  u_timing.run_slots(3, 1500);

  // No ticks at all for 45 slots
  for (int c = 0; c < Cells; c++) u_timing.advance(c, 45);
  u_timing.run_slots(3, 1500);

  // Inactive across a frame boundary
  fw_set_active(8'h00);
  u_timing.run_slots(100, 60);
  fw_set_active(all_cells());
  u_timing.run_slots(3, 1500);

  // A first occasion 300 slots after the last one
  for (int c = 0; c < Cells; c++) begin
    start = u_timing.frame[c] * slots_per_frame(numerology) + u_timing.slot[c];
    for (int k = 0; k < NumSets; k++) begin
      if (!fw_cfg[c].sets[k].enable) continue;
      fw_cfg[c].sets[k].periodicity = 12'd2560;
      fw_cfg[c].sets[k].offset = 12'((start + 300 + k) % 2560);
      fw_cfg[c].sets[k].duration = 12'd1;
    end
  end
  fw_configure_cells(all_cells());
  u_timing.run_slots(310, 80);
  u_timing.run_slots(4, 1500);
endtask

// bad_results

task automatic test_bad_results();
  bit [63:0] word;
  bit [15:0] id;
  bit sent;
  int unsigned stale = 0;
  int unsigned bad = 0;
  bit [7:0] mask = (Cells == 1) ? 8'h01 : 8'h03;

  for (int c = 0; c < Cells; c++) fw_cfg[c] = busy_cell(1, LimitLoose);
  bring_up(mask, 2);
  traffic_defaults();
  u_timing.run_slots(4, 1500);
  wait_drained(32);

  // Stale epochs and ids never issued, at a quiet moment
  for (int i = 0; i < 4; i++) begin
    u_lanes.send_word(u_lanes.stale_result());
    stale++;
    u_lanes.send_word(u_lanes.bogus_result(), 1'b1);
    bad++;
  end

  // The same id twice: the second is not outstanding
  u_lanes.auto_results = 1'b0;
  u_timing.run_slot(0, 1500);
  wait_outputs_quiet(16);
  if (u_lanes.pending.size() > 0) begin
    id = u_lanes.pending[0].id;
    word = u_lanes.result_word(id, u_lanes.pending[0].carrier, 1'b0, 3'd0);
    u_lanes.answer_carrier(u_lanes.pending[0].carrier, 1'b0, 3'd0, sent);
    u_lanes.send_word(u_lanes.result_word(id, 0, 1'b0, 3'd0), 1'b1);
    bad++;
  end

  // An index above the lane's id range that aliases an outstanding id in its low bits is not
  // outstanding
  if (IdsPerLane < 8192 && u_lanes.pending.size() > 0) begin
    id = u_lanes.pending[0].id;
    id[12:0] = id[12:0] | 13'(IdsPerLane);
    u_lanes.send_word(u_lanes.result_word(id, 0, 1'b1, 3'd2), 1'b1);
    bad++;
  end

  // A cell outside the build frees the id and counts as bad
  if (Cells < 8 && u_lanes.pending.size() > 0) begin
    u_lanes.bad_cell_percent = 100;
    u_lanes.auto_results = 1'b1;
    while (u_lanes.bad_cell_sent == 0) @(posedge clk);
    u_lanes.bad_cell_percent = 0;
  end
  u_lanes.auto_results = 1'b1;
  wait_drained(32);
  rd_expect(RegStaleResults, stale, '1, "STALE_RESULTS after directed results");
  rd_expect(RegBadResults, bad + u_lanes.bad_cell_sent, '1,
            "BAD_RESULTS after directed results");
  rd_expect(RegIrqStatus, 32'h10, 32'h10, "IRQ_STATUS.bad_result");

  // The same mixed into traffic
  u_lanes.stale_percent = 4;
  u_lanes.bogus_percent = 3;
  u_lanes.bad_cell_percent = (Cells < 8) ? 5 : 0;
  u_timing.run_slots(20, 1500);
  u_lanes.stale_percent = 0;
  u_lanes.bogus_percent = 0;
  u_lanes.bad_cell_percent = 0;
  wait_drained(32);
  rd_expect(RegStaleResults, stale + u_lanes.stale_sent, '1, "STALE_RESULTS after traffic");
  rd_expect(RegBadResults, bad + u_lanes.bogus_sent + u_lanes.bad_cell_sent, '1,
            "BAD_RESULTS after traffic");
endtask

// target1

function automatic void plan_timing_reset();
  for (int c = 0; c < 8; c++)
    for (int s = 0; s < 128; s++) plan_open[c][s] = 1'b0;
endfunction

// Worst tick-to-completion over the open plans. A plan with no output counts as not done.
function automatic longint unsigned plan_timing_worst(output int unsigned unfinished);
  longint unsigned worst = 0;
  unfinished = 0;
  for (int c = 0; c < 8; c++) begin
    for (int s = 0; s < 128; s++) begin
      if (!plan_open[c][s]) continue;
      if (plan_done_cycle[c][s] == plan_tick_cycle[c][s]) unfinished++;
      else if (plan_done_cycle[c][s] - plan_tick_cycle[c][s] > worst)
        worst = plan_done_cycle[c][s] - plan_tick_cycle[c][s];
    end
  end
  return worst;
endfunction

// Target 1 with small parts: each set has one or two candidates at each of two neighbouring
// levels, on the occasions and DCI sizes of worst_cell
function automatic cell_cfg_t small_part_cell(int unsigned numerology);
  cell_cfg_t cfg = worst_cell(numerology, 1'b0);
  for (int k = 0; k < NumSets; k++) begin
    int unsigned low = k % 4;
    cfg.sets[k].m = '0;
    cfg.sets[k].m[low] = 4'(1 + k % 2);
    cfg.sets[k].m[low+1] = 4'(1 + (k / 2) % 2);
  end
  return cfg;
endfunction

task automatic target1_variant(input string variant, input bit all_256, input bit drx,
                               input bit one_group, input bit small_parts,
                               inout longint unsigned overall);
  longint unsigned worst;
  int unsigned unfinished;
  longint unsigned stream_cycles = 0;
  longint unsigned candidates = 0;
  longint unsigned items = 0;
  if (one_group) begin
    // Cell 0 schedules the other seven, each with cell 0's rows and its own n_CI
    fw_cfg[0] = small_parts ? small_part_cell(3) : worst_cell(3, all_256);
    for (int c = 1; c < Cells; c++) fw_cfg[c] = carrier_copy(fw_cfg[0], 0, c);
    fw_configure_cells(8'h01);
    fw_configure_cells(all_cells() & 8'hFE);
  end else begin
    for (int c = 0; c < Cells; c++) fw_cfg[c] = worst_cell(3, all_256);
    fw_configure_cells(all_cells());
  end
  wait_drained(32);
  if (drx) begin
    fw_set_active(8'h00);
    u_timing.run_slots(70, 40);
  end
  fw_set_active(all_cells());
  wait_drained(32);
  plan_timing_reset();
  plan_timing_on = 1'b1;
  u_timing.throttle = 1'b0;

  // One window of the tracker probe per slot, which holds one plan when one cell schedules all
  for (int b = 0; b < (drx ? 1 : 3); b++) begin
    tracker_items = 0;
    tracker_candidates = 0;
    tracker_probe_on = 1'b1;
    u_timing.run_slot(b, 12000);
    tracker_probe_on = 1'b0;
    if (tracker_items != 0) stream_cycles += tracker_last - tracker_first + 1;
    candidates += tracker_candidates;
    items += tracker_items;
  end
  u_timing.throttle = 1'b1;
  wait_drained(32);
  plan_timing_on = 1'b0;
  fw_set_active(8'h00);
  // Ticks of scheduled cells plan nothing
  if (one_group)
    for (int c = 1; c < 8; c++)
      for (int s = 0; s < 128; s++) plan_open[c][s] = 1'b0;
  worst = plan_timing_worst(unfinished);
  check(unfinished == 0, $sformatf("target1 %s: %0d plans sent nothing", variant, unfinished));
  $display("TARGET1 variant=%s worst_cycles=%0d limit=%0d %s", variant, worst, Target1Limit,
           (worst <= Target1Limit && unfinished == 0) ? "PASS" : "FAIL");
  if (one_group)
    $display("TARGET1 variant=%s tracker_candidates=%0d set_ends=%0d stream_cycles=%0d %s%0.3f",
             variant, candidates, items - candidates, stream_cycles, "candidates_per_cycle=",
             real'(candidates) / real'(stream_cycles > 0 ? stream_cycles : 1));
  check(worst <= Target1Limit, $sformatf("target1 %s: %0d cycles", variant, worst));
  check(items > 0, $sformatf("target1 %s: candidates seen at the tracker", variant));
  if (worst > overall) overall = worst;
endtask

task automatic test_target1();
  longint unsigned overall = 0;
  fw_start(0);
  traffic_clean();
  // No result comes back before the planned slot is on air, one slot after its tick, so every
  // job of the plan holds its id while the plan runs
  u_lanes.min_latency = 12000;
  u_lanes.max_latency = 14000;
  u_lanes.capacity = 8192;
  for (int c = 0; c < Cells; c++) u_timing.set_cell(c, 3, 200, 0);
  target1_variant("a", 1'b0, 1'b0, 1'b0, 1'b0, overall);
  target1_variant("b", 1'b1, 1'b0, 1'b0, 1'b0, overall);
  for (int c = 0; c < Cells; c++) u_timing.set_cell(c, 3, 300, 0);
  target1_variant("c", 1'b0, 1'b1, 1'b0, 1'b0, overall);
  if (CrossCarrier) begin
    target1_variant("d", 1'b0, 1'b0, 1'b1, 1'b0, overall);
    target1_variant("e", 1'b0, 1'b0, 1'b1, 1'b1, overall);
  end
  if (model.worst_plan_cycles > overall) overall = model.worst_plan_cycles;
  $display("TARGET1 worst_cycles=%0d model_worst_cycles=%0d cell=%0d limit=%0d %s", overall,
           model.worst_plan_cycles, model.worst_plan_cell, Target1Limit,
           (overall <= Target1Limit && checks_failed == 0) ? "PASS" : "FAIL");
  check(model.worst_plan_cycles <= Target1Limit, "model worst plan within the target");
endtask

// random_slots

// Limits of a scheduled carrier, often tight enough that it drops parts
function automatic cell_cfg_t member_limits(cell_cfg_t cfg);
  int unsigned candidates = cfg.cand_limit;
  int unsigned cces = cfg.cce_limit;
  case ($urandom % 4)
    0: begin
      candidates = urange(0, 40);
      cces = urange(0, 64);
    end
    1: candidates = urange(0, 60);
    2: cces = urange(0, 80);
    default: ;
  endcase
  cfg.cand_limit = 11'(candidates);
  cfg.cce_limit = 12'(cces);
  return cfg;
endfunction

// Limits of random cells, tight often enough that parts drop in many slots
function automatic int unsigned random_limit_mode();
  if (chance(35)) return LimitTight;
  if (chance(50)) return LimitMedium;
  return LimitAny;
endfunction

// Outcome of the rules checked at the swap for a commit of cfg on a cell, with the active banks
// as they are now
function automatic int unsigned expected_swap(int unsigned cell_index, cell_cfg_t cfg);
  return swap_reason(fw_cfg, fw_configured, Cells, CrossCarrier, cell_index, cfg);
endfunction

// A new configuration in the cell's present role that the swap will take. A scheduling cell's
// new size pool can push its group past 16 variants together with the sizes its members keep, so
// such a draw is retried, and the last resort is the active configuration with new M values.
function automatic cell_cfg_t random_for_role(int unsigned cell_index);
  cell_cfg_t cfg;
  int unsigned m;
  for (int attempt = 0; attempt < 8; attempt++) begin
    gen_knobs_t knobs = default_knobs(fw_cfg[cell_index].numerology);
    knobs.dense_percent = urange(50, 95);
    knobs.limit_mode = random_limit_mode();
    if (fw_cfg[cell_index].scheduled) begin
      cfg = member_limits(scheduled_member(fw_cfg[fw_cfg[cell_index].sched_cell],
                                           fw_cfg[cell_index].sched_cell, $urandom % 8, 8));
      cfg.numerology = fw_cfg[cell_index].numerology;
    end else begin
      cfg = random_cell(knobs);
    end
    if (shadow_reason(cfg) == ReasonNone && expected_swap(cell_index, cfg) == ReasonNone)
      return cfg;
  end
  cfg = fw_cfg[cell_index];
  for (int k = 0; k < NumSets; k++) begin
    for (int level = 0; level < NumLevels; level++) begin
      m = urange(0, 8);
      cfg.sets[k].m[level] = 4'(m);
    end
  end
  return cfg;
endfunction

// Firmware activity during random traffic
bit random_stop;
bit random_firmware_done;

// Keeps every cell from ticking while a write that a tick samples (CELL_ACTIVE, COMMIT) is in
// flight. A write completing in the cycle of a tick is an open point of the specification, and
// the random run is not the place to decide it.
task automatic hold_ticks(input bit on);
  for (int c = 0; c < 8; c++) u_timing.held[c] = on;
  if (on) begin
    while (u_timing.queued.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
  end
endtask

// The cell's tick after the one that carries a commit waits for the swap, as it does in real
// operation, where a plan ends long before the next slot's tick. Feedback settings reach the
// delay lines at the first tick after the swap, so this keeps that tick well defined.
task automatic settle_commit(input int unsigned cell_index);
  bit [31:0] status;
  int unsigned sent_before = u_timing.sent[cell_index];
  wait (u_timing.sent[cell_index] != sent_before);
  u_timing.held[cell_index] = 1'b1;
  for (int i = 0; i < 400; i++) begin
    fw_cell_status(cell_index, status);
    if (!status[0]) break;
    repeat (20) @(posedge clk);
  end
  u_timing.held[cell_index] = 1'b0;
endtask

int unsigned swap_refusals;

// Commits a shadow already written and checks the outcome that the rules predict: refused at
// the request, withdrawn, refused at the swap or taken. Only this process commits during the
// random run, so fw_cfg holds the active banks until the swap.
task automatic random_commit(input int unsigned cell_index, input cell_cfg_t cfg,
                             input bit withdraw, output bit taken);
  bit [31:0] status;
  int unsigned request_code = shadow_reason(cfg);
  int unsigned swap_code = expected_swap(cell_index, cfg);
  bit [31:0] refusal_bits;

  // A withdrawal must also reach the block before the cell's next tick
  hold_ticks(1'b1);
  fw_request_commit(cell_index, status);
  refusal_bits = status & 32'hFC;
  if (withdraw && status[0]) wr(cell_reg(cell_index, OffCommit), 32'd0);
  hold_ticks(1'b0);
  if (request_code != ReasonNone) begin
    check(!status[0] && status[2] && !status[3] && status[7:4] == 4'(request_code),
          $sformatf("cell %0d refused at the request with code %0d, CELL_STATUS 0x%08h",
                    cell_index, request_code, status));
    taken = 1'b0;
    return;
  end
  check(status[0], $sformatf("cell %0d commit request accepted, CELL_STATUS 0x%08h", cell_index,
                             status));
  if (status[0]) settle_commit(cell_index);
  fw_wait_commit(cell_index, 400, status);
  if (withdraw) begin
    check((status & 32'hFC) == refusal_bits,
          $sformatf("cell %0d withdrawal left CELL_STATUS 0x%08h", cell_index, status));
    taken = 1'b0;
  end else if (swap_code != ReasonNone) begin
    check(status[2] && status[3] && status[7:4] == 4'(swap_code),
          $sformatf("cell %0d refused at the swap with code %0d, CELL_STATUS 0x%08h", cell_index,
                    swap_code, status));
    swap_refusals++;
    taken = 1'b0;
  end else begin
    check(status[1] && !status[2], $sformatf("cell %0d commit taken, CELL_STATUS 0x%08h",
                                             cell_index, status));
    taken = 1'b1;
  end
endtask

task automatic random_firmware();
  while (!random_stop) begin
    int unsigned cell_index = $urandom % Cells;
    int unsigned action = $urandom % 100;
    bit taken;
    repeat (urange(200, 4000)) @(posedge clk);
    if (random_stop) break;
    if (action < 40) begin
      cell_cfg_t next = random_for_role(cell_index);
      fw_update_cell(cell_index, next);
      random_commit(cell_index, next, chance(5), taken);
      if (taken) fw_cfg[cell_index] = next;
    end else if (action < 48) begin
      cell_cfg_t bad = break_rule(fw_cfg[cell_index], urange(1, 15));
      fw_update_cell(cell_index, bad);
      random_commit(cell_index, bad, 1'b0, taken);
      if (taken) fw_cfg[cell_index] = bad;
      else fw_update_cell(cell_index, fw_cfg[cell_index]);
    end else if (action < 52 && Cells > 1 && CrossCarrier) begin
      // Role change, which the swap refuses on purpose when the scheduler is the cell itself or
      // scheduled, when the cell schedules others, or when the group passes 16 variants
      cell_cfg_t next = fw_cfg[cell_index];
      int unsigned scheduler = $urandom % Cells;
      if (next.scheduled) next.scheduled = 1'b0;
      else next = member_limits(scheduled_member(fw_cfg[scheduler], scheduler, $urandom % 8, 8));
      next.numerology = fw_cfg[cell_index].numerology;
      fw_update_cell(cell_index, next);
      random_commit(cell_index, next, 1'b0, taken);
      if (taken) fw_cfg[cell_index] = next;
      else fw_update_cell(cell_index, fw_cfg[cell_index]);
    end else if (action < 70) begin
      hold_ticks(1'b1);
      fw_set_active(chance(60) ? all_cells() : 8'($urandom) & all_cells());
      hold_ticks(1'b0);
    end else if (action < 78) begin
      wr(RegIrqStatus, $urandom);
    end else if (action < 82) begin
      wr(counter_reg(cell_index, OffCellEvents), $urandom);
    end else if (action < 86) begin
      // Kept at or above the model's bound for plans that send nothing, whose completion the
      // ports do not show
      wr(RegDeadline, urange(4000, 8000));
    end else if (action < 92) begin
      u_lanes.set_busy(urange(0, 80));
      u_estimator.busy_percent = urange(0, 70);
      u_lanes.min_latency = urange(1, 50);
      u_lanes.max_latency = u_lanes.min_latency + urange(0, 2000);
    end else begin
      wr(RegIrqEnable, $urandom);
    end
  end
  random_firmware_done = 1'b1;
endtask

// Ticks that must be dropped: wrong numerology, slot past the frame or a cell outside the build
// (numerology 5 in the flagship). A negative kind draws one.
task automatic bad_tick(input int kind = -1);
  int unsigned cell_index = $urandom % Cells;
  int unsigned numerology = fw_cfg[cell_index].numerology;
  if (kind < 0) kind = $urandom % 3;
  case (kind)
    0: u_timing.send(cell_index, $urandom % 1024, 0, (numerology + urange(1, 7)) % 8);
    1: u_timing.send(cell_index, $urandom % 1024, slots_per_frame(numerology) + $urandom % 8,
                     numerology);
    default:
    u_timing.send(Cells == 8 ? cell_index : urange(Cells, 7), 0, 0, Cells == 8 ? 5 : numerology);
  endcase
endtask

// A slot is a round in which every cell ticks. A round in which firmware held a cell back for a
// commit is run but not counted.
task automatic test_random_slots();
  int unsigned slots = plusarg_or("SLOTS", 20000);
  int unsigned slots_done = 0;
  int unsigned partial_rounds = 0;
  int unsigned drop_slots = 0;
  int unsigned carrier_drop_slots = 0;
  int unsigned rollback_slots = 0;
  int unsigned overflow_slots = 0;
  bit [7:0] sched_mask = '0;
  bit every_cell_configured[8];
  int unsigned members[2][3] = '{'{1, 4, 5}, '{3, 6, 7}};
  string shard;
  bit passed;
  real share;

  // Configurations, with up to two cross-carrier groups of up to three scheduled cells
  for (int c = 0; c < Cells; c++) begin
    gen_knobs_t knobs = default_knobs($urandom % 4);
    knobs.dense_percent = urange(60, 95);
    knobs.limit_mode = random_limit_mode();
    fw_cfg[c] = random_cell(knobs);
  end
  if (CrossCarrier) begin
    for (int g = 0; g < 2; g++) begin
      int unsigned scheduler = 2 * g;
      if (chance(15)) continue;
      for (int i = 0; i < 3; i++) begin
        int unsigned member = members[g][i];
        if (!chance(65)) continue;
        fw_cfg[member] =
            member_limits(scheduled_member(fw_cfg[scheduler], scheduler, $urandom % 8, 8));
        sched_mask[member] = 1'b1;
      end
    end
  end

  // Every drawn configuration must pass, so a refusal here is a fault of the generator
  for (int c = 0; c < Cells; c++) every_cell_configured[c] = 1'b1;
  for (int c = 0; c < Cells; c++) begin
    check(shadow_reason(fw_cfg[c]) == ReasonNone,
          $sformatf("generated cell %0d breaks rule %0d", c, shadow_reason(fw_cfg[c])));
    check(group_variants(fw_cfg, every_cell_configured, Cells, c, fw_cfg[c]) <= 16,
          $sformatf("generated group of cell %0d has %0d variants", c,
                    group_variants(fw_cfg, every_cell_configured, Cells, c, fw_cfg[c])));
  end
  fw_start($urandom % 4, 32'd8000);
  for (int c = 0; c < Cells; c++) fw_follow_cell(c, $urandom);
  fw_configure_cells(all_cells() & ~sched_mask);
  if (sched_mask != 0) fw_configure_cells(sched_mask);
  fw_set_active(all_cells());
  traffic_defaults();
  u_lanes.stale_percent = 1;
  u_lanes.bogus_percent = 1;
  u_lanes.bad_cell_percent = (Cells < 8) ? 1 : 0;

  // Ticks go on until firmware has finished its last action, which may wait for a commit
  random_stop = 1'b0;
  random_firmware_done = 1'b0;
  fork
    random_firmware();
    begin
      while (slots_done < slots || !random_firmware_done) begin
        int unsigned sent_before[8];
        longint unsigned drops = model.stat_drop_plans;
        longint unsigned carrier_drops = model.stat_scheduled_drop_plans;
        longint unsigned rollbacks = model.stat_rollback_plans;
        longint unsigned overflows = model.stat_overflow_plans;
        bit every_cell = 1'b1;
        for (int c = 0; c < Cells; c++) sent_before[c] = u_timing.sent[c];
        // Every kind of dropped tick once in the first round, so that a short run has them all
        if (slots_done == 0 && partial_rounds == 0) begin
          for (int kind = 0; kind < 3; kind++) bad_tick(kind);
        end else if (chance(1)) begin
          bad_tick();
        end
        u_timing.run_fast_round(1'b1);
        for (int c = 0; c < Cells; c++) if (u_timing.sent[c] == sent_before[c]) every_cell = 1'b0;
        if (!every_cell) begin
          partial_rounds++;
          continue;
        end
        slots_done++;
        if (model.stat_drop_plans != drops) drop_slots++;
        if (model.stat_scheduled_drop_plans != carrier_drops) carrier_drop_slots++;
        if (model.stat_rollback_plans != rollbacks) rollback_slots++;
        if (model.stat_overflow_plans != overflows) overflow_slots++;
        if (slots_done % 1000 == 0) note($sformatf("%0d slots", slots_done));
        if (slots_done >= slots) random_stop = 1'b1;
      end
    end
  join
  wait_drained(64);
  shard = $sformatf("%s/%0d", BuildName, plusarg_or("SHARD", 1));
  passed = slots_done >= slots && model.errors == 0 && model.plans_checked > 0;
  share = 100.0 * real'(carrier_drop_slots) / real'(slots_done > 0 ? slots_done : 1);
  $display("TARGET2 shard=%s slots=%0d cells=%0d partial_rounds=%0d plans=%0d jobs=%0d ce=%0d %s",
           shard, slots_done, Cells, partial_rounds, model.plans_checked, model.jobs_checked,
           model.ce_checked, $sformatf("errors=%0d %s", model.errors, passed ? "PASS" : "FAIL"));
  $display("%s", $sformatf({"TARGET2 shard=%s slots_with_drop=%0d",
                            " slots_with_scheduled_carrier_drop=%0d (%0.2f%%)",
                            " slots_with_rollback=%0d slots_with_common_overflow=%0d",
                            " outcomes_compared=%0d"}, shard, drop_slots, carrier_drop_slots,
                           share, rollback_slots, overflow_slots, outcomes_compared));
  $display("TARGET2 shard=%s apb_back_to_back=%0d apb_handovers=%0d swap_refusals=%0d", shard,
           u_apb.back_to_back, u_apb.handovers, swap_refusals);
  check(model.plans_checked > 0, "random_slots checked some plans");
  check(u_apb.handovers > 0, "outcome reads and firmware met back to back on the bus");
  check(outcomes_compared > 0, "random_slots compared plan outcomes");
  if (CrossCarrier && sched_mask != 0)
    check(carrier_drop_slots > 0, "a scheduled carrier dropped parts in some slot");
endtask

// idle_slots

task automatic test_idle_slots();
  int unsigned slots = plusarg_or("SLOTS", 1000);
  string names[7] = '{"store", "hash", "tracker", "budget", "emitter", "feedback", "any"};
  longint unsigned worked;
  bit failed = 1'b0;

  // Outcome reads between slots would wake the store
  u_timing.outcome_hook = 1'b0;
  check(slots < 2560, "idle window shorter than the longest periodicity");
  fw_start(1);
  for (int c = 0; c < Cells; c++) u_timing.set_cell(c, 3, 300 + c, 5);

  // One set per cell, due in the first slot after the window
  for (int c = 0; c < Cells; c++) begin
    int unsigned first = u_timing.frame[c] * 80 + u_timing.slot[c] + 1;
    fw_cfg[c] = worst_cell(3, 1'b0);
    for (int k = 0; k < NumSets; k++) begin
      fw_cfg[c].sets[k].periodicity = 12'd2560;
      fw_cfg[c].sets[k].offset = 12'((first + slots) % 2560);
      fw_cfg[c].sets[k].duration = 12'd1;
    end
  end
  fw_configure_cells(all_cells());
  fw_set_active(all_cells());
  traffic_clean();
  wait_drained(64);

  duty_cycles = 0;
  for (int u = 0; u < 7; u++) duty_count[u] = 0;
  stamp_steps = 0;
  duty_on = 1'b1;
  u_timing.run_slots(slots, Target3SlotCycles);
  duty_on = 1'b0;

  for (int u = 0; u < 7; u++) begin
    real duty = real'(duty_count[u]) / real'(duty_cycles);
    $display("TARGET3 unit=%s duty=%0.5f cycles=%0d limit=0.01 %s", names[u], duty, duty_cycles,
             (duty < 0.01) ? "PASS" : "FAIL");
    check(duty < 0.01, $sformatf("target3 %s duty %0.5f", names[u], duty));
  end
  check(duty_cycles >= longint'(slots) * Target3SlotCycles, "target3 window length");

  // The calendar is outside target 3, but its stamp counter should still stop between the
  // ticks of quiet slots. It runs while a tick is evaluated, so the bound is looser.
  begin
    real stamp_duty = real'(stamp_steps) / real'(duty_cycles);
    $display("STAMP duty=%0.5f cycles=%0d limit=0.05 %s", stamp_duty, duty_cycles,
             (stamp_duty < 0.05) ? "PASS" : "FAIL");
    check(stamp_duty < 0.05, $sformatf("stamp counter steps in %0.5f of quiet cycles", stamp_duty));
  end

  // The slot after the window has work, and some enable must rise for it
  worked = 0;
  fork
    u_timing.run_slot(0, 3000);
    repeat (3000) begin
      @(posedge clk);
      if (unit_clk_en != 0) worked++;
    end
  join
  check(worked != 0, "clock enables rise in a slot with occasions");
endtask

// test_mode

task automatic test_test_mode();
  test_mode = 1'b1;
  reset_dut(5);
  for (int c = 0; c < Cells; c++) fw_cfg[c] = busy_cell(1, LimitAny);
  bring_up(all_cells(), 1);
  traffic_defaults();
  u_timing.run_slots(8, 1500);
  reset_dut(3);
  first_cycle_after_reset(u_lanes.result_word(16'h0, 0, 1'b0, 3'd0));
  fw_start(2);
  fw_configure_cells(all_cells());
  fw_set_active(all_cells());
  u_timing.run_slots(6, 1500);
  wait_drained(32);
  check(test_mode_enable_errors == 0,
        $sformatf("%0d cycles in test mode with a clock enable low", test_mode_enable_errors));
endtask

// Limits per scheduled cell

function automatic bit cross_carrier_build();
  if (CrossCarrier) return 1'b1;
  note("no cross-carrier scheduling in this build");
  return 1'b0;
endfunction

// A scheduled copy of the scheduling cell's rows, with the same M values and DCI sizes
function automatic cell_cfg_t carrier_copy(cell_cfg_t base, int unsigned sched_cell,
                                           int unsigned n_ci);
  cell_cfg_t cfg = base;
  cfg.scheduled = 1'b1;
  cfg.sched_cell = 3'(sched_cell);
  cfg.n_ci = 3'(n_ci);
  cfg.rnti = base.rnti + 16'(n_ci + 1);
  cfg.cell_id = base.cell_id + 10'(n_ci + 1);
  cfg.cand_limit = 11'd1000;
  cfg.cce_limit = 12'd2048;
  return cfg;
endfunction

// Commits the cells of a mask, scheduling cells before the cells they schedule
task automatic group_update(input bit [7:0] mask);
  bit [7:0] members = '0;
  for (int c = 0; c < Cells; c++) begin
    if (!mask[c]) continue;
    if (!u_timing.ticking[c]) fw_follow_cell(c, 0);
    if (fw_cfg[c].scheduled) members[c] = 1'b1;
  end
  if ((mask & ~members) != '0) fw_configure_cells(mask & ~members);
  if (members != '0) fw_configure_cells(members);
  wait_drained(32);
endtask

task automatic group_bring_up(input bit [7:0] mask, input int unsigned epoch);
  fw_start(epoch);
  group_update(mask);
  fw_set_active(mask);
endtask

// Jobs and CE requests the model matched since a mark
longint unsigned jobs_mark;
longint unsigned ce_mark;

function automatic void mark_outputs();
  jobs_mark = model.jobs_checked;
  ce_mark = model.ce_checked;
endfunction

function automatic void expect_outputs(int unsigned jobs, int unsigned cces, string what);
  check(model.jobs_checked - jobs_mark == jobs && model.ce_checked - ce_mark == cces,
        $sformatf("%s: %0d jobs and %0d CE requests, expected %0d and %0d", what,
                  model.jobs_checked - jobs_mark, model.ce_checked - ce_mark, jobs, cces));
endfunction

// sched_limits_example

task automatic test_sched_limits_example();
  cell_cfg_t cfg;
  int unsigned coresets[5] = '{0, 0, 0, 1, 1};
  int unsigned symbols[5] = '{0, 2, 4, 0, 2};
  if (!cross_carrier_build()) begin
    fw_start(0);
    return;
  end

  // Sets 0 to 4 in every slot, eight candidates each on five occasions. Sets 5 to 9 repeat
  // them with another DCI size in odd slots, with priorities interleaved, so cell 0 has 80.
  cfg = empty_cell(1);
  cfg.coreset[0].n_cce = 9'd8;
  cfg.coreset[1].n_cce = 9'd8;
  cfg.cand_limit = 11'd44;
  for (int i = 0; i < 5; i++) begin
    cfg.sets[i] = every_slot_set(coresets[i], symbols[i], 1'b0, 2 * i, 8'd40, 8'd0,
                                 levels(8, 0, 0, 0, 0));
    cfg.sets[5+i] = every_slot_set(coresets[i], symbols[i], 1'b0, 2 * i + 1, 8'd52, 8'd0,
                                   levels(8, 0, 0, 0, 0));
    cfg.sets[5+i].periodicity = 12'd2;
    cfg.sets[5+i].offset = 12'd1;
  end
  fw_cfg[0] = cfg;
  fw_cfg[1] = carrier_copy(cfg, 0, 1);
  fw_cfg[1].cand_limit = 11'd44;
  for (int i = 0; i < 5; i++) begin
    fw_cfg[1].sets[i].dci_size0 = 8'd44;
    fw_cfg[1].sets[5+i].enable = 1'b0;
  end
  group_bring_up(8'h03, 1);
  traffic_clean();

  for (int i = 0; i < 6; i++) begin
    mark_outputs();
    u_timing.run_slots(1, 3000);
    if (u_timing.last_slot[0] % 2 == 1) begin
      expect_outcome(0, 0, 40, 24, 5, "80 candidates against 44");
      expect_outputs(80, 40, "odd slot");
    end else begin
      expect_outcome(0, 0, 40, 40, 0, "40 candidates against 44");
      expect_outputs(80, 40, "even slot");
    end
    expect_outcome(1, 0, 40, 40, 0, "40 candidates against 44");
  end
endtask

// sched_identical_carriers

task automatic identical_slot(input string what);
  bit [31:0] own_word;
  bit [31:0] other_word;
  bit [31:0] slot_word;
  mark_outputs();
  u_timing.run_slots(1, 3000);
  wait_drained(48);
  repeat (24) @(posedge clk);
  rd(counter_reg(0, OffLastPlan), own_word);
  rd(counter_reg(1, OffLastPlan), other_word);
  rd(counter_reg(0, OffLastPlanSlot), slot_word);
  if (slot_word != plan_slot_word(0)) return;
  check(own_word == other_word,
        $sformatf("%s: identical carriers count alike, LAST_PLAN 0x%08h and 0x%08h", what,
                  own_word, other_word));
  expect_outputs(own_word[15:0], own_word[27:16], what);
endtask

task automatic test_sched_identical_carriers();
  cell_cfg_t cfg;
  if (!cross_carrier_build()) begin
    fw_start(0);
    return;
  end

  // Set 0 covers its CORESET at L = 2 and 4, so it has 24 candidates whatever Y is
  cfg = empty_cell(1);
  cfg.coreset[0].n_cce = 9'd16;
  cfg.n_ci = 3'd2;
  cfg.sets[0] = every_slot_set(0, 0, 1'b0, 0, 8'd40, 8'd56, levels(0, 8, 4, 0, 0));
  cfg.sets[1] = every_slot_set(1, 0, 1'b0, 1, 8'd40, 8'd0, levels(4, 2, 2, 1, 1));
  cfg.sets[2] = every_slot_set(2, 3, 1'b0, 2, 8'd44, 8'd0, levels(3, 3, 2, 1, 0));
  fw_cfg[0] = cfg;
  fw_cfg[1] = carrier_copy(cfg, 0, 2);
  group_bring_up(8'h03, 1);
  traffic_clean();
  for (int i = 0; i < 4; i++) identical_slot("directed rows");

  // Random user-specific rows, copied to the scheduled carrier
  for (int round = 0; round < 3; round++) begin
    cfg = busy_cell(1, LimitLoose);
    for (int k = 0; k < NumSets; k++) cfg.sets[k].common = 1'b0;
    fw_cfg[0] = cfg;
    fw_cfg[1] = carrier_copy(cfg, 0, cfg.n_ci);
    group_update(8'h03);
    for (int i = 0; i < 6; i++) identical_slot($sformatf("random rows %0d", round));
  end
endtask

// sched_shared_rollback

task automatic test_sched_shared_rollback();
  cell_cfg_t cfg;
  if (!cross_carrier_build()) begin
    fw_start(0);
    return;
  end

  // Cell 0 keeps 20 candidates on three occasions. Cell 1 has the same rows, and its second
  // part adds a DCI size, so it brings 8 shared and 8 new candidates and overflows.
  cfg = empty_cell(1);
  for (int p = 0; p < NumCoresets; p++) cfg.coreset[p].n_cce = 9'd8;
  cfg.sets[0] = every_slot_set(0, 0, 1'b0, 0, 8'd40, 8'd0, levels(8, 0, 0, 0, 0));
  cfg.sets[1] = every_slot_set(1, 0, 1'b0, 1, 8'd40, 8'd0, levels(8, 0, 0, 0, 0));
  cfg.sets[2] = every_slot_set(2, 0, 1'b0, 2, 8'd40, 8'd0, levels(0, 4, 0, 0, 0));
  fw_cfg[0] = cfg;
  fw_cfg[1] = carrier_copy(cfg, 0, 1);
  fw_cfg[1].sets[1].dci_size1 = 8'd48;
  fw_cfg[1].cand_limit = 11'd12;
  group_bring_up(8'h03, 1);
  traffic_clean();
  for (int i = 0; i < 3; i++) begin
    mark_outputs();
    u_timing.run_slots(1, 3000);
    expect_outcome(0, 0, 20, 24, 0, "scheduling cell fits");
    expect_outcome(1, 0, 8, 8, 2, "candidate limit 12");
    expect_outputs(20, 24, "rollback of shared and new candidates");
  end

  // The same on the CCE limit
  fw_cfg[1].cand_limit = 11'd1000;
  fw_cfg[1].cce_limit = 12'd12;
  group_update(8'h02);
  for (int i = 0; i < 3; i++) begin
    mark_outputs();
    u_timing.run_slots(1, 3000);
    expect_outcome(0, 0, 20, 24, 0, "scheduling cell fits");
    expect_outcome(1, 0, 8, 8, 2, "CCE limit 12");
    expect_outputs(20, 24, "rollback on the CCE limit");
  end

  // Cell 0 monitors half of set 1's positions, so cells 1 and 2 each bring four shared and four
  // new candidates there, and both roll back in the same plan
  fw_cfg[0].sets[1].m = levels(4, 0, 0, 0, 0);
  fw_cfg[1] = carrier_copy(cfg, 0, 1);
  fw_cfg[1].cand_limit = 11'd12;
  fw_cfg[2] = carrier_copy(cfg, 0, 2);
  fw_cfg[2].cand_limit = 11'd8;
  group_update(8'h07);
  fw_set_active(8'h07);
  for (int i = 0; i < 4; i++) begin
    mark_outputs();
    u_timing.run_slots(1, 3000);
    expect_outcome(0, 0, 16, 20, 0, "scheduling cell fits");
    expect_outcome(1, 0, 8, 8, 2, "candidate limit 12, half shared");
    expect_outcome(2, 0, 8, 8, 2, "candidate limit 8, half shared");
    expect_outputs(16, 20, "two carriers rolled back");
  end
endtask

// sched_common_overflow

task automatic test_sched_common_overflow();
  cell_cfg_t cfg;
  if (!cross_carrier_build()) begin
    fw_start(0);
    return;
  end

  // Cell 0's common sets give 50 candidates on 34 CCEs whatever Y is, against a limit of 44.
  // Cell 1's parts give 28 on 16 CCEs.
  cfg = empty_cell(1);
  cfg.coreset[0].n_cce = 9'd32;
  cfg.coreset[1].n_cce = 9'd8;
  cfg.coreset[2].n_cce = 9'd8;
  cfg.cand_limit = 11'd44;
  cfg.sets[0] = every_slot_set(0, 0, 1'b1, 0, 8'd40, 8'd56, levels(8, 8, 8, 0, 0));
  cfg.sets[1] = every_slot_set(1, 0, 1'b1, 0, 8'd40, 8'd0, levels(2, 0, 0, 0, 0));
  cfg.sets[2] = every_slot_set(2, 0, 1'b0, 0, 8'd40, 8'd0, levels(8, 0, 0, 0, 0));
  cfg.sets[3] = every_slot_set(2, 3, 1'b0, 1, 8'd40, 8'd0, levels(8, 4, 0, 0, 0));
  fw_cfg[0] = cfg;
  fw_cfg[1] = carrier_copy(cfg, 0, 1);
  fw_cfg[1].sets[2].dci_size1 = 8'd48;
  fw_cfg[1].cand_limit = 11'd44;
  group_bring_up(8'h03, 1);
  traffic_clean();
  fw_clear_irq();
  for (int i = 0; i < 3; i++) begin
    u_timing.run_slots(1, 3000);
    expect_outcome(0, 0, 50, 34, 2, "common overflow");
    expect_outcome(1, 0, 28, 16, 0, "scheduled carrier fits");
  end
  rd_expect(RegIrqStatus, 32'h4, 32'h4, "IRQ_STATUS.common_overflow");
  rd_expect(counter_reg(0, OffCellEvents), 32'h3, 32'h3, "cell 0 common_overflow and set_dropped");
  rd_expect(counter_reg(1, OffCellEvents), 32'h0, 32'h3, "cell 1 has neither event");
  rd_expect(counter_reg(1, OffCommonOverflows), 32'd0, '1, "cell 1 COMMON_OVERFLOWS");

  // Cell 1 over its own limit as well
  fw_cfg[1].cand_limit = 11'd20;
  group_update(8'h02);
  for (int i = 0; i < 3; i++) begin
    u_timing.run_slots(1, 3000);
    expect_outcome(0, 0, 50, 34, 2, "common overflow");
    expect_outcome(1, 0, 16, 8, 1, "scheduled carrier over 20");
  end
  rd_expect(counter_reg(1, OffCellEvents), 32'h2, 32'h3, "cell 1 set_dropped only");
endtask

// sched_zero_limits

task automatic test_sched_zero_limits();
  cell_cfg_t cfg;
  if (!cross_carrier_build()) begin
    fw_start(0);
    return;
  end

  // Cell 0 keeps 14 candidates on 24 CCEs. Cell 1 repeats its candidates with a candidate limit
  // of 0, so only LAST_PLAN shows the drop. Cell 2 has its own DCI size and a CCE limit of 0.
  cfg = empty_cell(1);
  cfg.coreset[0].n_cce = 9'd8;
  cfg.coreset[1].n_cce = 9'd8;
  cfg.sets[0] = every_slot_set(0, 0, 1'b1, 0, 8'd40, 8'd0, levels(0, 4, 0, 0, 0));
  cfg.sets[1] = every_slot_set(1, 0, 1'b0, 0, 8'd40, 8'd0, levels(8, 0, 0, 0, 0));
  cfg.sets[2] = every_slot_set(0, 4, 1'b0, 1, 8'd44, 8'd0, levels(0, 0, 2, 0, 0));
  fw_cfg[0] = cfg;
  fw_cfg[1] = carrier_copy(cfg, 0, 1);
  fw_cfg[1].cand_limit = 11'd0;
  fw_cfg[2] = carrier_copy(cfg, 0, 2);
  fw_cfg[2].cce_limit = 12'd0;
  fw_cfg[2].sets[1].dci_size0 = 8'd48;
  fw_cfg[2].sets[2].dci_size0 = 8'd48;
  group_bring_up(8'h07, 1);
  traffic_clean();
  for (int i = 0; i < 3; i++) begin
    mark_outputs();
    u_timing.run_slots(1, 3000);
    expect_outcome(0, 0, 14, 24, 0, "limits loose");
    expect_outcome(1, 0, 0, 0, 2, "candidate limit 0");
    expect_outcome(2, 0, 0, 0, 2, "CCE limit 0");
    expect_outputs(14, 24, "zero limits");
  end

  // Cell 0 at a candidate limit of 0 overflows on its common set
  fw_cfg[0].cand_limit = 11'd0;
  group_update(8'h01);
  for (int i = 0; i < 3; i++) begin
    mark_outputs();
    u_timing.run_slots(1, 3000);
    expect_outcome(0, 0, 4, 8, 2, "common overflow at limit 0");
    expect_outcome(1, 0, 0, 0, 2, "candidate limit 0");
    expect_outcome(2, 0, 0, 0, 2, "CCE limit 0");
    expect_outputs(4, 8, "common overflow, zero limits");
  end

  // Both limits 0 on cell 1, cell 2 loose again
  fw_cfg[1].cce_limit = 12'd0;
  fw_cfg[2].cce_limit = 12'd2048;
  group_update(8'h06);
  for (int i = 0; i < 3; i++) begin
    mark_outputs();
    u_timing.run_slots(1, 3000);
    expect_outcome(0, 0, 4, 8, 2, "common overflow at limit 0");
    expect_outcome(1, 0, 0, 0, 2, "both limits 0");
    expect_outcome(2, 0, 10, 16, 0, "limits loose");
    expect_outputs(14, 24, "cell 2 kept");
  end
endtask

// sched_p2

task automatic test_sched_p2();
  cell_cfg_t cfg;
  if (!cross_carrier_build()) begin
    fw_start(0);
    return;
  end

  // N = 16, L = 8, M = 2: both carriers start at CCEs 0 and 8 whatever Y and n_CI are
  cfg = empty_cell(1);
  cfg.coreset[0].n_cce = 9'd16;
  cfg.n_ci = 3'd0;
  cfg.sets[0] = every_slot_set(0, 0, 1'b0, 0, 8'd40, 8'd56, levels(0, 0, 0, 2, 0));
  fw_cfg[0] = cfg;
  fw_cfg[1] = carrier_copy(cfg, 0, 1);
  fw_cfg[1].cand_limit = 11'd3;
  group_bring_up(8'h03, 1);
  traffic_clean();
  for (int i = 0; i < 4; i++) begin
    mark_outputs();
    u_timing.run_slots(1, 3000);
    expect_outcome(0, 0, 4, 16, 0, "four candidates");
    expect_outcome(1, 0, 0, 0, 1, "four candidates against 3");
    expect_outputs(4, 16, "P2");
  end
endtask

// sched_own_absent

// Cell 0 plans its common set 0 (two candidates on eight CCEs) and set 3 on CORESET 0 at L = 2,
// which it does not monitor here. m[d] is set 3's M on carrier d and joins marks the scheduled
// carriers that monitor it. N is 48, so every candidate of set 3 has its own CCEs.
task automatic own_absent_slots(input string what, input int unsigned m[3],
                                input bit [2:0] joins);
  int unsigned jobs = 2;
  int unsigned cces = 8;
  bit [31:0] slot_word;
  for (int d = 1; d < 3; d++) begin
    if (!joins[d]) continue;
    jobs += m[d];
    cces += 2 * m[d];
  end
  for (int i = 0; i < 3; i++) begin
    mark_outputs();
    u_timing.run_slots(1, 3000);
    expect_outcome(0, 0, 2, 8, 0, {what, ", common set only"});
    for (int d = 1; d < 3; d++) begin
      if (joins[d]) begin
        expect_outcome(d, 0, m[d], 2 * m[d], 0, what);
      end else begin
        rd(counter_reg(d, OffLastPlanSlot), slot_word);
        check(slot_word != plan_slot_word(0), $sformatf("%s: cell %0d takes no part, %s 0x%08h",
                                                        what, d, "LAST_PLAN_SLOT", slot_word));
      end
    end
    expect_outputs(jobs, cces, what);
  end
endtask

function automatic void own_absent_m(int unsigned m0, int unsigned m1, int unsigned m2);
  fw_cfg[0].sets[3].m = levels(0, m0, 0, 0, 0);
  fw_cfg[1].sets[3].m = levels(0, m1, 0, 0, 0);
  fw_cfg[2].sets[3].m = levels(0, m2, 0, 0, 0);
endfunction

task automatic test_sched_own_absent();
  cell_cfg_t cfg;
  bit sent;
  if (!cross_carrier_build()) begin
    fw_start(0);
    return;
  end

  // Set 3 of cell 0 is only for group 1, and cell 0 stays in group 0
  cfg = empty_cell(1);
  cfg.sets[0] = every_slot_set(1, 0, 1'b1, 0, 8'd40, 8'd0, levels(0, 0, 2, 0, 0));
  cfg.sets[3] = every_slot_set(0, 0, 1'b0, 0, 8'd40, 8'd0, levels(0, 2, 0, 0, 0));
  cfg.sets[3].group_mask = 2'b10;
  fw_cfg[0] = cfg;
  fw_cfg[1] = carrier_copy(cfg, 0, 1);
  fw_cfg[1].sets[3].group_mask = 2'b11;
  fw_cfg[2] = carrier_copy(cfg, 0, 2);
  fw_cfg[2].sets[3].group_mask = 2'b11;
  own_absent_m(2, 8, 0);
  group_bring_up(8'h03, 1);
  traffic_clean();
  own_absent_slots("group mask, M 2 and 8", '{2, 8, 0}, 3'b010);

  own_absent_m(8, 2, 0);
  group_update(8'h03);
  own_absent_slots("group mask, M 8 and 2", '{8, 2, 0}, 3'b010);

  // Two scheduled carriers
  own_absent_m(2, 3, 6);
  group_update(8'h07);
  fw_set_active(8'h07);
  own_absent_slots("group mask, M 2, 3 and 6", '{2, 3, 6}, 3'b110);

  own_absent_m(7, 4, 3);
  group_update(8'h07);
  own_absent_slots("group mask, M 7, 4 and 3", '{7, 4, 3}, 3'b110);

  // The largest M on a scheduled carrier that is out of its group as well
  own_absent_m(2, 5, 8);
  fw_cfg[2].sets[3].group_mask = 2'b10;
  group_update(8'h07);
  own_absent_slots("M 2, 5 and 8, cell 2 out of its group", '{2, 5, 8}, 3'b010);

  // Cell 0 monitors set 3 in both groups but is put in a long skip. Its common set gives the
  // job that carries the skip.
  fw_cfg[0].sets[3].group_mask = 2'b11;
  fw_cfg[0].skip_delay = 4'd0;
  fw_cfg[0].skip_duration[0] = 8'd250;
  fw_cfg[2].sets[3].group_mask = 2'b11;
  fw_cfg[2].sets[3].enable = 1'b0;
  own_absent_m(2, 8, 0);
  group_update(8'h07);
  u_lanes.keep_carriers = 8'h01;
  u_timing.run_slots(1, 3000);
  wait_outputs_quiet(24);
  u_lanes.answer_carrier(0, 1'b1, 3'd4, sent);
  check(sent, "a job of cell 0 to carry the skip");
  u_lanes.keep_carriers = '0;
  u_timing.run_slots(1, 3000);
  wait_drained(48);
  rd_expect(counter_reg(0, OffCellState), 32'h2, 32'h2, "cell 0 skipping");
  own_absent_slots("skip, M 2 and 8", '{2, 8, 0}, 3'b010);

  own_absent_m(8, 2, 0);
  group_update(8'h03);
  own_absent_slots("skip, M 8 and 2", '{8, 2, 0}, 3'b010);

  fw_cfg[2].sets[3].enable = 1'b1;
  own_absent_m(2, 3, 6);
  group_update(8'h07);
  own_absent_slots("skip, M 2, 3 and 6", '{2, 3, 6}, 3'b110);

  own_absent_m(7, 4, 3);
  group_update(8'h07);
  own_absent_slots("skip, M 7, 4 and 3", '{7, 4, 3}, 3'b110);
  rd_expect(counter_reg(0, OffCellState), 32'h2, 32'h2, "cell 0 still skipping");
endtask

// sched_own_overflow_mmax

// Sets 0 to 2 have prio 0 to 2, each on its own CORESET at one level with N = 48, and each M
// differs on the three carriers. Cell 2 has n_CI 5, so the parts that the cases keep share no
// CCE.
//
//   set  L  cell 0  cell 1  cell 2  Mmax
//   0    2  6       8       3       8
//   1    1  7       2       5       7
//   2    4  8       3       5       8
function automatic cell_cfg_t overflow_mmax_cell();
  cell_cfg_t cfg = empty_cell(1);
  cfg.sets[0] = every_slot_set(0, 0, 1'b0, 0, 8'd40, 8'd0, levels(0, 6, 0, 0, 0));
  cfg.sets[1] = every_slot_set(1, 0, 1'b0, 1, 8'd40, 8'd0, levels(7, 0, 0, 0, 0));
  cfg.sets[2] = every_slot_set(2, 0, 1'b0, 2, 8'd40, 8'd0, levels(0, 0, 8, 0, 0));
  return cfg;
endfunction

task automatic overflow_mmax_slots(input string what, input int unsigned candidates,
                                   input int unsigned cces, input int unsigned dropped,
                                   input int unsigned jobs, input int unsigned ce_requests);
  for (int i = 0; i < 3; i++) begin
    mark_outputs();
    u_timing.run_slots(1, 3000);
    expect_outcome(0, 0, candidates, cces, dropped, what);
    expect_outcome(1, 0, 13, 30, 0, {what, ", cell 1 keeps all"});
    expect_outcome(2, 0, 13, 31, 0, {what, ", cell 2 keeps all"});
    expect_outputs(jobs, ce_requests, what);
  end
endtask

task automatic test_sched_own_overflow_mmax();
  cell_cfg_t cfg;
  if (!cross_carrier_build()) begin
    fw_start(0);
    return;
  end

  // Cell 1 keeps 13 candidates on 30 CCEs and cell 2 13 on 31, 26 jobs and 61 CE requests
  cfg = overflow_mmax_cell();
  cfg.cand_limit = 11'd4;
  fw_cfg[0] = cfg;
  fw_cfg[1] = carrier_copy(cfg, 0, 1);
  fw_cfg[1].sets[0].m = levels(0, 8, 0, 0, 0);
  fw_cfg[1].sets[1].m = levels(2, 0, 0, 0, 0);
  fw_cfg[1].sets[2].m = levels(0, 0, 3, 0, 0);
  fw_cfg[2] = carrier_copy(cfg, 0, 5);
  fw_cfg[2].sets[0].m = levels(0, 3, 0, 0, 0);
  fw_cfg[2].sets[1].m = levels(5, 0, 0, 0, 0);
  fw_cfg[2].sets[2].m = levels(0, 0, 5, 0, 0);
  group_bring_up(8'h07, 1);
  traffic_clean();
  fw_clear_irq();

  // Set 0's six candidates against 4, so cell 0 keeps nothing
  overflow_mmax_slots("prio 0 over cell 0's limit", 0, 0, 3, 26, 61);

  // Set 0 fits in 10 and set 1 does not
  fw_cfg[0].cand_limit = 11'd10;
  group_update(8'h01);
  overflow_mmax_slots("prio 1 over cell 0's limit", 6, 12, 2, 32, 73);
  rd_expect(counter_reg(0, OffCommonOverflows), 32'd0, '1, "cell 0 COMMON_OVERFLOWS");

  // Common set 3 gives four candidates on 16 CCEs against a limit of 3
  fw_cfg[0].cand_limit = 11'd3;
  fw_cfg[0].sets[3] = every_slot_set(1, 4, 1'b1, 0, 8'd40, 8'd0, levels(0, 0, 4, 0, 0));
  group_update(8'h01);
  fw_clear_irq();
  overflow_mmax_slots("common overflow", 4, 16, 3, 30, 77);
  rd_expect(RegIrqStatus, 32'h4, 32'h4, "IRQ_STATUS.common_overflow");
  rd_expect(counter_reg(0, OffCellEvents), 32'h3, 32'h3,
            "cell 0 common_overflow and set_dropped");
  for (int d = 1; d < 3; d++) begin
    rd_expect(counter_reg(d, OffCellEvents), 32'h0, 32'h3,
              $sformatf("cell %0d has neither event", d));
    rd_expect(counter_reg(d, OffDroppedSets), 32'd0, '1, $sformatf("cell %0d DROPPED_SETS", d));
  end
endtask

// small_parts_burst

// The outcome of a carrier's latest plan as the model recorded it, read once it has settled
task automatic expect_model_outcome(input int unsigned carrier, input int unsigned sched_cell,
                                    input string what);
  cal_ref_pkg::cal_outcome_t expected;
  bit [31:0] data;
  wait_drained(48);
  repeat (24) @(posedge clk);
  expected = model.expected_outcome(carrier);
  check(model.outcome_settled(carrier, cycle) &&
            expected.last_plan_slot == plan_slot_word(sched_cell),
        $sformatf("%s: the model has settled the plan of cell %0d", what, carrier));
  rd(counter_reg(carrier, OffLastPlan), data);
  check(data == expected.last_plan,
        $sformatf("%s: LAST_PLAN of cell %0d 0x%08h, model 0x%08h", what, carrier, data,
                  expected.last_plan));
  rd(counter_reg(carrier, OffLastPlanSlot), data);
  check(data == expected.last_plan_slot,
        $sformatf("%s: LAST_PLAN_SLOT of cell %0d 0x%08h, model 0x%08h", what, carrier, data,
                  expected.last_plan_slot));
  note($sformatf("%s: cell %0d LAST_PLAN 0x%08h", what, carrier, expected.last_plan));
endtask

// Ten user-specific sets of one candidate each on CORESET 0. With one level they all start on
// the same CCEs and differ only in DCI size.
function automatic cell_cfg_t one_candidate_cell(bit mixed_levels);
  cell_cfg_t cfg = empty_cell(3);
  int unsigned level;
  int unsigned symbol;
  bit [4:0][3:0] m;
  for (int k = 0; k < NumSets; k++) begin
    level = mixed_levels ? k % NumLevels : 1;
    symbol = (mixed_levels && k >= 5) ? 3 : 0;
    m = '0;
    m[level] = 4'd1;
    cfg.sets[k] = every_slot_set(0, symbol, 1'b0, (k * 7) % NumSets, 8'(40 + 2 * k), 8'd0, m);
  end
  return cfg;
endfunction

// Active for two slots, inactive for 70 ticked slots, then the first active slot. active_mask
// stays set after it.
task automatic burst_after_gap(input bit [7:0] active_mask);
  fw_set_active(active_mask);
  u_timing.run_slots(2, 3000);
  wait_drained(32);
  fw_set_active(8'h00);
  u_timing.run_slots(70, 60);
  fw_set_active(active_mask);
  mark_outputs();
  u_timing.run_slots(1, 5000);
endtask

task automatic test_small_parts_burst();
  int unsigned kept;
  int unsigned jobs;
  fw_start(1);
  for (int c = 0; c < Cells; c++) u_timing.set_cell(c, 3, 100 + c, 0);
  traffic_clean();

  // One cell, one level: every set adds a DCI size, and the candidate limit takes three sets
  fw_cfg[0] = one_candidate_cell(1'b0);
  fw_configure_cells(8'h01);
  burst_after_gap(8'h01);
  expect_outcome(0, 0, 10, 2, 0, "ten one-candidate sets after a gap");
  expect_outputs(10, 2, "ten one-candidate sets after a gap");

  fw_cfg[0].cand_limit = 11'd7;
  fw_configure_cells(8'h01);
  burst_after_gap(8'h01);
  expect_outcome(0, 0, 7, 2, 3, "candidate limit 7 after a gap");
  expect_outputs(7, 2, "candidate limit 7 after a gap");

  // Five levels on two occasions, where what overlaps depends on Y
  fw_cfg[0] = one_candidate_cell(1'b1);
  fw_configure_cells(8'h01);
  burst_after_gap(8'h01);
  expect_model_outcome(0, 0, "five levels after a gap");
  fw_cfg[0].cce_limit = 12'd20;
  fw_configure_cells(8'h01);
  burst_after_gap(8'h01);
  expect_model_outcome(0, 0, "five levels, CCE limit 20, after a gap");

  if (!cross_carrier_build()) return;

  // Cell 0 schedules the other seven with one level. Carrier c has n_CI c, so each has its own
  // two CCEs, and its candidate limit is c + 3 from cell 1 on.
  fw_set_active(8'h00);
  wait_drained(32);
  fw_cfg[0] = one_candidate_cell(1'b0);
  jobs = 10;
  for (int c = 1; c < Cells; c++) begin
    fw_cfg[c] = carrier_copy(fw_cfg[0], 0, c);
    fw_cfg[c].cand_limit = 11'(c + 3);
    jobs += (c + 3 < 10) ? c + 3 : 10;
  end
  group_update(all_cells());
  burst_after_gap(all_cells());
  expect_outcome(0, 0, 10, 2, 0, "scheduling cell after a gap");
  for (int c = 1; c < Cells; c++) begin
    kept = (c + 3 < 10) ? c + 3 : 10;
    expect_outcome(c, 0, kept, 2, 10 - kept, $sformatf("carrier %0d after a gap", c));
  end
  expect_outputs(jobs, 2 * Cells, "eight carriers of one-candidate sets after a gap");

  // The same with five levels on every carrier
  fw_set_active(8'h00);
  wait_drained(32);
  fw_cfg[0] = one_candidate_cell(1'b1);
  for (int c = 1; c < Cells; c++) begin
    fw_cfg[c] = carrier_copy(fw_cfg[0], 0, c);
    fw_cfg[c].cce_limit = 12'(4 * c);
  end
  group_update(all_cells());
  burst_after_gap(all_cells());
  for (int c = 0; c < Cells; c++)
    expect_model_outcome(c, 0, $sformatf("five levels, carrier %0d after a gap", c));
endtask

// p1_consecutive

task automatic test_p1_consecutive();
  cell_cfg_t cfg;
  int unsigned coresets[5] = '{0, 0, 0, 1, 1};
  int unsigned symbols[5] = '{0, 2, 4, 0, 2};
  int unsigned prios[5] = '{0, 1, 2, 4, 5};

  // 40 candidates on five occasions in every slot, and set 5 with 10 more in odd slots at the
  // fourth priority. An odd slot keeps 42 and drops set 4.
  cfg = empty_cell(1);
  cfg.coreset[0].n_cce = 9'd8;
  cfg.coreset[1].n_cce = 9'd8;
  cfg.coreset[2].n_cce = 9'd16;
  cfg.cand_limit = 11'd44;
  for (int i = 0; i < 5; i++)
    cfg.sets[i] = every_slot_set(coresets[i], symbols[i], 1'b0, prios[i], 8'd40, 8'd0,
                                 levels(8, 0, 0, 0, 0));
  cfg.sets[5] = every_slot_set(2, 0, 1'b0, 3, 8'd40, 8'd0, levels(8, 2, 0, 0, 0));
  cfg.sets[5].periodicity = 12'd2;
  cfg.sets[5].offset = 12'd1;
  fw_cfg[0] = cfg;
  bring_up(8'h01, 1);
  traffic_clean();
  for (int i = 0; i < 8; i++) begin
    u_timing.run_slots(1, 3000);
    if (u_timing.last_slot[0] % 2 == 1)
      expect_outcome(0, 0, 42, 0, 1, "50 candidates after 40", 32'hF000_FFFF);
    else expect_outcome(0, 0, 40, 40, 0, "40 candidates after 50");
  end
endtask

// settings_queue

bit [31:0] state_word;

// Answers a job of the cell with a found DCI and reads CELL_STATE once the restart has landed
task automatic answer_and_read(input int unsigned cell_index, input bit [2:0] indication,
                               input string what);
  bit sent;
  u_lanes.answer_carrier(cell_index, 1'b1, indication, sent);
  check(sent, $sformatf("a job of cell %0d to answer %s", cell_index, what));
  repeat (20) @(posedge clk);
  rd(counter_reg(cell_index, OffCellState), state_word);
endtask

task automatic test_settings_queue();
  cell_cfg_t cfg;
  bit [31:0] status;
  if (Cells < 8) begin
    note("the tick queue is held by many cells only in the flagship build");
    fw_start(0);
    return;
  end

  // Cell 0 plans a common set, a set for each group and a set that skipping mutes. It starts
  // with no delays, one-slot skips and no fallback.
  cfg = empty_cell(1);
  cfg.sets[0] = every_slot_set(0, 0, 1'b1, 0, 8'd40, 8'd0, levels(0, 0, 2, 1, 0));
  cfg.sets[1] = every_slot_set(1, 0, 1'b0, 0, 8'd40, 8'd0, levels(2, 2, 0, 0, 0));
  cfg.sets[1].group_mask = 2'b01;
  cfg.sets[2] = every_slot_set(2, 0, 1'b0, 1, 8'd52, 8'd0, levels(2, 1, 1, 0, 0));
  cfg.sets[2].group_mask = 2'b10;
  cfg.sets[3] = every_slot_set(1, 4, 1'b0, 2, 8'd40, 8'd0, levels(1, 1, 1, 1, 0));
  cfg.switch_delay = 4'd0;
  cfg.skip_delay = 4'd0;
  cfg.fallback_delay = 4'd0;
  cfg.fallback_timer = 16'd0;
  for (int i = 0; i < 3; i++) cfg.skip_duration[i] = 8'd1;
  fw_cfg[0] = cfg;
  for (int c = 1; c < Cells; c++) fw_cfg[c] = smoke_cell(1);
  bring_up(all_cells(), 1);
  traffic_clean();

  // Jobs of cell 0 stay in the lanes to be answered later
  u_lanes.keep_carriers = 8'h01;
  u_timing.run_slots(3, 3000);
  wait_drained(32);
  check(u_lanes.pending_for(0) >= 6, "jobs of cell 0 left to answer");

  // New delays, skip durations and fallback timer, committed while the block is idle
  cfg.switch_delay = 4'd2;
  cfg.skip_delay = 4'd1;
  cfg.fallback_delay = 4'd1;
  cfg.fallback_timer = 16'd3;
  cfg.skip_duration[0] = 8'd4;
  cfg.skip_duration[1] = 8'd5;
  cfg.skip_duration[2] = 8'd6;
  fw_update_cell(0, cfg);
  fw_cfg[0] = cfg;
  fw_request_commit(0, status);
  check(status[0], "feedback settings commit pending");

  // Streams stalled, so that seven plans of the other cells fill the plan contexts and the
  // tick carrying the commit waits in the queue for more than a slot
  u_timing.throttle = 1'b0;
  u_lanes.freeze = 1'b1;
  u_estimator.freeze = 1'b1;
  for (int c = 1; c < Cells; c++) u_timing.tick_cell_now(c);
  repeat (50) @(posedge clk);
  u_timing.tick_cell_now(0);
  note($sformatf("cell 0 slot %0d carries the commit", u_timing.last_slot[0]));
  repeat (40) @(posedge clk);
  rd(counter_reg(0, OffCellState), state_word);
  answer_and_read(0, 3'd2, "with a switch to group 1 after the carrying tick");
  answer_and_read(0, 3'd0, "with nothing after the carrying tick");
  repeat (3000) @(posedge clk);
  fw_cell_status(0, status);
  check(status[0], "commit still pending while its tick waits in the queue");

  // The cell's next tick while the carrying tick is still queued, then results under the new
  // settings
  u_timing.tick_cell_now(0);
  note($sformatf("cell 0 slot %0d ticks while the carrying tick waits", u_timing.last_slot[0]));
  repeat (40) @(posedge clk);
  rd(counter_reg(0, OffCellState), state_word);
  answer_and_read(0, 3'd5, "with a skip after the next tick");
  answer_and_read(0, 3'd0, "with nothing after the next tick");
  for (int c = 1; c < 4; c++) u_timing.tick_cell_now(c);
  repeat (3000) @(posedge clk);
  u_timing.tick_cell_now(0);
  note($sformatf("cell 0 slot %0d ticks", u_timing.last_slot[0]));
  repeat (40) @(posedge clk);
  rd(counter_reg(0, OffCellState), state_word);
  answer_and_read(0, 3'd1, "with a switch to group 0 after the third tick");

  // Streams released. The state of every later tick is compared with the model.
  u_lanes.freeze = 1'b0;
  u_estimator.freeze = 1'b0;
  wait_drained(32);
  u_timing.throttle = 1'b1;
  fw_wait_commit(0, 50, status);
  check(status[1] && !status[2], "feedback settings commit took effect");
  u_lanes.keep_carriers = '0;
  for (int i = 0; i < 12; i++) begin
    u_timing.run_slots(1, 3000);
    rd(counter_reg(0, OffCellState), state_word);
  end

  // The same rule without a queue: results taken after the swap but before the cell's next tick
  // still use the settings of the carrying tick
  u_lanes.keep_carriers = 8'h01;
  u_timing.run_slots(2, 3000);
  wait_drained(32);
  cfg.switch_delay = 4'd1;
  cfg.skip_delay = 4'd3;
  cfg.fallback_delay = 4'd2;
  cfg.fallback_timer = 16'd5;
  cfg.skip_duration[0] = 8'd2;
  cfg.skip_duration[1] = 8'd3;
  cfg.skip_duration[2] = 8'd7;
  fw_update_cell(0, cfg);
  fw_cfg[0] = cfg;
  fw_request_commit(0, status);
  check(status[0], "second feedback settings commit pending");
  u_timing.tick_cell_now(0);
  note($sformatf("cell 0 slot %0d carries the second commit", u_timing.last_slot[0]));
  fw_wait_commit(0, 50, status);
  check(status[1] && !status[2], "second feedback settings commit took effect");
  answer_and_read(0, 3'd4, "with a skip after the swap");
  answer_and_read(0, 3'd2, "with a switch to group 1 after the swap");
  u_timing.tick_cell_now(0);
  repeat (40) @(posedge clk);
  rd(counter_reg(0, OffCellState), state_word);
  answer_and_read(0, 3'd6, "with a skip after the next tick");
  u_lanes.keep_carriers = '0;
  for (int i = 0; i < 12; i++) begin
    u_timing.run_slots(1, 3000);
    rd(counter_reg(0, OffCellState), state_word);
  end

  // Commits carried by consecutive ticks, each with new delays, and indications between them
  u_lanes.keep_carriers = 8'h01;
  u_timing.run_slots(2, 3000);
  wait_drained(32);
  for (int round = 0; round < 3; round++) begin
    cfg.switch_delay = 4'(urange(0, 4));
    cfg.skip_delay = 4'(urange(0, 4));
    cfg.fallback_delay = 4'(urange(0, 3));
    cfg.fallback_timer = 16'(urange(0, 6));
    for (int i = 0; i < 3; i++) cfg.skip_duration[i] = 8'(urange(1, 6));
    fw_update_cell(0, cfg);
    fw_cfg[0] = cfg;
    fw_request_commit(0, status);
    check(status[0], $sformatf("commit %0d of a row pending", round));
    u_timing.tick_cell_now(0);
    note($sformatf("cell 0 slot %0d carries commit %0d of a row", u_timing.last_slot[0], round));
    fw_wait_commit(0, 50, status);
    answer_and_read(0, 3'(4 + round), "with a skip between commits");
    answer_and_read(0, (round % 2 == 0) ? 3'd2 : 3'd1, "with a switch between commits");
  end
  u_lanes.keep_carriers = '0;
  for (int i = 0; i < 16; i++) begin
    u_timing.run_slots(1, 3000);
    rd(counter_reg(0, OffCellState), state_word);
  end

  // A skip falling due at the carrying tick, and a new bank with the fallback timer off and a
  // skip duration of 0
  cfg.switch_delay = 4'd0;
  cfg.skip_delay = 4'd1;
  cfg.fallback_delay = 4'd0;
  cfg.fallback_timer = 16'd4;
  for (int i = 0; i < 3; i++) cfg.skip_duration[i] = 8'd7;
  fw_update_cell(0, cfg);
  fw_cfg[0] = cfg;
  fw_request_commit(0, status);
  u_timing.run_slots(1, 3000);
  fw_wait_commit(0, 50, status);
  u_lanes.keep_carriers = 8'h01;
  u_timing.run_slots(2, 3000);
  wait_drained(32);
  answer_and_read(0, 3'd4, "with a skip due at the carrying tick");
  u_timing.tick_cell_now(0);
  cfg.skip_delay = 4'd13;
  cfg.fallback_timer = 16'd0;
  cfg.skip_duration[0] = 8'd0;
  cfg.skip_duration[1] = 8'd9;
  cfg.skip_duration[2] = 8'd2;
  fw_update_cell(0, cfg);
  fw_cfg[0] = cfg;
  fw_request_commit(0, status);
  u_timing.tick_cell_now(0);
  note($sformatf("cell 0 slot %0d carries the commit that stops the timer", u_timing.last_slot[0]));
  fw_wait_commit(0, 50, status);
  answer_and_read(0, 3'd0, "with nothing after the carrying tick");
  repeat (64) @(posedge clk);
  rd(counter_reg(0, OffCellState), state_word);

  // And back: the timer is off at the carrying tick and on in the new bank
  u_timing.tick_cell_now(0);
  cfg.fallback_timer = 16'd4;
  cfg.fallback_delay = 4'd9;
  fw_update_cell(0, cfg);
  fw_cfg[0] = cfg;
  fw_request_commit(0, status);
  u_timing.tick_cell_now(0);
  note($sformatf("cell 0 slot %0d carries the commit that starts the timer", u_timing.last_slot[0]));
  fw_wait_commit(0, 50, status);
  answer_and_read(0, 3'd0, "with nothing after the carrying tick");
  answer_and_read(0, 3'd2, "with a switch to group 1 after the carrying tick");
  u_lanes.keep_carriers = '0;
  for (int i = 0; i < 6; i++) begin
    u_timing.run_slots(1, 3000);
    rd(counter_reg(0, OffCellState), state_word);
  end
endtask

// late_order

function automatic bit presents_cell(int unsigned lane, int unsigned cell_index);
  bit [127:0] wide = 128'(job_tdata[lane]);
  return job_tvalid[lane] && wide[18:16] == 3'(cell_index);
endfunction

bit lane_caught;
bit lane_search_done;

// Freezes a lane in a cycle where it presents a job of the given cell's plan, so that the plan's
// last beat there waits. Gives up after max_cycles.
task automatic freeze_lane_on(input int unsigned lane, input int unsigned cell_index,
                              input int unsigned max_cycles);
  lane_caught = 1'b0;
  for (int i = 0; i < max_cycles && !lane_caught; i++) begin
    @(negedge clk);
    if (presents_cell(lane, cell_index)) begin
      u_lanes.busy_percent[lane] = 100;
      @(posedge clk);
      @(negedge clk);
      lane_caught = presents_cell(lane, cell_index) && !job_tready[lane];
      if (!lane_caught) u_lanes.busy_percent[lane] = 0;
    end
  end
  lane_search_done = 1'b1;
endtask

task automatic test_late_order();
  int unsigned done = 0;
  longint unsigned held_cycles = 6000;
  if (Lanes < 2) begin
    note("one lane in this build");
    fw_start(0);
    return;
  end

  // A long plan on cell 0 and a short one on cell 1, ticked back to back
  fw_cfg[0] = worst_cell(1, 1'b0);
  fw_cfg[1] = smoke_cell(1);
  late_seen[0] = 0;
  late_seen[1] = 0;
  bring_up(8'h03, 1);
  traffic_clean();
  wr(RegDeadline, 32'd2500);
  fw_set_active(8'h00);
  u_timing.run_slots(2, 2000);

  for (int attempt = 0; attempt < 8 && done < 4; attempt++) begin
    int unsigned lane = done % 2;
    longint unsigned newer_tick;
    wait_drained(32);
    u_timing.throttle = 1'b0;
    fw_set_active(8'h03);
    plan_timing_reset();
    plan_timing_on = 1'b1;
    lane_search_done = 1'b0;
    fork
      freeze_lane_on(lane, 0, 3000);
    join_none
    u_timing.tick_cell_now(0);
    u_timing.tick_cell_now(1);
    newer_tick = cycle;
    wait (lane_search_done);
    if (lane_caught) begin
      note($sformatf("lane %0d holds a job of cell 0's plan", lane));
      while (cycle - newer_tick < held_cycles) @(posedge clk);
    end
    u_lanes.busy_percent[lane] = 0;
    wait_drained(32);
    plan_timing_on = 1'b0;
    fw_set_active(8'h00);
    u_timing.throttle = 1'b1;
    if (lane_caught) done++;
    for (int c = 0; c < 2; c++)
      for (int s = 0; s < 128; s++)
        if (plan_open[c][s]) begin
          note($sformatf("cell %0d slot %0d finished %0d cycles after its tick", c, s,
                         plan_done_cycle[c][s] - plan_tick_cycle[c][s]));
          if (plan_done_cycle[c][s] - plan_tick_cycle[c][s] > 2500) late_seen[c]++;
        end
    rd_expect(counter_reg(0, OffLatePlans), late_seen[0], '1, "LATE_PLANS of cell 0, older plan");
    rd_expect(counter_reg(1, OffLatePlans), late_seen[1], '1, "LATE_PLANS of cell 1, newer plan");
  end
  check(done >= 2, $sformatf("an older plan held on a lane in %0d attempts", done));
  rd(RegIrqStatus, state_word);
endtask

// id_exhaustion

// Common sets only, on eight occasions of N = 256, with eight DCI sizes: 2,560 jobs a plan
function automatic cell_cfg_t exhaust_cell(int unsigned numerology);
  cell_cfg_t cfg = empty_cell(numerology);
  cfg.coreset[0].n_cce = 9'd256;
  cfg.cand_limit = 11'd1000;
  for (int k = 0; k < 4; k++) begin
    cfg.sets[k] = every_slot_set(0, 0, 1'b1, 0, 8'(30 + 2 * k), 8'(31 + 2 * k),
                                 levels(8, 8, 8, 8, 8));
    cfg.sets[k].symbols = 14'h00FF;
  end
  return cfg;
endfunction

// One slot in which every cell plans 2,560 jobs, more than the ids of the build, then slots with
// nothing to plan. Results of a slot come only once the slot is on air.
task automatic exhaust_ids(input int unsigned epoch, input int unsigned numerology,
                           input int unsigned slot_cycles, input int unsigned deadline);
  bit [31:0] data;
  fw_start(epoch, deadline);
  for (int c = 0; c < Cells; c++) begin
    fw_cfg[c] = exhaust_cell(numerology);
    fw_cfg[c].rnti = 16'(100 + c);
    u_timing.set_cell(c, numerology, 500 + c, 0);
  end
  fw_configure_cells(all_cells());
  traffic_clean();
  u_lanes.hold_until_air = 1'b1;
  u_lanes.capacity = IdsPerLane + 4096;
  wait_drained(32);

  fw_set_active(all_cells());
  u_timing.throttle = 1'b0;
  plan_timing_reset();
  plan_timing_on = 1'b1;
  fork
    u_timing.run_slots(1, slot_cycles);
    begin
      repeat (4000) @(posedge clk);
      fw_set_active(8'h00);
    end
  join
  note($sformatf("%0d jobs in the lanes when the slot goes on air", u_lanes.pending.size()));
  u_timing.run_slots(3, slot_cycles);
  u_timing.throttle = 1'b1;
  wait_drained(64);
  plan_timing_on = 1'b0;
  for (int c = 0; c < Cells; c++)
    for (int s = 0; s < 128; s++)
      if (plan_open[c][s] && plan_done_cycle[c][s] != plan_tick_cycle[c][s])
        note($sformatf("cell %0d slot %0d finished %0d cycles after its tick", c, s,
                       plan_done_cycle[c][s] - plan_tick_cycle[c][s]));

  for (int c = 0; c < Cells; c++)
    rd_expect(counter_reg(c, OffCommonOverflows), 32'd1, '1,
              $sformatf("cell %0d COMMON_OVERFLOWS", c));
  rd(counter_reg(Cells - 1, OffLatePlans), data);
  check(data == 32'd1, $sformatf("numerology %0d: cell %0d LATE_PLANS %0d, expected 1",
                                 numerology, Cells - 1, data));
  rd_expect(RegIrqStatus, 32'hC, 32'hC, "IRQ_STATUS.common_overflow and late_plan");
  u_lanes.hold_until_air = 1'b0;
endtask

task automatic test_id_exhaustion();
  exhaust_ids(1, 3, Target3SlotCycles, 8000);

  // At numerology 1 the wait is a slot of 212,500 cycles, which is 15,892 modulo 2^16, under a
  // DEADLINE of 20,000. The plan is late all the same.
  wait_drained(64);
  reset_dut(6);
  exhaust_ids(2, 1, 4 * Target3SlotCycles, 20000);
endtask

// Configuration as firmware last wrote it, printed for a failure's report with +DUMP_AT=cycle
function automatic void dump_config();
  for (int c = 0; c < Cells; c++) begin
    cell_cfg_t cfg = fw_cfg[c];
    $display("cell %0d: configured %0d active %0d scheduled %0d by %0d n_ci %0d limits %0d %0d",
             c, fw_configured[c], fw_active[c], cfg.scheduled, cfg.sched_cell, cfg.n_ci,
             cfg.cand_limit, cfg.cce_limit);
    $display("  delays %0d %0d %0d timer %0d skips %0d %0d %0d", cfg.switch_delay,
             cfg.skip_delay, cfg.fallback_delay, cfg.fallback_timer, cfg.skip_duration[0],
             cfg.skip_duration[1], cfg.skip_duration[2]);
    for (int p = 0; p < NumCoresets; p++)
      if (cfg.coreset[p].enable)
        $display("  coreset %0d: n_cce %0d duration %0d", p, cfg.coreset[p].n_cce,
                 cfg.coreset[p].duration);
    for (int k = 0; k < NumSets; k++) begin
      search_set_t s = cfg.sets[k];
      if (!s.enable) continue;
      $display("%s", $sformatf({"  set %0d: common %0d prio %0d coreset %0d symbols %04h",
                                " groups %b period %0d offset %0d duration %0d sizes %0d %0d",
                                " M %0d %0d %0d %0d %0d"}, k, s.common, s.prio, s.coreset,
                               s.symbols, s.group_mask, s.periodicity, s.offset, s.duration,
                               s.dci_size0, s.dci_size1, s.m[0], s.m[1], s.m[2], s.m[3], s.m[4]));
    end
  end
endfunction

// active_mid_plan

// CELL_ACTIVE is sampled when a tick is accepted. Clearing a bit while the plan still runs, or
// while its tick still waits in the queue, must change nothing in the plan, for the scheduling
// cell and for a scheduled carrier alike.
task automatic test_active_mid_plan();
  bit [7:0] mask = CrossCarrier ? 8'h3F : 8'h01;
  fw_cfg[0] = worst_cell(1, 1'b0);
  if (CrossCarrier) begin
    fw_cfg[1] = carrier_copy(fw_cfg[0], 0, 1);
    for (int c = 2; c < 6; c++) begin
      fw_cfg[c] = worst_cell(1, 1'b0);
      fw_cfg[c].rnti = 16'(16'h2222 + c);
    end
  end
  group_bring_up(mask, 1);
  traffic_clean();
  u_lanes.set_busy(60);
  u_estimator.busy_percent = 60;
  for (int i = 0; i < 12; i++) begin
    bit queued = CrossCarrier && i % 2 == 1;
    bit [7:0] cleared = (CrossCarrier && i % 4 == 1) ? 8'h02 : 8'h03 & mask;
    fw_set_active(mask);
    wait_drained(32);
    if (queued) begin
      // Four plans ahead of cell 0's, with the streams stalled
      u_timing.throttle = 1'b0;
      u_lanes.freeze = 1'b1;
      u_estimator.freeze = 1'b1;
      for (int c = 2; c < 6; c++) u_timing.tick_cell_now(c);
    end
    u_timing.tick_cell_now(0);
    repeat (urange(10, 900)) @(posedge clk);
    check(model.pending_plans() != 0, "plan still open when CELL_ACTIVE changes");
    fw_set_active(mask & ~cleared);
    u_lanes.freeze = 1'b0;
    u_estimator.freeze = 1'b0;
    u_timing.throttle = 1'b1;
    wait_drained(32);
    repeat (24) @(posedge clk);
    read_outcomes(1'b1);
  end
  fw_set_active(mask);
  u_timing.run_slots(3, 3000);
endtask

// reserved_bits

// Defined fields of the writable registers, from the register tables. CORESET words 2 and 3 are
// reserved but stored whole.
function automatic bit [31:0] global_field_mask(bit [15:0] addr);
  case (addr)
    RegEpoch: return 32'h0000_0003;
    RegDeadline: return 32'h0000_FFFF;
    RegCellActive: return {24'd0, all_cells()};
    RegIrqEnable: return 32'h0000_001F;
    default: return '0;
  endcase
endfunction

function automatic bit [31:0] cell_field_mask(bit [15:0] offset);
  if (offset >= OffSetRows)
    case (offset[3:2])
      2'd0: return 32'h83FF_3FFF;
      2'd1: return 32'h0FFF_0FFF;
      2'd2: return 32'hFFFF_0FFF;
      default: return 32'h000F_FFFF;
    endcase
  if (offset >= OffCoresetRows)
    case (offset[3:2])
      2'd0: return 32'h8003_01FF;
      2'd1: return 32'h0000_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  case (offset)
    OffLimits: return 32'h0FFF_07FF;
    OffIdentity: return 32'h03FF_FFFF;
    OffHashD, OffHashA0, OffHashA0 + 16'd4, OffHashA0 + 16'd8: return 32'h0001_FFFF;
    OffScheduling: return 32'h0000_1777;
    OffDelays: return 32'hFFFF_0FFF;
    OffSkipDurations: return 32'h00FF_FFFF;
    default: return '0;
  endcase
endfunction

// The bench's encoders with every field set must give the same masks
function automatic void check_encoder_masks();
  cell_cfg_t full = '1;
  for (int i = 0; i < NumSettings; i++)
    check(setting_value(full, i) == cell_field_mask(setting_offset(i)),
          $sformatf("setting at 0x%03h encodes 0x%08h", setting_offset(i), setting_value(full, i)));
  for (int w = 0; w < 4; w++) begin
    check(coreset_word(full.coreset[0], w) == cell_field_mask(OffCoresetRows + 16'(4 * w)),
          $sformatf("CORESET word %0d encodes 0x%08h", w, coreset_word(full.coreset[0], w)));
    check(set_word(full.sets[0], w) == cell_field_mask(OffSetRows + 16'(4 * w)),
          $sformatf("set word %0d encodes 0x%08h", w, set_word(full.sets[0], w)));
  end
endfunction

int unsigned read_back_mismatches;

// Every mismatching word is printed, also past the cap on check messages
function automatic void compare_word(bit [15:0] addr, bit [31:0] written, bit [31:0] expected,
                                     bit [31:0] seen);
  if (seen == expected) begin
    checks_passed++;
    return;
  end
  checks_failed++;
  read_back_mismatches++;
  note($sformatf("CHECK FAILED: 0x%04h written 0x%08h, expected 0x%08h, read 0x%08h", addr,
                 written, expected, seen));
endfunction

task automatic write_read_back(input bit [15:0] addr, input bit [31:0] data,
                               input bit [31:0] expected);
  bit [31:0] seen;
  wr(addr, data);
  rd(addr, seen);
  compare_word(addr, data, expected, seen);
endtask

task automatic probe_word(input bit [15:0] addr, input bit [31:0] mask);
  bit [31:0] data = $urandom;
  bit [31:0] bytes_written = '0;
  write_read_back(addr, '1, mask);
  write_read_back(addr, '0, '0);

  // All ones a byte at a time, so reserved bits written with a partial strobe show too
  for (int b = 0; b < 4; b++) begin
    bit [31:0] seen;
    wr_strobe(addr, '1, 4'(1 << b));
    bytes_written[8*b+:8] = 8'hFF;
    rd(addr, seen);
    compare_word(addr, '1, mask & bytes_written, seen);
  end

  write_read_back(addr, data, data & mask);
endtask

// Every writable word of every cell is written with all ones, all zeros and a random word and
// read back under the field mask. The cells are then committed from words with every reserved
// bit set and planned, so the model shows that reserved bits change no job or CE request.
task automatic test_reserved_bits();
  int unsigned numerologies[8] = '{0, 1, 2, 3, 3, 2, 1, 0};
  bit [15:0] globals[4] = '{RegEpoch, RegDeadline, RegCellActive, RegIrqEnable};
  reg_word_list_t words[8];
  bit [31:0] status;

  fw_start(1);
  check_encoder_masks();

  // Global registers. EPOCH goes first, because the first commit request locks it. IRQ_STATUS
  // is write-1-to-clear with no cause set yet, so ones read back as 0.
  foreach (globals[i]) probe_word(globals[i], global_field_mask(globals[i]));
  write_read_back(RegIrqStatus, '1, '0);
  fw_set_epoch(1);
  wr(RegDeadline, 32'd8000);
  fw_set_active(8'h00);
  wr(RegIrqEnable, 32'h1F);

  for (int c = 0; c < Cells; c++) begin
    bit [15:0] base = cell_reg(c, 16'd0);

    // COMMIT with bit 0 clear withdraws nothing, and CELL_EVENTS has nothing to clear
    write_read_back(cell_reg(c, OffCommit), 32'hFFFF_FFFE, '0);
    write_read_back(counter_reg(c, OffCellEvents), '1, '0);

    // Settings and rows. Medium limits, because a limit of 0 can leave every slot without a job.
    fw_cfg[c] = busy_cell(numerologies[c], LimitMedium);
    words[c] = cell_words(c, fw_cfg[c]);
    for (int i = 0; i < words[c].size(); i++)
      probe_word(words[c][i][47:32], cell_field_mask(words[c][i][47:32] - base));

    // The configuration to plan with, every reserved bit set
    for (int i = 0; i < words[c].size(); i++) begin
      bit [15:0] addr = words[c][i][47:32];
      bit [31:0] value = words[c][i][31:0];
      bit [31:0] mask = cell_field_mask(addr - base);
      write_read_back(addr, value | ~mask, value & mask);
    end
    fw_shadow[c] = fw_cfg[c];
    fw_follow_cell(c, $urandom);
  end

  // Commit requests with the reserved bits of COMMIT set, one tick each
  for (int c = 0; c < Cells; c++) write_read_back(cell_reg(c, OffCommit), '1, 32'h1);
  for (int c = 0; c < Cells; c++) u_timing.tick_cell_now(c);
  for (int c = 0; c < Cells; c++) begin
    fw_wait_commit(c, 50, status);
    check(status[1] && !status[2], $sformatf("cell %0d configured, CELL_STATUS 0x%08h", c,
                                             status));
    if (status[1] && !status[2]) fw_configured[c] = 1'b1;
  end

  // The shadow after the swap is a copy of the active bank
  for (int c = 0; c < Cells; c++) begin
    bit [15:0] base = cell_reg(c, 16'd0);
    for (int i = 0; i < words[c].size(); i++) begin
      bit [15:0] addr = words[c][i][47:32];
      bit [31:0] value = words[c][i][31:0];
      bit [31:0] mask = cell_field_mask(addr - base);
      bit [31:0] seen;
      rd(addr, seen);
      compare_word(addr, value | ~mask, value & mask, seen);
    end
  end

  fw_set_active(all_cells());
  traffic_defaults();
  u_timing.run_slots(48, (Cells == 1) ? 1500 : 900, 1'b1);
  wait_drained(32);
  note($sformatf("reserved bits: %0d words read back wrong", read_back_mismatches));
endtask

// ce_before_jobs

// Ten sets on eight occasions at M = 8 with two DCI sizes each, sets 0 and 1 common
function automatic cell_cfg_t ce_order_cell();
  cell_cfg_t cfg = worst_cell(0, 1'b1);
  cfg.coreset[1].n_cce = 9'd200;
  cfg.coreset[2].n_cce = 9'd136;
  for (int k = 0; k < NumSets; k++) begin
    cfg.sets[k].dci_size0 = (k < 8) ? 8'd39 : 8'd43;
    cfg.sets[k].dci_size1 = (k < 8) ? 8'd57 : 8'd61;
  end
  return cfg;
endfunction

task automatic ce_order_slots(input int unsigned frame, input string what);
  note(what);
  u_timing.set_cell(0, 0, frame, 0);
  for (int s = 0; s < 8; s++) u_timing.tick_cell_now(0);
  wait_drained(64);
endtask

// The CE stream is ready only in short bursts while the lanes take every job at once, so a job
// that is offered before its CE requests reach the port shows up at once
task automatic test_ce_before_jobs();
  cell_cfg_t cfg;
  fw_cfg[0] = ce_order_cell();
  bring_up(8'h01, 2);
  traffic_clean();
  u_estimator.busy_percent = 50;
  u_estimator.window_period = 450;
  u_estimator.window_open = 150;
  ce_order_slots(0, "ten sets on eight occasions");

  // Set 1 moved onto set 0's occasion with other DCI sizes. Both are common, so set 1 has the
  // same candidates and every CCE of its jobs was requested for set 0.
  cfg = fw_cfg[0];
  cfg.sets[1].coreset = cfg.sets[0].coreset;
  cfg.sets[1].symbols = cfg.sets[0].symbols;
  cfg.sets[1].dci_size0 = 8'd45;
  cfg.sets[1].dci_size1 = 8'd0;
  fw_cfg[0] = cfg;
  fw_configure_cells(8'h01);
  ce_order_slots(1, "set 1 on set 0's candidates");

  // A scheduled carrier, whose jobs use the CORESETs of the scheduling cell
  if (!CrossCarrier) return;
  fw_cfg[1] = carrier_copy(fw_cfg[0], 0, 1);
  group_update(8'h02);
  fw_set_active(8'h03);
  ce_order_slots(2, "cell 1 scheduled by cell 0");
endtask

// lane_choice

// Each checked plan starts with the block quiet: every plan complete, no result on the stream
// and none accepted for 32 cycles. A lane's count is then its ids outstanding at the ports, and
// its last move to a new block of ids is long past. The test holds every result during the plan,
// the lanes are always ready with thousands of free ids, and each candidate is one job, so one
// job at most is chosen a cycle.
//
// A lane is a queue, so its port shows its jobs in the order they were given. With the ids
// outstanding at the start, the ports also show which of them filled their block of 64. They do
// not show the cycle in which each job was given, so how the two sequences interleave is not
// known. We therefore replay the rule over every timing, breadth first over cycles. A state
// holds the jobs given per lane, the lane given a job in the cycle before (not counted yet), the
// lane used last, and per lane the cycles left without an id and the cycles since its last move
// (capped at 4). In each cycle the emitter may stay idle, or give one job to the lane that the
// rule picks:
// - A lane without an id cannot take the job. If neither can, the job waits.
// - Of two lanes that can take it, the lower count wins, the job of the cycle before left out,
//   and a tie goes to the lane not used last.
// - The job must be that lane's next recorded one. If it fills its block in cycle f, the lane
//   has no id in cycles f + 1 to max(f + 1, s + 3), with s the cycle of its last move, and it
//   moves in the last of them. At the first move after reset, and when the lane had no other
//   free block, the move can come at s + 4. The ports show neither, so both are tried.
// The plan passes when some timing gives every recorded job. Only states the rule reaches are
// kept, a band a few jobs wide along the plan, and a search above LaneSearchStates fails.
//
// The search runs once for each lane used last at the start. No job is given between the
// checked plans, so the lanes used last where the previous search ended are also checked, and
// lane 1 before the first plan after reset.
//
// Plans in which no block fills keep the closed-form bounds as a second check. With G the
// difference of the counts at the start and N the plan's jobs, a choice misses at most the job
// of the cycle before.
// - Until the lower lane catches up, the missed job can only be its own, so it still looks
//   lower. A plan with N <= G sends all its jobs to the lower lane.
// - With d the difference of the true counts, a choice that misses a job of lane 0 sees d - 1,
//   and the tie goes to lane 1. So lane 0 gets the job exactly when d <= 0, likewise for lane 1,
//   and a choice that misses nothing takes the lower lane or the one not used last. Every job
//   moves d one step toward 0 from |d| >= 2 and keeps |d| <= 1, so a plan with N > G ends with
//   the counts at most 1 apart.
//
// Two directed rounds close the test, without the search. In the first, one lane is held not
// ready through a plan of 40 jobs. Its queue takes three of them, and the other lane must take the
// rest while it is held. In the second, a candidate with two DCI sizes gives a pair of jobs at
// equal counts. They must go one to each lane and leave the lane used last as it was, so the
// single job that follows goes to the other lane.

localparam int unsigned LaneRun = 120;
localparam int unsigned LaneRounds = 10;
localparam int unsigned LaneMaxJobs = 330;
localparam int unsigned LaneBlocks = IdsPerLane / 64;
localparam int unsigned LaneSearchStates = 200_000;
localparam int unsigned LaneStallJobs = 40;
localparam int unsigned LaneStallCycles = 1000;

int unsigned lane_plans;
int unsigned lane_plans_within;
int unsigned lane_plans_filling;
int unsigned lane_search_largest;

// Plan start and the plan's jobs per lane
int unsigned lane_count[2];
int unsigned lane_block_open[2][LaneBlocks];
int unsigned lane_jobs[2];
bit lane_fill[2][512];

// Block each lane takes ids from, -1 once it is full or before the first job
int lane_block[2] = '{-1, -1};

// Lanes that can be the one used last at the next plan's start
bit [1:0] lane_last_start = 2'b10;

// Search state. since is the cycles since the lane's last move less one.
typedef struct packed {
  bit [1:0][8:0] given;
  bit [1:0]      previous;
  bit            last;
  bit [1:0][1:0] stall;
  bit [1:0][1:0] since;
} lane_state_t;

// Search results
bit [1:0] lane_search_end;
int unsigned lane_search_size;
bit lane_search_undecided;
int unsigned lane_reach[2];
bit lane_split_seen[int unsigned];

// A plan of exactly the given number of jobs (1 to 330) in every slot, on one occasion of N = 48.
// Each set has a DCI size of its own, and a level no more candidates than CCE positions, so no
// two candidates merge.
function automatic cell_cfg_t lane_cell(int unsigned jobs, bit spread);
  cell_cfg_t cfg = empty_cell(1);
  int unsigned cap[NumLevels] = '{8, 8, 8, 6, 3};
  int unsigned m[NumSets][NumLevels];
  int unsigned left = jobs;
  for (int k = 0; k < NumSets; k++)
    for (int l = 0; l < NumLevels; l++) begin
      m[k][l] = 0;
      if (!spread && left != 0) begin
        m[k][l] = left < cap[l] ? left : cap[l];
        left -= m[k][l];
      end
    end
  while (left != 0) begin
    int unsigned k = $urandom % NumSets;
    int unsigned l = $urandom % NumLevels;
    if (m[k][l] < cap[l]) begin
      m[k][l]++;
      left--;
    end
  end
  for (int k = 0; k < NumSets; k++) begin
    if (m[k][0] + m[k][1] + m[k][2] + m[k][3] + m[k][4] == 0) continue;
    cfg.sets[k] = every_slot_set(0, 0, k < 2, k < 2 ? 0 : k - 2, 8'(40 + 2 * k), 8'd0,
                                 levels(m[k][0], m[k][1], m[k][2], m[k][3], m[k][4]));
  end
  return cfg;
endfunction

task automatic lane_quiesce();
  forever begin
    @(posedge clk);
    if (model.pending_plans() == 0 && quiet_cycles >= 32 && !u_lanes.results_queued() &&
        !res_tvalid && u_lanes.now - u_lanes.last_result_at >= 32)
      break;
  end
endtask

function automatic int unsigned lane_gap();
  int unsigned c0 = u_lanes.port_open[0];
  int unsigned c1 = u_lanes.port_open[1];
  return c0 > c1 ? c0 - c1 : c1 - c0;
endfunction

// Ids outstanding at the ports per lane and block of 64, an index counted once over all epochs
function automatic void lane_snapshot();
  bit counted[bit [13:0]];
  for (int l = 0; l < 2; l++) begin
    lane_count[l] = u_lanes.port_open[l];
    for (int b = 0; b < LaneBlocks; b++) lane_block_open[l][b] = 0;
  end
  foreach (u_lanes.port_ids[id]) begin
    if (counted.exists(id[13:0])) continue;
    counted[id[13:0]] = 1'b1;
    lane_block_open[id[13]][id[12:6]]++;
  end
endfunction

// One lane through a cycle in which it takes no job
function automatic lane_state_t lane_wait(lane_state_t state, int unsigned lane);
  if (state.stall[lane] != 0) begin
    state.stall[lane] = state.stall[lane] - 2'd1;
    state.since[lane] = 2'd0;
  end else if (state.since[lane] != 2'd3) begin
    state.since[lane] = state.since[lane] + 2'd1;
  end
  return state;
endfunction

function automatic lane_state_t lane_give(lane_state_t state, int unsigned lane, bit fill,
                                         bit late);
  lane_state_t next;
  next = lane_wait(state, 1 - lane);
  next.given[lane] = state.given[lane] + 9'd1;
  next.previous = 2'(lane + 1);
  next.last = 1'(lane);
  if (fill) begin
    if (state.since[lane] == 2'd0) next.stall[lane] = late ? 2'd3 : 2'd2;
    else if (state.since[lane] == 2'd1) next.stall[lane] = late ? 2'd2 : 2'd1;
    else next.stall[lane] = 2'd1;
    next.since[lane] = 2'd0;
  end else if (state.since[lane] != 2'd3) begin
    next.since[lane] = state.since[lane] + 2'd1;
  end
  return next;
endfunction

// Lane that the rule gives a job in this state, -1 when neither can take one
function automatic int lane_pick(lane_state_t state);
  int seen[2];
  if (state.stall[0] != 0 && state.stall[1] != 0) return -1;
  if (state.stall[1] != 0) return 0;
  if (state.stall[0] != 0) return 1;
  for (int l = 0; l < 2; l++)
    seen[l] = int'(lane_count[l]) + int'(state.given[l]) - int'(state.previous == 2'(l + 1));
  if (seen[0] != seen[1]) return seen[0] < seen[1] ? 0 : 1;
  return state.last ? 0 : 1;
endfunction

// Whether some timing gives every recorded job, starting with the given lane used last. Relaxed,
// a lane may also take jobs past its recorded ones, taken as not filling, and every split of the
// plan's jobs that is reached goes to lane_split_seen.
function automatic bit lane_search(bit start_last, bit relaxed);
  lane_state_t frontier[$];
  lane_state_t following[$];
  bit visited[int unsigned];
  lane_state_t start;
  int unsigned total = lane_jobs[0] + lane_jobs[1];
  bit reached = 1'b0;
  start = '0;
  start.last = start_last;
  start.since[0] = 2'd3;
  start.since[1] = 2'd3;
  visited[{3'd0, start}] = 1'b1;
  frontier.push_back(start);
  lane_search_end = 2'b00;
  lane_search_undecided = 1'b0;
  lane_reach[0] = 0;
  lane_reach[1] = 0;

  while (frontier.size() != 0) begin
    foreach (frontier[i]) begin
      lane_state_t state;
      lane_state_t next[3];
      bit fill;
      int unsigned options;
      int unsigned given;
      int pick;
      state = frontier[i];
      given = state.given[0] + state.given[1];
      if (given > lane_reach[0] + lane_reach[1]) begin
        lane_reach[0] = state.given[0];
        lane_reach[1] = state.given[1];
      end
      if (relaxed && given == total) lane_split_seen[state.given[0]] = 1'b1;
      if (!relaxed && state.given[0] == lane_jobs[0] && state.given[1] == lane_jobs[1]) begin
        reached = 1'b1;
        lane_search_end[state.last] = 1'b1;
      end

      // Idle, or a job to the lane picked
      next[0] = lane_wait(lane_wait(state, 0), 1);
      next[0].previous = 2'd0;
      options = 1;
      pick = lane_pick(state);
      if (pick >= 0 && given < total && (relaxed || state.given[pick] < lane_jobs[pick])) begin
        fill = state.given[pick] < lane_jobs[pick] && lane_fill[pick][state.given[pick]];
        next[1] = lane_give(state, pick, fill, 1'b0);
        options = 2;
        if (fill && state.since[pick] < 2'd2) begin
          next[2] = lane_give(state, pick, fill, 1'b1);
          options = 3;
        end
      end
      for (int o = 0; o < options; o++) begin
        int unsigned key = {3'd0, next[o]};
        if (!visited.exists(key)) begin
          visited[key] = 1'b1;
          following.push_back(next[o]);
        end
      end
    end
    frontier = following;
    following.delete();
    if (visited.size() > LaneSearchStates) begin
      lane_search_undecided = 1'b1;
      break;
    end
  end
  lane_search_size = visited.size();
  return reached && !lane_search_undecided;
endfunction

// Job positions in a lane's sequence that filled their block
function automatic string lane_fill_text(int unsigned lane);
  string text = "";
  for (int j = 0; j < lane_jobs[lane]; j++)
    if (lane_fill[lane][j]) text = {text, text == "" ? "" : " ", $sformatf("%0d", j)};
  return text == "" ? "none" : text;
endfunction

// Nearest splits that the rule reaches, the fills past the recorded jobs left out
function automatic string lane_near_splits();
  int unsigned total = lane_jobs[0] + lane_jobs[1];
  int unsigned found = 0;
  string text = "";
  lane_split_seen.delete();
  void'(lane_search(1'b0, 1'b1));
  void'(lane_search(1'b1, 1'b1));
  for (int distance = 0; distance <= int'(total) && found < 4; distance++)
    for (int side = -1; side <= 1; side += 2) begin
      int x0 = int'(lane_jobs[0]) + side * distance;
      if ((side == 1 && distance == 0) || x0 < 0 || x0 > int'(total)) continue;
      if (!lane_split_seen.exists(x0) || found >= 4) continue;
      text = {text, found == 0 ? "" : ", ", $sformatf("%0d/%0d", x0, int'(total) - x0)};
      found++;
    end
  return found == 0 ? "none" : text;
endfunction

function automatic void check_lane_bounds(int unsigned n0, int unsigned n1, string text);
  int unsigned c0 = lane_count[0];
  int unsigned c1 = lane_count[1];
  int unsigned gap = c0 > c1 ? c0 - c1 : c1 - c0;
  int unsigned low = c0 <= c1 ? 0 : 1;
  int signed apart = int'(c0 + n0) - int'(c1 + n1);
  if (apart < 0) apart = -apart;
  if (n0 + n1 <= gap) begin
    lane_plans_within++;
    check((low == 0 ? n0 : n1) == n0 + n1, $sformatf("%s, expected all on lane %0d", text, low));
  end else begin
    check(apart <= 1, $sformatf("%s, counts end %0d apart, expected at most 1", text, apart));
  end
endfunction

// The plan's jobs as recorded at the ports, split by lane with the jobs that filled a block,
// each lane staying in its block until the block is full. Returns whether a block filled.
function automatic bit lane_take_jobs(input string what, output string text);
  int unsigned jumps = 0;
  string jump_text;
  bit overflow = 1'b0;
  bit fills = 1'b0;
  lane_jobs[0] = 0;
  lane_jobs[1] = 0;
  foreach (u_lanes.job_port[j]) begin
    int unsigned lane = u_lanes.job_port[j];
    bit [15:0] id = u_lanes.job_id[j];
    int unsigned block = id[12:6];
    bit fill;
    if (lane > 1 || lane_jobs[lane] >= 512) begin
      overflow = 1'b1;
      continue;
    end
    if (lane_block[lane] >= 0 && block != lane_block[lane]) begin
      if (jumps == 0)
        jump_text = $sformatf("job %0d of lane %0d in block %0d, its block %0d not full",
                              lane_jobs[lane], lane, block, lane_block[lane]);
      jumps++;
    end
    lane_block_open[lane][block]++;
    fill = lane_block_open[lane][block] == 64;
    lane_fill[lane][lane_jobs[lane]] = fill;
    lane_block[lane] = fill ? -1 : int'(block);
    lane_jobs[lane]++;
    fills |= fill;
  end
  u_lanes.job_port.delete();
  u_lanes.job_id.delete();
  text = $sformatf("%s: counts %0d and %0d, %0d jobs, %0d on lane 0 and %0d on lane 1", what,
                   lane_count[0], lane_count[1], lane_jobs[0] + lane_jobs[1], lane_jobs[0],
                   lane_jobs[1]);
  check(!overflow, $sformatf("%s, more than 511 jobs on a lane", text));
  check(jumps == 0, $sformatf("%s, %0d jobs left a block early, the first %s", text, jumps,
                              jump_text));
  return fills;
endfunction

// The plan's jobs against the rule from the snapshot of its start
function automatic void check_lane_plan(string what);
  string text;
  bit passed[2];
  bit [1:0] ends[2];
  bit [1:0] carried;
  bit undecided = 1'b0;
  bit fills;
  int unsigned largest = 0;
  int unsigned reach[2] = '{0, 0};

  fills = lane_take_jobs(what, text);
  for (int last = 0; last < 2; last++) begin
    passed[last] = lane_search(1'(last), 1'b0);
    ends[last] = lane_search_end;
    undecided |= lane_search_undecided;
    if (lane_search_size > largest) largest = lane_search_size;
    if (lane_reach[0] + lane_reach[1] > reach[0] + reach[1]) reach = lane_reach;
  end
  if (largest > lane_search_largest) lane_search_largest = largest;
  lane_plans++;
  if (fills) lane_plans_filling++;

  check(!undecided, $sformatf("%s, search above %0d states", text, LaneSearchStates));
  if (!passed[0] && !passed[1]) begin
    string near = lane_near_splits();
    check(1'b0, $sformatf({"%s, fills of lane 0 at %s and of lane 1 at %s: no timing gives ",
                           "this split, the rule follows it to %0d/%0d at most, nearest splits %s"},
                          text, lane_fill_text(0), lane_fill_text(1), reach[0], reach[1], near));
    lane_last_start = 2'b11;
  end else begin
    carried = 2'b00;
    for (int last = 0; last < 2; last++)
      if (lane_last_start[last] && passed[last]) carried |= ends[last];
    check(carried != 0, $sformatf("%s, passes only with lane %0d used last, but it was lane %0d",
                                  text, passed[0] ? 0 : 1, passed[0] ? 1 : 0));
    lane_last_start = carried != 0 ? carried : 2'b11;
  end

  if (!fills) check_lane_bounds(lane_jobs[0], lane_jobs[1], text);
  note($sformatf("%s, fills %s and %s, %0d states", text, lane_fill_text(0), lane_fill_text(1),
                 largest));
endfunction

// Counts and blocks at a quiet plan start, and the results seen so far
function automatic longint unsigned lane_plan_open(string what);
  check(u_lanes.job_port.size() == 0,
        $sformatf("%s: %0d jobs since the plan before", what, u_lanes.job_port.size()));
  u_lanes.job_port.delete();
  u_lanes.job_id.delete();
  lane_snapshot();
  return u_lanes.results_sent;
endfunction

// One checked plan, planned by the tick that carries the commit of its tables
task automatic lane_plan(input int unsigned jobs, input bit spread, input string what);
  int unsigned n0;
  int unsigned n1;
  longint unsigned results;
  bit accepted;
  lane_quiesce();
  results = lane_plan_open(what);
  fw_cfg[0] = lane_cell(jobs, spread);
  fw_configure(0, fw_cfg[0], accepted);
  check(accepted, $sformatf("%s: tables of %0d jobs taken", what, jobs));
  lane_quiesce();
  check(u_lanes.results_sent == results,
        $sformatf("%s: no result during the plan", what));
  n0 = u_lanes.port_open[0] - lane_count[0];
  n1 = u_lanes.port_open[1] - lane_count[1];
  check(n0 + n1 == jobs, $sformatf("%s: %0d jobs, expected %0d", what, n0 + n1, jobs));
  check(u_lanes.job_port.size() == jobs,
        $sformatf("%s: %0d jobs recorded, expected %0d", what, u_lanes.job_port.size(), jobs));
  check_lane_plan(what);
endtask

task automatic lane_results_out();
  while (u_lanes.results_queued() || res_tvalid) @(posedge clk);
endtask

// One result of lane x alone, then one of lane x and at once a run of LaneRun of lane y. A block
// that charges the run to lane x believes lane x far below lane y, the other way round.
task automatic lane_directed_release(input int unsigned x);
  int unsigned y = 1 - x;
  int unsigned queued;
  int unsigned size;
  bit as_meant;
  u_lanes.recorded_at.delete();
  u_lanes.recorded_lane.delete();
  u_lanes.record_results = 1'b1;
  queued = u_lanes.queue_lane_results(x, 1, 0);
  queued += u_lanes.queue_lane_results(x, 1, 16);
  queued += u_lanes.queue_lane_results(y, LaneRun, 0);
  check(queued == LaneRun + 2, $sformatf("%0d results queued, expected %0d", queued,
                                         LaneRun + 2));
  lane_results_out();
  u_lanes.record_results = 1'b0;

  // The run must really be back to back
  size = u_lanes.recorded_at.size();
  as_meant = size == LaneRun + 2 && u_lanes.recorded_lane[0] == 1'(x) &&
      u_lanes.recorded_lane[1] == 1'(x) && u_lanes.recorded_at[1] > u_lanes.recorded_at[0] + 1;
  for (int i = 2; i < size && as_meant; i++)
    as_meant = u_lanes.recorded_lane[i] == 1'(y) &&
        u_lanes.recorded_at[i] == u_lanes.recorded_at[i - 1] + 1;
  check(as_meant, $sformatf("one result of lane %0d and %0d of lane %0d accepted back to back",
                            x, LaneRun, y));
  note($sformatf("run of %0d results on lane %0d: counts %0d and %0d", LaneRun, y,
                 u_lanes.port_open[0], u_lanes.port_open[1]));
endtask

// A random part of the unanswered jobs, in runs of one lane of 1 to 24 results, each joined to
// the one before or after 1 to 12 idle cycles. Above 1,200 jobs all but 600 are answered, to
// stay far from the ids of a lane.
task automatic lane_random_release(output int unsigned switches);
  int unsigned total = u_lanes.in_lane[0] + u_lanes.in_lane[1];
  int unsigned target = urange(total / 4, total);
  int unsigned released = 0;
  if (total > 1200 && target < total - 600) target = total - 600;
  u_lanes.recorded_at.delete();
  u_lanes.recorded_lane.delete();
  u_lanes.record_results = 1'b1;
  while (released < target) begin
    int unsigned lane = $urandom % 2;
    int unsigned length = urange(1, 24);
    int unsigned gap = chance(60) ? 0 : urange(1, 12);
    int unsigned got;
    if (length > target - released) length = target - released;
    if (u_lanes.in_lane[lane] == 0) lane = 1 - lane;
    got = u_lanes.queue_lane_results(lane, length, gap);
    if (got == 0) break;
    released += got;
  end
  lane_results_out();
  u_lanes.record_results = 1'b0;

  // Lane changes between results accepted in consecutive cycles
  switches = 0;
  for (int i = 1; i < u_lanes.recorded_at.size(); i++)
    if (u_lanes.recorded_at[i] == u_lanes.recorded_at[i - 1] + 1 &&
        u_lanes.recorded_lane[i] != u_lanes.recorded_lane[i - 1])
      switches++;
  note($sformatf("%0d of %0d results released, %0d lane changes back to back: counts %0d and %0d",
                 released, total, switches, u_lanes.port_open[0], u_lanes.port_open[1]));
endtask

// A plan of LaneStallJobs with one lane held not ready from before the tick. Its count is brought
// down to the other's first, so the rule fills its queue (one job held back for job_tlast and two
// queued) with three jobs. The other lane must take the rest, its last one with job_tlast, within
// LaneStallCycles of the tick, and the held lane is let go after that or once the wait runs out.
// The plan's last job normally comes about 500 cycles after the tick.
task automatic lane_stalled_plan(input int unsigned held);
  int unsigned other = 1 - held;
  string what = $sformatf("lane %0d held", held);
  string text;
  longint unsigned results;
  longint unsigned lasts;
  longint unsigned tick_cycle;
  longint unsigned waited;
  int unsigned ticks;
  int unsigned taken;
  int unsigned held_taken = 0;
  bit accepted;
  bit configured = 1'b0;
  bit ended;
  lane_quiesce();
  if (u_lanes.port_open[held] > u_lanes.port_open[other]) begin
    void'(u_lanes.queue_lane_results(held, u_lanes.port_open[held] - u_lanes.port_open[other],
                                     0));
    lane_results_out();
    lane_quiesce();
  end
  results = lane_plan_open(what);
  lasts = u_lanes.last_jobs_seen[other];
  ticks = u_timing.ticks_driven;
  u_lanes.stall[held] = 1'b1;
  fw_cfg[0] = lane_cell(LaneStallJobs, 1'b1);
  fork
    begin
      fw_configure(0, fw_cfg[0], accepted);
      configured = 1'b1;
    end
    begin
      while (u_timing.ticks_driven == ticks && !configured) @(posedge clk);
      tick_cycle = cycle;
      while (u_lanes.last_jobs_seen[other] == lasts && cycle - tick_cycle < LaneStallCycles)
        @(posedge clk);
      waited = cycle - tick_cycle;
    end
  join
  check(accepted, $sformatf("%s: tables of %0d jobs taken", what, LaneStallJobs));

  // Jobs at the ports while held
  ended = u_lanes.last_jobs_seen[other] != lasts;
  taken = u_lanes.job_port.size();
  foreach (u_lanes.job_port[j]) held_taken += u_lanes.job_port[j] == held;
  check(held_taken == 0, $sformatf("%s: %0d jobs accepted on it", what, held_taken));
  check(ended && taken + 3 >= LaneStallJobs,
        $sformatf({"%s: lane %0d took %0d of %0d jobs in %0d cycles after the tick, %s, ",
                   "expected at least %0d and the last with job_tlast"}, what, other, taken,
                  LaneStallJobs, waited, ended ? "the last with job_tlast" : "none with job_tlast",
                  LaneStallJobs - 3));

  // Released, the held lane's queue drains and nothing more goes to the other lane
  u_lanes.stall[held] = 1'b0;
  lane_quiesce();
  check(u_lanes.results_sent == results,
        $sformatf("%s: no result during the plan", what));
  check(u_lanes.job_port.size() == LaneStallJobs,
        $sformatf("%s: %0d jobs recorded, expected %0d", what, u_lanes.job_port.size(),
                  LaneStallJobs));
  void'(lane_take_jobs(what, text));
  check(lane_jobs[other] == taken && lane_jobs[held] == 3,
        $sformatf("%s, %0d on lane %0d while held, expected 3 on lane %0d and the rest there",
                  text, taken, other, held));
  lane_last_start = 2'(1 << other);
  note($sformatf("%s, the last on lane %0d %0d cycles after the tick", text, other, waited));
endtask

// One candidate with two DCI sizes, so two jobs
function automatic cell_cfg_t lane_pair_cell();
  cell_cfg_t cfg = empty_cell(1);
  cfg.sets[0] = every_slot_set(0, 0, 1'b1, 0, 8'd40, 8'd42, levels(1, 0, 0, 0, 0));
  return cfg;
endfunction

// Equal counts, one job (to lane U), one result of lane U, the pair and one more job, which must
// go to the lane other than U.
//
// With the counts equal and U used last, a pair given in one cycle goes one to each lane and, as
// on any tie, leaves U used last. Given in two cycles, the first goes to the other lane and the
// second to U, by the tie or by the lower count, so U is used last again.
task automatic lane_pair_round(input int unsigned round, output int unsigned used);
  string what = $sformatf("pair %0d", round);
  string text;
  int unsigned counts_at_start[Lanes];
  int unsigned gap;
  longint unsigned results;
  bit accepted;

  // Equal counts
  lane_quiesce();
  gap = lane_gap();
  if (gap == 1) begin
    lane_plan(1, 1'b0, {what, ", counts one apart"});
  end else if (gap > 1) begin
    void'(u_lanes.queue_lane_results(u_lanes.port_open[0] > u_lanes.port_open[1] ? 0 : 1, gap,
                                     0));
    lane_results_out();
  end
  check(lane_gap() == 0, $sformatf("%s: counts %0d and %0d, expected equal", what,
                                   u_lanes.port_open[0], u_lanes.port_open[1]));

  // One job, then its lane's count back down
  counts_at_start = u_lanes.port_open;
  lane_plan(1, 1'b0, {what, ", one job"});
  used = u_lanes.port_open[1] != counts_at_start[1] ? 1 : 0;
  check(u_lanes.queue_lane_results(used, 1, 0) == 1, $sformatf("%s: one result of lane %0d",
                                                               what, used));
  lane_results_out();

  // The pair
  lane_quiesce();
  results = lane_plan_open(what);
  fw_cfg[0] = lane_pair_cell();
  fw_configure(0, fw_cfg[0], accepted);
  check(accepted, $sformatf("%s: tables of two jobs taken", what));
  lane_quiesce();
  check(u_lanes.results_sent == results,
        $sformatf("%s: no result during the plan", what));
  void'(lane_take_jobs({what, ", two jobs"}, text));
  check(lane_jobs[0] == 1 && lane_jobs[1] == 1, $sformatf("%s, expected one on each lane", text));
  lane_last_start = 2'(1 << used);

  // One job, to the lane not used last
  counts_at_start = u_lanes.port_open;
  lane_plan(1, 1'b0, {what, ", one job after the pair"});
  check(u_lanes.port_open[1 - used] == counts_at_start[1 - used] + 1,
        $sformatf("%s: the job after the pair went to lane %0d, expected lane %0d", what, used,
                  1 - used));
endtask

task automatic test_lane_choice();
  int unsigned used[2];
  int unsigned gap;
  int unsigned switches;
  int unsigned all_switches = 0;
  if (Lanes < 2) begin
    note("one lane in this build");
    fw_start(0);
    return;
  end
  // The commit's own tick plans a job, so that the model sees the swap before the next writes
  traffic_clean();
  u_lanes.capacity = IdsPerLane;
  fw_cfg[0] = lane_cell(1, 1'b0);
  fw_start(3);
  fw_follow_cell(0, $urandom);
  fw_set_active(8'h01);
  if (u_lanes.jobs_seen[0] + u_lanes.jobs_seen[1] != 0) lane_last_start = 2'b11;
  lane_snapshot();
  u_lanes.record_jobs = 1'b1;
  fw_configure_cells(8'h01);
  wait_drained(32);
  check(u_lanes.job_port.size() == 1,
        $sformatf("first plan after reset: %0d jobs recorded, expected 1",
                  u_lanes.job_port.size()));
  check_lane_plan("first plan after reset");
  u_lanes.auto_results = 1'b0;

  // Directed rounds, the run on lane 1 and then on lane 0
  lane_plan(300, 1'b0, "from empty lanes");
  for (int x = 0; x < 2; x++) begin
    lane_directed_release(x);
    gap = lane_gap();
    check(gap >= LaneRun - 4, $sformatf("counts %0d apart after the run", gap));
    lane_plan(gap < 1 ? 1 : gap > LaneMaxJobs ? LaneMaxJobs : gap, 1'b0,
              $sformatf("run on lane %0d, the difference", 1 - x));
    lane_plan(61, 1'b1, $sformatf("run on lane %0d, 61 jobs", 1 - x));
  end

  // Random rounds
  for (int r = 0; r < LaneRounds; r++) begin
    lane_plan(urange(1, LaneMaxJobs), 1'b1, $sformatf("round %0d, build-up", r));
    lane_random_release(switches);
    all_switches += switches;
    gap = lane_gap();
    if (gap >= 1 && chance(50))
      lane_plan(urange(1, gap < LaneMaxJobs ? gap : LaneMaxJobs), 1'b1,
                $sformatf("round %0d, within the difference", r));
    else lane_plan(urange(1, LaneMaxJobs), 1'b1, $sformatf("round %0d", r));
  end

  check(all_switches != 0, "no lane change between results accepted back to back");

  // A lane held not ready, then the lane used last after a pair, twice
  for (int held = 0; held < 2; held++) lane_stalled_plan(held);
  for (int round = 0; round < 2; round++) lane_pair_round(round, used[round]);
  check(used[0] != used[1], $sformatf("lane %0d used last going into both pairs", used[0]));
  note($sformatf({"%0d plans checked, %0d with a block filled, %0d within the difference, ",
                  "%0d lane changes back to back, largest search %0d states"}, lane_plans,
                 lane_plans_filling, lane_plans_within, all_switches, lane_search_largest));
endtask
