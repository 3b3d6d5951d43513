// Budget and drop engine
//
// We run one plan at a time. The setup block orders the sets and sends their descriptors, and the
// tracker's set ends come back here in plan order, where each one admits its set or starts the
// drop. A drop stops new sets, waits for the set ends of the sets already sent, replays the trial
// entries to the tracker as undos and rewinds the pending list. The plan ends with a plan-end
// entry and a summary.
module cal_budget #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship
) (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  logic                                                                plan_valid,
    output logic                                                                plan_ready,
    input  cal_pkg::plan_req_t                                                  plan,
    input  cal_pkg::cell_cfg_t [   cal_pkg::MaxCells-1:0]                       cell_cfg,
    input  cal_pkg::set_sum_t  [   cal_pkg::MaxCells-1:0][cal_pkg::NumSets-1:0] set_sum,
    output logic                                                                row_req_valid,
    input  logic                                                                row_req_ready,
    output cal_pkg::row_req_t                                                   row_req,
    input  logic                                                                row_rsp_valid,
    input  cal_pkg::row_rsp_t                                                   row_rsp,
    output logic                                                                desc_valid,
    input  logic                                                                desc_ready,
    output cal_pkg::desc_t                                                      desc,
    output logic                                                                plan_start,
    output cal_pkg::limits_t                                                    limits,
    output logic                                                                undo_valid,
    input  logic                                                                undo_ready,
    output cal_pkg::undo_t                                                      undo,
    output logic                                                                room,
    input  logic                                                                entry_valid,
    input  cal_pkg::entry_t                                                     entry,
    input  logic                                                                set_end_valid,
    input  cal_pkg::set_end_t                                                   set_end,
    output logic                                                                pend_valid,
    input  logic                                                                pend_ready,
    output cal_pkg::entry_t                                                     pend,
    output cal_pkg::ctx_t      [cal_pkg::NumContexts-1:0]                       ctx,
    input  logic                                                                ctx_free_valid,
    input  logic               [       cal_pkg::TagW-1:0]                       ctx_free_tag,
    output logic                                                                plan_sum_valid,
    output cal_pkg::plan_sum_t                                                  plan_sum,
    output logic                                                                planning_idle,
    output logic                                                                idle
);

  import cal_pkg::*;

  // The tracker holds up to six candidates that are not yet in the write pointer (the accepting
  // cycle and five stages), and room is one cycle old, so we keep eight entries spare.
  localparam int unsigned RoomMargin = 8;
  // Cycles from an undo handshake until the tracker has written it
  localparam int unsigned TrackerDrain = 5;
  localparam int unsigned DrainW = $clog2(TrackerDrain + 1);

  typedef enum logic [2:0] {
    PlanIdle,
    PlanOrder,
    PlanRun,
    PlanReplay,
    PlanEnd
  } plan_state_e;

  plan_state_e state;
  logic [CellW-1:0] plan_cell;
  logic [TagW-1:0] plan_tag;
  logic drop;
  logic common_overflow;
  logic [CandCntW-1:0] kept_cands;
  logic [CceCntW-1:0] kept_cces;
  logic [SetW-1:0] kept_user_sets;
  logic [SetW-1:0] sets_started;
  logic [SetW-1:0] sets_ended;
  logic [DrainW-1:0] drain_count;

  // Setup and pending list hooks
  logic accept;
  logic setup_busy;
  logic set_started;
  logic [SetW-1:0] started_set;
  logic [SetW-1:0] plan_sets;
  logic [SetW-1:0] plan_user_sets;
  logic admit;
  logic end_write;
  logic end_space;
  logic replay_start;
  logic replay_done;
  logic pending_empty;
  logic sets_done;

  assign plan_ready = state == PlanIdle && drain_count == '0;
  assign accept = plan_valid && plan_ready;
  assign planning_idle = state == PlanIdle;

  // Decisions
  logic exceeds;
  logic user_end;

  assign exceeds = set_end.cand_total > CandCntW'(limits.cand_limit)
      || set_end.cce_total > limits.cce_limit;
  assign user_end = set_end_valid && !set_end.common;
  assign admit = user_end && !drop && !set_end.overflow;

  assign sets_done = drop ? sets_ended == sets_started : sets_ended == plan_sets;
  assign replay_start = state == PlanRun && sets_done && !setup_busy && drop;
  assign end_write = state == PlanEnd && end_space;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PlanIdle;
      plan_cell <= '0;
      plan_tag <= '0;
      limits <= '0;
      plan_start <= 1'b0;
      drop <= 1'b0;
      common_overflow <= 1'b0;
      kept_cands <= '0;
      kept_cces <= '0;
      kept_user_sets <= '0;
      sets_started <= '0;
      sets_ended <= '0;
      // Starting drained keeps plan_ready low in reset and for a few cycles after it
      drain_count <= DrainW'(TrackerDrain);
    end else begin
      plan_start <= accept;

      case (state)
        PlanIdle: begin
          if (accept) begin
            state <= PlanOrder;
          end
        end
        PlanOrder: state <= PlanRun;
        PlanRun: begin
          if (sets_done && !setup_busy) begin
            state <= drop ? PlanReplay : PlanEnd;
          end
        end
        PlanReplay: begin
          if (replay_done) begin
            state <= PlanEnd;
          end
        end
        PlanEnd: begin
          if (end_space) begin
            state <= PlanIdle;
          end
        end
        default:   state <= PlanIdle;
      endcase

      if (accept) begin
        plan_cell <= plan.cell_index;
        plan_tag <= plan.tag;
        limits.cand_limit <= cell_cfg[plan.cell_index].cand_limit;
        limits.cce_limit <= cell_cfg[plan.cell_index].cce_limit;
        drop <= 1'b0;
        common_overflow <= 1'b0;
        kept_cands <= '0;
        kept_cces <= '0;
        kept_user_sets <= '0;
        sets_started <= '0;
        sets_ended <= '0;
      end else begin
        if (set_started) begin
          sets_started <= sets_started + 1'b1;
        end
        if (set_end_valid) begin
          sets_ended <= sets_ended + 1'b1;
        end
        if (set_end_valid && set_end.common) begin
          kept_cands <= set_end.cand_total;
          kept_cces <= set_end.cce_total;
          common_overflow <= exceeds;
        end
        if (admit) begin
          kept_cands <= set_end.cand_total;
          kept_cces <= set_end.cce_total;
          kept_user_sets <= kept_user_sets + 1'b1;
        end
        if (user_end && set_end.overflow) begin
          drop <= 1'b1;
        end
      end

      if (undo_valid && undo_ready) begin
        drain_count <= DrainW'(TrackerDrain);
      end else if (drain_count != '0) begin
        drain_count <= drain_count - 1'b1;
      end
    end
  end

  // Plan summary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_sum_valid <= 1'b0;
    end else begin
      plan_sum_valid <= end_write;
    end
  end

  always_ff @(posedge clk) begin
    if (end_write) begin
      plan_sum.cell_index <= plan_cell;
      plan_sum.kept_cands <= kept_cands;
      plan_sum.kept_cces <= kept_cces;
      plan_sum.dropped_sets <= plan_user_sets - kept_user_sets;
      plan_sum.common_overflow <= common_overflow;
    end
  end

  cal_budget_setup #(
      .Cfg(Cfg)
  ) u_setup (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (accept),
      .plan          (plan),
      .plan_cell     (plan_cell),
      .plan_tag      (plan_tag),
      .run           (state == PlanRun),
      .stop          (drop),
      .cell_cfg      (cell_cfg),
      .set_sum       (set_sum),
      .row_req_valid (row_req_valid),
      .row_req_ready (row_req_ready),
      .row_req       (row_req),
      .row_rsp_valid (row_rsp_valid),
      .row_rsp       (row_rsp),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc          (desc),
      .set_started   (set_started),
      .started_set   (started_set),
      .plan_sets     (plan_sets),
      .plan_user_sets(plan_user_sets),
      .busy          (setup_busy),
      .ctx           (ctx)
  );

  cal_budget_pending #(
      .Cfg       (Cfg),
      .RoomMargin(RoomMargin)
  ) u_pending (
      .clk         (clk),
      .rst_n       (rst_n),
      .entry_valid (entry_valid),
      .entry       (entry),
      .admit       (admit),
      .end_write   (end_write),
      .end_tag     (plan_tag),
      .end_space   (end_space),
      .replay_start(replay_start),
      .replay_done (replay_done),
      .undo_valid  (undo_valid),
      .undo_ready  (undo_ready),
      .undo        (undo),
      .pend_valid  (pend_valid),
      .pend_ready  (pend_ready),
      .pend        (pend),
      .room        (room),
      .empty       (pending_empty)
  );

  assign idle = state == PlanIdle && pending_empty && !plan_start && !plan_sum_valid
      && drain_count == '0 && !setup_busy;

  // A context is never reused before the emitter frees it, so the free pulse needs no state here.
  // It may also arrive while our clock is stopped.
  logic unused_ctx_free;
  assign unused_ctx_free = ctx_free_valid ^ (^ctx_free_tag);

