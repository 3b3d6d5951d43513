// PDCCH candidate planner top level
//
// The calendar and the power controller run on the free clock. The other six units each sit
// behind their own clock gate. Every valid and ready that leaves a gated unit is masked with
// that unit's enable, so no handshake completes on a side whose clock is stopped.
module cal_top #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship,
    localparam int unsigned NumLanes = Cfg.NumLanes,
    localparam int unsigned JobWidth = Cfg.JobWidth
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                test_mode,

    // APB4 completer
    input  logic [15:0]                         paddr,
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic [31:0]                         pwdata,
    input  logic [3:0]                          pstrb,
    input  logic [2:0]                          pprot,
    output logic [31:0]                         prdata,
    output logic                                pready,
    output logic                                pslverr,

    // Slot ticks
    input  logic                                tick_valid,
    input  logic [2:0]                          tick_cell,
    input  logic [9:0]                          tick_frame,
    input  logic [6:0]                          tick_slot,
    input  logic [2:0]                          tick_numerology,

    // Decode jobs, one stream per lane
    output logic [NumLanes-1:0]                 job_tvalid,
    input  logic [NumLanes-1:0]                 job_tready,
    output logic [NumLanes-1:0][JobWidth-1:0]   job_tdata,
    output logic [NumLanes-1:0]                 job_tlast,

    // Channel-estimation requests
    output logic                                ce_tvalid,
    input  logic                                ce_tready,
    output logic [31:0]                         ce_tdata,
    output logic [3:0]                          ce_tkeep,
    output logic [15:0]                         ce_tuser,
    output logic                                ce_tlast,

    // Decode results
    input  logic                                res_tvalid,
    output logic                                res_tready,
    input  logic [63:0]                         res_tdata,

    output logic                                irq,
    output logic [cal_pkg::NumGatedUnits-1:0]   unit_clk_en
);

  import cal_pkg::*;

  // Reset and clocks
  logic rst_n_sync;
  logic out_of_reset;
  logic [NumGatedUnits-1:0] unit_idle;
  logic [NumGatedUnits-1:0] gated_clk;
  logic [NumGatedUnits-1:0] power_enable;
  logic [NumGatedUnits-1:0] enable;

  cal_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .test_mode (test_mode),
      .rst_n_sync(rst_n_sync)
  );

  // No port takes or offers a transfer while the pin or its synchronized copy holds reset
  assign out_of_reset = rst_n && rst_n_sync;

  assign enable = power_enable | {NumGatedUnits{test_mode}};
  assign unit_clk_en = enable;

  for (genvar unit = 0; unit < NumGatedUnits; unit++) begin : g_gate
    cal_clock_gate u_gate (
        .clk        (clk),
        .enable     (power_enable[unit]),
        .test_enable(test_mode),
        .gated_clk  (gated_clk[unit])
    );
  end

  // Tick port as a record
  tick_t tick_in;

  assign tick_in.cell_index = tick_cell;
  assign tick_in.frame = tick_frame;
  assign tick_in.slot = tick_slot;
  assign tick_in.numerology = tick_numerology;

  // Store outputs
  logic                                 init_done;
  cell_cfg_t [MaxCells-1:0]             cell_cfg;
  n_cce_t [MaxCells-1:0]                coreset_n_cce;
  cell_cfg_t [MaxCells-1:0]             pending_cfg;
  set_sum_t [MaxCells-1:0][NumSets-1:0] set_sum;
  logic [MaxCells-1:0]                  cell_active;
  logic [MaxCells-1:0]                  commit_pending;
  logic [EpochW-1:0]                    epoch;
  logic [StampW-1:0]                    deadline;
  logic                                 commit_refused_valid;
  logic [CellW-1:0]                     commit_refused_cell;
  logic                                 commit_refused_at_swap;
  logic                                 store_pready;

  // Row reads
  logic     cal_row_req_valid;
  logic     cal_row_req_ready;
  row_req_t cal_row_req;
  logic     cal_row_rsp_valid;
  row_rsp_t cal_row_rsp;
  logic     bud_row_req_valid;
  logic     bud_row_req_ready;
  row_req_t bud_row_req;
  logic     bud_row_rsp_valid;
  row_rsp_t bud_row_rsp;

  // Swap
  logic      swap_req_valid;
  logic      swap_req_ready;
  swap_req_t swap_req;
  logic      swap_rsp_valid;
  swap_rsp_t swap_rsp;

  // Register bus to the feedback unit
  logic     fb_reg_req_valid;
  reg_req_t fb_reg_req;
  logic     fb_reg_rsp_valid;
  reg_rsp_t fb_reg_rsp;

  // Calendar outputs
  logic        plan_valid;
  logic        plan_ready;
  plan_req_t   plan_req;
  logic        y_valid;
  logic        y_ready;
  y_req_t      y_req;
  cal_event_t  cal_event;
  logic [StampW-1:0] now;
  logic        feedback_wake_pending;

  // Hash engine
  logic        desc_valid;
  logic        desc_ready;
  desc_t       desc;
  logic        cand_valid;
  logic        cand_ready;
  cand_t       cand;
  logic        level_empty_valid;
  logic [CellW-1:0] level_empty_cell;
  logic        y_idle;

  // Tracker
  logic        plan_start;
  logic        carrier_start;
  carrier_start_t carrier_info;
  logic        undo_valid;
  logic        undo_ready;
  undo_t       undo;
  logic        pending_room;
  logic        entry_valid;
  entry_t      entry;
  logic        set_end_valid;
  set_end_t    set_end;

  // Budget engine
  logic        pend_valid;
  logic        pend_ready;
  entry_t      pend;
  ctx_t [NumContexts-1:0] ctx;
  logic        plan_sum_valid;
  plan_sum_t   plan_sum;
  logic        planning_idle;

  // Emitter
  logic              ctx_free_valid;
  logic [TagW-1:0]   ctx_free_tag;
  logic              ret_valid;
  id_ret_t           ret;
  logic              ret_rsp_valid;
  logic              ret_rsp_outstanding;
  emit_event_t       emit_event;
  logic [NumLanes-1:0] emitter_job_tvalid;
  logic              emitter_ce_tvalid;

  // Feedback unit
  logic              snap_valid;
  logic [QueueIdxW-1:0] snap_index;
  cell_state_t       snap_state;
  logic              feedback_res_tready;

  // Masked handshakes between units
  logic cal_row_req_ready_masked;
  logic bud_row_req_valid_masked;
  logic bud_row_req_ready_masked;
  logic swap_req_ready_masked;
  logic plan_ready_masked;
  logic y_ready_masked;
  logic desc_valid_masked;
  logic desc_ready_masked;
  logic cand_valid_masked;
  logic cand_ready_masked;
  logic undo_valid_masked;
  logic undo_ready_masked;
  logic pend_valid_masked;
  logic pend_ready_masked;

  assign cal_row_req_ready_masked = cal_row_req_ready && enable[UnitStore];
  assign bud_row_req_valid_masked = bud_row_req_valid && enable[UnitBudget];
  assign bud_row_req_ready_masked = bud_row_req_ready && enable[UnitStore];
  assign swap_req_ready_masked = swap_req_ready && enable[UnitStore];
  assign plan_ready_masked = plan_ready && enable[UnitBudget];
  assign y_ready_masked = y_ready && enable[UnitHash];
  assign desc_valid_masked = desc_valid && enable[UnitBudget];
  assign desc_ready_masked = desc_ready && enable[UnitHash];
  assign cand_valid_masked = cand_valid && enable[UnitHash];
  assign cand_ready_masked = cand_ready && enable[UnitTracker];
  assign undo_valid_masked = undo_valid && enable[UnitBudget];
  assign undo_ready_masked = undo_ready && enable[UnitTracker];
  assign pend_valid_masked = pend_valid && enable[UnitBudget];
  assign pend_ready_masked = pend_ready && enable[UnitEmitter];

  // Ports
  assign pready = store_pready && enable[UnitStore] && out_of_reset;
  assign res_tready = feedback_res_tready && enable[UnitFeedback] && out_of_reset;
  assign job_tvalid = emitter_job_tvalid & {NumLanes{enable[UnitEmitter] && out_of_reset}};
  assign ce_tvalid = emitter_ce_tvalid && enable[UnitEmitter] && out_of_reset;

  // Power control
  logic apb_to_feedback;
  logic wake_store;
  logic wake_hash;
  logic wake_budget;
  logic wake_feedback;

  assign apb_to_feedback = psel && cal_regs_pkg::is_feedback_addr(paddr);
  assign wake_store = psel || cal_row_req_valid || bud_row_req_valid_masked || swap_req_valid;
  assign wake_hash = y_valid;
  assign wake_budget = plan_valid;
  assign wake_feedback = tick_valid || res_tvalid || apb_to_feedback || feedback_wake_pending;

  cal_power u_power (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .unit_idle    (unit_idle),
      .wake_store   (wake_store),
      .wake_hash    (wake_hash),
      .wake_budget  (wake_budget),
      .wake_feedback(wake_feedback),
      .unit_clk_en  (power_enable)
  );

  // Configuration store
  cal_cfg_store #(
      .Cfg      (Cfg),
      .row_req_t(row_req_t),
      .row_rsp_t(row_rsp_t),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_cfg_store (
      .clk                   (gated_clk[UnitStore]),
      .rst_n                 (rst_n_sync),
      .paddr                 (paddr),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .pprot                 (pprot),
      .prdata                (prdata),
      .pready                (store_pready),
      .pslverr               (pslverr),
      .init_done             (init_done),
      .cal_row_req_valid     (cal_row_req_valid),
      .cal_row_req_ready     (cal_row_req_ready),
      .cal_row_req           (cal_row_req),
      .cal_row_rsp_valid     (cal_row_rsp_valid),
      .cal_row_rsp           (cal_row_rsp),
      .bud_row_req_valid     (bud_row_req_valid_masked),
      .bud_row_req_ready     (bud_row_req_ready),
      .bud_row_req           (bud_row_req),
      .bud_row_rsp_valid     (bud_row_rsp_valid),
      .bud_row_rsp           (bud_row_rsp),
      .swap_req_valid        (swap_req_valid),
      .swap_req_ready        (swap_req_ready),
      .swap_req              (swap_req),
      .swap_rsp_valid        (swap_rsp_valid),
      .swap_rsp              (swap_rsp),
      .cell_cfg              (cell_cfg),
      .pending_cfg           (pending_cfg),
      .coreset_n_cce         (coreset_n_cce),
      .set_sum               (set_sum),
      .cell_active           (cell_active),
      .commit_pending        (commit_pending),
      .epoch                 (epoch),
      .deadline              (deadline),
      .fb_req_valid          (fb_reg_req_valid),
      .fb_req                (fb_reg_req),
      .fb_rsp_valid          (fb_reg_rsp_valid),
      .fb_rsp                (fb_reg_rsp),
      .commit_refused_valid  (commit_refused_valid),
      .commit_refused_cell   (commit_refused_cell),
      .commit_refused_at_swap(commit_refused_at_swap),
      .idle                  (unit_idle[UnitStore])
  );

  // Occasion calendar, always clocked
  cal_calendar #(
      .Cfg(Cfg)
  ) u_calendar (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .tick_valid           (tick_valid),
      .tick                 (tick_in),
      .init_done            (init_done),
      .cell_cfg             (cell_cfg),
      .set_sum              (set_sum),
      .cell_active          (cell_active),
      .commit_pending       (commit_pending),
      .row_req_valid        (cal_row_req_valid),
      .row_req_ready        (cal_row_req_ready_masked),
      .row_req              (cal_row_req),
      .row_rsp_valid        (cal_row_rsp_valid),
      .row_rsp              (cal_row_rsp),
      .swap_req_valid       (swap_req_valid),
      .swap_req_ready       (swap_req_ready_masked),
      .swap_req             (swap_req),
      .swap_rsp_valid       (swap_rsp_valid),
      .swap_rsp             (swap_rsp),
      .planning_idle        (planning_idle),
      .y_idle               (y_idle),
      .plan_valid           (plan_valid),
      .plan_ready           (plan_ready_masked),
      .plan                 (plan_req),
      .y_valid              (y_valid),
      .y_ready              (y_ready_masked),
      .y_req                (y_req),
      .ctx_free_valid       (ctx_free_valid),
      .snap_valid           (snap_valid),
      .snap_index           (snap_index),
      .snap_state           (snap_state),
      .event_out            (cal_event),
      .now                  (now),
      .feedback_wake_pending(feedback_wake_pending)
  );

  // Hash engine
  cal_hash #(
      .Cfg   (Cfg),
      .desc_t(desc_t),
      .cand_t(cand_t)
  ) u_hash (
      .clk              (gated_clk[UnitHash]),
      .rst_n            (rst_n_sync),
      .cell_cfg         (cell_cfg),
      .coreset_n_cce    (coreset_n_cce),
      .y_valid          (y_valid),
      .y_ready          (y_ready),
      .y_req            (y_req),
      .desc_valid       (desc_valid_masked),
      .desc_ready       (desc_ready),
      .desc             (desc),
      .cand_valid       (cand_valid),
      .cand_ready       (cand_ready_masked),
      .cand             (cand),
      .level_empty_valid(level_empty_valid),
      .level_empty_cell (level_empty_cell),
      .y_idle           (y_idle),
      .idle             (unit_idle[UnitHash])
  );

  // Occupancy tracker
  cal_tracker #(
      .Cfg(Cfg)
  ) u_tracker (
      .clk          (gated_clk[UnitTracker]),
      .rst_n        (rst_n_sync),
      .cand_valid   (cand_valid_masked),
      .cand_ready   (cand_ready),
      .cand         (cand),
      .plan_start   (plan_start),
      .carrier_start(carrier_start),
      .carrier_info (carrier_info),
      .cell_cfg     (cell_cfg),
      .undo_valid   (undo_valid_masked),
      .undo_ready   (undo_ready),
      .undo         (undo),
      .room         (pending_room),
      .entry_valid  (entry_valid),
      .entry        (entry),
      .set_end_valid(set_end_valid),
      .set_end      (set_end),
      .idle         (unit_idle[UnitTracker])
  );

  // Budget and drop engine
  cal_budget #(
      .Cfg(Cfg)
  ) u_budget (
      .clk           (gated_clk[UnitBudget]),
      .rst_n         (rst_n_sync),
      .plan_valid    (plan_valid),
      .plan_ready    (plan_ready),
      .plan          (plan_req),
      .cell_cfg      (cell_cfg),
      .set_sum       (set_sum),
      .row_req_valid (bud_row_req_valid),
      .row_req_ready (bud_row_req_ready_masked),
      .row_req       (bud_row_req),
      .row_rsp_valid (bud_row_rsp_valid),
      .row_rsp       (bud_row_rsp),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready_masked),
      .desc          (desc),
      .plan_start    (plan_start),
      .carrier_start (carrier_start),
      .carrier_info  (carrier_info),
      .undo_valid    (undo_valid),
      .undo_ready    (undo_ready_masked),
      .undo          (undo),
      .room          (pending_room),
      .entry_valid   (entry_valid),
      .entry         (entry),
      .set_end_valid (set_end_valid),
      .set_end       (set_end),
      .pend_valid    (pend_valid),
      .pend_ready    (pend_ready_masked),
      .pend          (pend),
      .ctx           (ctx),
      .ctx_free_valid(ctx_free_valid),
      .ctx_free_tag  (ctx_free_tag),
      .plan_sum_valid(plan_sum_valid),
      .plan_sum      (plan_sum),
      .planning_idle (planning_idle),
      .idle          (unit_idle[UnitBudget])
  );

  // Job emitter
  cal_emitter #(
      .Cfg(Cfg)
  ) u_emitter (
      .clk                (gated_clk[UnitEmitter]),
      .rst_n              (rst_n_sync),
      .pend_valid         (pend_valid_masked),
      .pend_ready         (pend_ready),
      .pend               (pend),
      .ctx                (ctx),
      .epoch              (epoch),
      .now                (now),
      .job_tvalid         (emitter_job_tvalid),
      .job_tready         (job_tready),
      .job_tdata          (job_tdata),
      .job_tlast          (job_tlast),
      .ce_tvalid          (emitter_ce_tvalid),
      .ce_tready          (ce_tready),
      .ce_tdata           (ce_tdata),
      .ce_tkeep           (ce_tkeep),
      .ce_tuser           (ce_tuser),
      .ce_tlast           (ce_tlast),
      .ctx_free_valid     (ctx_free_valid),
      .ctx_free_tag       (ctx_free_tag),
      .ret_valid          (ret_valid),
      .ret                (ret),
      .ret_rsp_valid      (ret_rsp_valid),
      .ret_rsp_outstanding(ret_rsp_outstanding),
      .emit_event         (emit_event),
      .idle               (unit_idle[UnitEmitter])
  );

  // Feedback unit
  cal_feedback #(
      .Cfg      (Cfg),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_feedback (
      .clk                   (gated_clk[UnitFeedback]),
      .rst_n                 (rst_n_sync),
      .init_done             (init_done),
      .res_tvalid            (res_tvalid),
      .res_tready            (feedback_res_tready),
      .res_tdata             (res_tdata),
      .epoch                 (epoch),
      .deadline              (deadline),
      .now                   (now),
      .cell_cfg              (cell_cfg),
      .pending_cfg           (pending_cfg),
      .cal_event             (cal_event),
      .emit_event            (emit_event),
      .plan_sum_valid        (plan_sum_valid),
      .plan_sum              (plan_sum),
      .level_empty_valid     (level_empty_valid),
      .level_empty_cell      (level_empty_cell),
      .commit_refused_valid  (commit_refused_valid),
      .commit_refused_cell   (commit_refused_cell),
      .commit_refused_at_swap(commit_refused_at_swap),
      .ret_valid             (ret_valid),
      .ret                   (ret),
      .ret_rsp_valid         (ret_rsp_valid),
      .ret_rsp_outstanding   (ret_rsp_outstanding),
      .snap_valid            (snap_valid),
      .snap_index            (snap_index),
      .snap_state            (snap_state),
      .reg_req_valid         (fb_reg_req_valid),
      .reg_req               (fb_reg_req),
      .reg_rsp_valid         (fb_reg_rsp_valid),
      .reg_rsp               (fb_reg_rsp),
      .irq                   (irq),
      .idle                  (unit_idle[UnitFeedback])
  );

`ifndef SYNTHESIS
  // No stream is valid before the store has cleared its tables
  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   !init_done |-> !(|job_tvalid) && !ce_tvalid && !res_tready && !pready);
  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   !$isunknown({job_tvalid, ce_tvalid, res_tready, pready, irq, unit_clk_en}));
`endif

endmodule
