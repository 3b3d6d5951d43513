// Feedback unit: decode results, per-cell group and skip state, counters and the interrupt
//
// Results and tick events run down one fixed pipeline (cal_fb_pipe) through the id check at the
// emitter, and at stage p5 the tick steps its cell before the result is applied. The age watch
// (cal_fb_age) follows ticks and plans in flight for the deadline check, and every event is
// counted in cal_fb_events and shown through the registers.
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

  // From a tick event to its snapshot: p2, p3, p4, apply, snapshot flop
  localparam int unsigned SnapLatency = 5;

  // Result and tick pipeline
  logic                         stale_p2;
  logic                         tick_p5;
  logic         [ NumCells-1:0] tick_hit_p5;
  logic         [QueueIdxW-1:0] tick_index_p5;
  fb_settings_t                 tick_settings_p5;
  logic         [ NumCells-1:0] found_hit_p5;
  indication_e                  indication_p5;
  logic                         bad_p5;
  logic                         pipe_idle;

  cal_fb_pipe #(
      .NumCells(NumCells)
  ) u_pipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .res_tvalid            (res_tvalid),
      .res_tready            (res_tready),
      .res_tdata             (res_tdata),
      .epoch                 (epoch),
      .cell_cfg              (cell_cfg),
      .pending_cfg           (pending_cfg),
      .tick                  (cal_event.tick),
      .tick_cell             (cal_event.tick_cell),
      .tick_index            (cal_event.tick_slot_index),
      .tick_commit           (cal_event.tick_commit),
      .commit_refused_valid  (commit_refused_valid),
      .commit_refused_cell   (commit_refused_cell),
      .commit_refused_at_swap(commit_refused_at_swap),
      .ret_valid             (ret_valid),
      .ret                   (ret),
      .ret_rsp_valid         (ret_rsp_valid),
      .ret_rsp_outstanding   (ret_rsp_outstanding),
      .stale_p2              (stale_p2),
      .tick_p5               (tick_p5),
      .tick_hit_p5           (tick_hit_p5),
      .tick_index_p5         (tick_index_p5),
      .tick_settings_p5      (tick_settings_p5),
      .found_hit_p5          (found_hit_p5),
      .indication_p5         (indication_p5),
      .bad_p5                (bad_p5),
      .idle                  (pipe_idle)
  );

  // Cell state, applied at stage p5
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid <= 1'b0;
    end else begin
      snap_valid <= tick_p5;
    end
  end

  always_ff @(posedge clk) begin
    if (tick_p5) begin
      snap_index          <= tick_index_p5;
      snap_state.group1   <= MaxCells'(snap_group1);
      snap_state.skipping <= MaxCells'(snap_skipping);
    end
  end

  // Age watch and deadline check
  logic [NumCells-1:0] late_hit;
  logic                age_idle;

  cal_fb_age #(
      .NumCells(NumCells)
  ) u_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now),
      .deadline    (deadline),
      .tick        (cal_event.tick),
      .decided     (cal_event.decided),
      .decided_plan(cal_event.decided_plan),
      .plan_done   (emit_event.plan_done),
      .plan_seq    (emit_event.plan_seq),
      .plan_cell   (emit_event.plan_cell),
      .plan_arrival(emit_event.plan_arrival),
      .plan_finish (emit_event.plan_finish),
      .late_hit    (late_hit),
      .idle        (age_idle)
  );

  // Event inputs and counters
  logic [     NumIrqCauses-1:0]                            irq_set;
  logic [         NumCells-1:0][  NumCellEvents-1:0]       event_set;
  logic [         NumCells-1:0]                            last_plan_load;
  logic [                 31:0]                            last_plan_word;
  logic [                 31:0]                            last_plan_slot;
  logic [         NumCells-1:0][NumCellCounters-1:0][31:0] cell_count;
  logic [NumGlobalCounters-1:0][               31:0]       global_count;
  logic                                                    events_idle;

  cal_fb_events #(
      .NumCells(NumCells),
      .NumLanes(NumLanes)
  ) u_events (
      .clk              (clk),
      .rst_n            (rst_n),
      .tick_error       (cal_event.tick_error),
      .plan             (cal_event.plan),
      .plan_cell        (cal_event.plan_cell),
      .job              (emit_event.job[NumLanes-1:0]),
      .job_cell         (emit_event.job_cell[NumLanes-1:0]),
      .ce               (emit_event.ce),
      .ce_cell          (emit_event.ce_cell),
      .ce_count         (emit_event.ce_count),
      .plan_sum_valid   (plan_sum_valid),
      .plan_sum         (plan_sum),
      .level_empty_valid(level_empty_valid),
      .level_empty_cell (level_empty_cell),
      .commit_refused   (commit_refused_valid),
      .tick_hit         (tick_hit_p5),
      .found_hit        (found_hit_p5),
      .stale            (stale_p2),
      .bad              (bad_p5),
      .switch_taken     (switch_taken),
      .skip_taken       (skip_taken),
      .fallback_taken   (fallback_taken),
      .late_hit         (late_hit),
      .cell_count       (cell_count),
      .global_count     (global_count),
      .irq_set          (irq_set),
      .event_set        (event_set),
      .last_plan_load   (last_plan_load),
      .last_plan_word   (last_plan_word),
      .last_plan_slot   (last_plan_slot),
      .idle             (events_idle)
  );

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
      .last_plan_load(last_plan_load),
      .last_plan_word(last_plan_word),
      .last_plan_slot(last_plan_slot),
      .cell_count    (cell_count),
      .global_count  (global_count),
      .cell_state    (cell_state_word),
      .irq           (irq),
      .idle          (regs_idle)
  );

  // Idle
  logic inputs_arriving;

  assign inputs_arriving = cal_event.tick || cal_event.tick_error || cal_event.plan
      || cal_event.decided || (|emit_event.job[NumLanes-1:0]) || emit_event.ce
      || emit_event.plan_done || plan_sum_valid || level_empty_valid || commit_refused_valid
      || reg_req_valid || ret_rsp_valid;
  assign idle = !inputs_arriving && pipe_idle && !snap_valid && events_idle && age_idle
      && regs_idle;

  // Inputs that carry nothing for this unit
  logic unused_inputs;

  assign unused_inputs = ^{emit_event, cal_event};

`ifndef SYNTHESIS
  // Checkers sample rst_n in delayed terms, which are not flops of the design
  /* verilator lint_off SYNCASYNCNET */

  // One snapshot per tick event, in order
  assert property (@(posedge clk) disable iff (!rst_n) cal_event.tick |-> ##SnapLatency snap_valid);
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |-> $past(
      cal_event.tick, SnapLatency
  ));

  // Snapshot bits of cells outside the build stay clear
  if (NumCells < MaxCells) begin : g_snap_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     snap_valid |-> snap_state.group1[MaxCells-1:NumCells] == '0
                     && snap_state.skipping[MaxCells-1:NumCells] == '0);
  end

  // Nothing reaches the idle unit without waking it
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !ret_valid && !snap_valid);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