`ifndef SYNTHESIS
  // Set ends come back in the order the sets were started
  logic [SetW-1:0] started_order[NumSets];
  int started_count;
  int ended_count;
  int summaries;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_count <= 0;
      ended_count <= 0;
      summaries <= 0;
    end else begin
      if (accept) begin
        started_count <= 0;
        ended_count <= 0;
        summaries <= 0;
      end else begin
        if (set_started) begin
          started_order[started_count] <= started_set;
          started_count <= started_count + 1;
        end
        if (set_end_valid) begin
          ended_count <= ended_count + 1;
        end
        if (plan_sum_valid) begin
          summaries <= summaries + 1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   set_end_valid |-> ended_count < started_count
                   && set_end.set == started_order[ended_count] && set_end.tag == plan_tag);
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid |-> state == PlanRun && entry.tag == plan_tag && !entry.plan_end);

  // Plans start only on a drained engine, and the tracker is idle at plan start
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !setup_busy && drain_count == '0);
  assert property (@(posedge clk) disable iff (!rst_n) plan_valid && !plan_ready |=> plan_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   undo_valid |-> state == PlanReplay && sets_ended == sets_started);

  // Drops form a suffix: after the first overflow every later user-specific set overflows too
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop && user_end |-> set_end.overflow && !admit);
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop && state != PlanIdle && !accept |=> drop);
  assert property (@(posedge clk) disable iff (!rst_n)
                   set_end_valid && set_end.common |-> kept_user_sets == '0 && !drop);
  assert property (@(posedge clk) disable iff (!rst_n)
                   common_overflow && user_end |-> set_end.overflow);

  // One summary per plan, and kept totals within the limits unless the common sets overflowed
  assert property (@(posedge clk) disable iff (!rst_n) plan_sum_valid |-> summaries == 0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   plan_sum_valid && !plan_sum.common_overflow |->
                   plan_sum.kept_cands <= CandCntW'(limits.cand_limit)
                   && plan_sum.kept_cces <= limits.cce_limit);
  assert property (@(posedge clk) disable iff (!rst_n)
                   plan_sum_valid |-> kept_user_sets <= plan_user_sets);
`endif

endmodule
