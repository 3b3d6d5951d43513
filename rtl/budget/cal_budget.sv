// Budget and drop engine
//
// We run one plan at a time and, inside it, one carrier at a time. The part blocks order the
// parts and send their descriptors, and the tracker's set ends come back here in order, where each
// one admits its part or starts the drop of the rest of the carrier. A drop stops the carrier's new
// parts, waits for the set ends of the parts already sent, replays the trial entries to the tracker
// as undos and rewinds the pending list. Each carrier ends with its summary, and the plan with a
// plan-end entry.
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
    output logic                                                                carrier_start,
    output cal_pkg::carrier_start_t                                             carrier_info,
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
    CarrierPick,
    CarrierLoad,
    CarrierRun,
    CarrierReplay,
    PlanEnd
  } plan_state_e;

  plan_state_e state;
  logic [CellW-1:0] plan_cell;
  logic [TagW-1:0] plan_tag;
  logic [FrameW-1:0] plan_frame;
  logic [SlotW-1:0] plan_slot;
  logic [MaxCells-1:0] carriers_done;
  logic [CellW-1:0] run_carrier;
  logic drop;
  logic common_overflow;
  logic [CandCntW-1:0] kept_cands;
  logic [CceCntW-1:0] kept_cces;
  logic [SetW-1:0] kept_user_parts;
  logic [SetW-1:0] carrier_parts;
  logic [SetW-1:0] carrier_user_parts;
  logic [SetW-1:0] parts_started;
  logic [SetW-1:0] parts_ended;
  logic [DrainW-1:0] drain_count;

  // Part block and pending list hooks
  logic accept;
  logic parts_busy;
  logic set_started;
  logic [SetW-1:0] started_set;
  logic [MaxCells-1:0] plan_carriers;
  logic [SetW-1:0] part_count;
  logic [SetW-1:0] user_part_count;
  logic parts_held;
  logic admit;
  logic end_write;
  logic end_space;
  logic replay_start;
  logic replay_done;
  logic pending_empty;

  assign plan_ready = state == PlanIdle && drain_count == '0;
  assign accept = plan_valid && plan_ready;
  assign planning_idle = state == PlanIdle;

  // Carrier order: the plan cell's own carrier first, then the scheduled carriers by index
  logic [MaxCells-1:0] carriers_left;
  logic [CellW-1:0] next_carrier;

  assign carriers_left = plan_carriers & ~carriers_done;
  assign next_carrier = carriers_left[plan_cell] ? plan_cell
      : CellW'(cal_bits_pkg::lowest_index(cal_bits_pkg::scan_t'(carriers_left)));

  // Decisions. A carrier is decided when every part it started has its set end and, without a
  // drop, every part has started. Parts of a dropped carrier still in the part buffers are
  // discarded before the next carrier starts.
  logic user_end;
  logic carrier_next;
  logic carrier_decided;

  assign user_end = set_end_valid && !set_end.common;
  assign admit = user_end && !drop && !set_end.overflow;
  assign carrier_next = state == CarrierPick && carriers_left != '0 && drain_count == '0
      && !parts_held;
  assign carrier_decided = state == CarrierRun && parts_ended == parts_started
      && (drop || parts_started == carrier_parts);
  assign replay_start = carrier_decided && drop;
  assign end_write = state == PlanEnd && !parts_busy && end_space;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PlanIdle;
      plan_cell <= '0;
      plan_tag <= '0;
      carriers_done <= '0;
      run_carrier <= '0;
      plan_start <= 1'b0;
      carrier_start <= 1'b0;
      drop <= 1'b0;
      common_overflow <= 1'b0;
      kept_cands <= '0;
      kept_cces <= '0;
      kept_user_parts <= '0;
      carrier_parts <= '0;
      carrier_user_parts <= '0;
      parts_started <= '0;
      parts_ended <= '0;
      // Starting drained keeps plan_ready low in reset and for a few cycles after it
      drain_count <= DrainW'(TrackerDrain);
    end else begin
      plan_start <= accept;
      carrier_start <= carrier_next;

      case (state)
        PlanIdle: begin
          if (accept) begin
            state <= PlanOrder;
          end
        end
        PlanOrder: state <= CarrierPick;
        CarrierPick: begin
          if (carriers_left == '0) begin
            state <= PlanEnd;
          end else if (carrier_next) begin
            state <= CarrierLoad;
            run_carrier <= next_carrier;
            carriers_done[next_carrier] <= 1'b1;
          end
        end
        CarrierLoad: begin
          state <= CarrierRun;
          carrier_parts <= part_count;
          carrier_user_parts <= user_part_count;
        end
        CarrierRun: begin
          if (carrier_decided) begin
            state <= drop ? CarrierReplay : CarrierPick;
          end
        end
        CarrierReplay: begin
          if (replay_done) begin
            state <= CarrierPick;
          end
        end
        PlanEnd: begin
          if (end_write) begin
            state <= PlanIdle;
          end
        end
        default: state <= PlanIdle;
      endcase

      // The last carrier's drop must not reach the next plan's prefetch
      if (accept) begin
        plan_cell <= plan.cell_index;
        plan_tag <= plan.tag;
        carriers_done <= '0;
        drop <= 1'b0;
      end

      // Cleared with the switch of run_carrier, so the part blocks never see the old drop on the
      // new carrier
      if (carrier_next) begin
        drop <= 1'b0;
        common_overflow <= 1'b0;
        kept_cands <= '0;
        kept_cces <= '0;
        kept_user_parts <= '0;
        parts_started <= '0;
        parts_ended <= '0;
      end else begin
        if (set_started) begin
          parts_started <= parts_started + 1'b1;
        end
        if (set_end_valid) begin
          parts_ended <= parts_ended + 1'b1;
        end
        if (set_end_valid && set_end.common) begin
          kept_cands <= set_end.cand_total;
          kept_cces <= set_end.cce_total;
          common_overflow <= set_end.overflow;
        end
        if (admit) begin
          kept_cands <= set_end.cand_total;
          kept_cces <= set_end.cce_total;
          kept_user_parts <= kept_user_parts + 1'b1;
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

  always_ff @(posedge clk) begin
    if (accept) begin
      plan_frame <= plan.frame;
      plan_slot <= plan.slot;
    end
  end

  assign carrier_info.cell_index = plan_cell;
  assign carrier_info.carrier = run_carrier;

  // Carrier summary, sent when the carrier is decided and before its rollback
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_sum_valid <= 1'b0;
    end else begin
      plan_sum_valid <= carrier_decided;
    end
  end

  always_ff @(posedge clk) begin
    if (carrier_decided) begin
      plan_sum.cell_index <= plan_cell;
      plan_sum.carrier <= run_carrier;
      plan_sum.frame <= plan_frame;
      plan_sum.slot <= plan_slot;
      plan_sum.kept_cands <= kept_cands;
      plan_sum.kept_cces <= kept_cces;
      plan_sum.dropped_sets <= carrier_user_parts - kept_user_parts;
      plan_sum.common_overflow <= common_overflow;
    end
  end

  // Part order, row reads and descriptors
  logic order_busy;
  logic fetch_busy;
  logic emit_busy;
  logic fetch_idle;
  logic next_valid;
  logic next_take;
  logic [SetW-1:0] next_set;
  logic [CellW-1:0] fetch_carrier;
  logic [NumSets-1:0] run_parts;
  logic lookup;
  part_lookup_t part_lookup;
  logic head_ready;
  logic head_done;
  part_head_t part_head;

  assign parts_busy = order_busy || fetch_busy || emit_busy;

  cal_budget_order #(
      .Cfg(Cfg)
  ) u_order (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (accept),
      .carrier_mask   (plan.carrier_mask),
      .plan_cell      (plan_cell),
      .run_carrier    (run_carrier),
      .stop           (drop),
      .cell_cfg       (cell_cfg),
      .set_sum        (set_sum),
      .fetch_idle     (fetch_idle),
      .next_valid     (next_valid),
      .next_take      (next_take),
      .next_set       (next_set),
      .next_carrier   (fetch_carrier),
      .plan_carriers  (plan_carriers),
      .run_parts      (run_parts),
      .part_count     (part_count),
      .user_part_count(user_part_count),
      .busy           (order_busy)
  );

  cal_budget_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (accept),
      .plan_cell    (plan_cell),
      .run_carrier  (run_carrier),
      .cell_cfg     (cell_cfg),
      .set_sum      (set_sum),
      .fetch_idle   (fetch_idle),
      .next_valid   (next_valid),
      .next_take    (next_take),
      .next_set     (next_set),
      .next_carrier (fetch_carrier),
      .row_req_valid(row_req_valid),
      .row_req_ready(row_req_ready),
      .row_req      (row_req),
      .row_rsp_valid(row_rsp_valid),
      .row_rsp      (row_rsp),
      .lookup       (lookup),
      .part_lookup  (part_lookup),
      .head_ready   (head_ready),
      .head_done    (head_done),
      .part_head    (part_head),
      .held         (parts_held),
      .busy         (fetch_busy)
  );

  cal_budget_emit u_emit (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept),
      .plan       (plan),
      .plan_cell  (plan_cell),
      .plan_tag   (plan_tag),
      .run        (state == CarrierRun),
      .run_carrier(run_carrier),
      .stop       (drop),
      .cell_cfg   (cell_cfg),
      .lookup     (lookup),
      .part_lookup(part_lookup),
      .head_ready (head_ready),
      .head_done  (head_done),
      .part_head  (part_head),
      .desc_valid (desc_valid),
      .desc_ready (desc_ready),
      .desc       (desc),
      .set_started(set_started),
      .started_set(started_set),
      .busy       (emit_busy),
      .ctx        (ctx)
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
      && drain_count == '0 && !parts_busy;

  // A context is never reused before the emitter frees it, so the free pulse needs no state here.
  // It may also arrive while our clock is stopped.
  logic unused_ctx_free;
  assign unused_ctx_free = ctx_free_valid ^ (^ctx_free_tag);

`ifndef SYNTHESIS
  // Set ends come back in the order the parts of the carrier were started
  logic [SetW-1:0] started_order[NumSets];
  int started_count;
  int ended_count;
  logic [MaxCells-1:0] summarized;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_count <= 0;
      ended_count <= 0;
      summarized <= '0;
    end else begin
      if (accept) begin
        summarized <= '0;
      end else if (plan_sum_valid) begin
        summarized[plan_sum.carrier] <= 1'b1;
      end
      if (carrier_start) begin
        started_count <= 0;
        ended_count <= 0;
      end else begin
        if (set_started) begin
          started_order[started_count] <= started_set;
          started_count <= started_count + 1;
        end
        if (set_end_valid) begin
          ended_count <= ended_count + 1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   set_end_valid |-> ended_count < started_count
                   && set_end.set == started_order[ended_count] && set_end.tag == plan_tag);
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid |-> state == CarrierRun && entry.tag == plan_tag && !entry.plan_end);
  assert property (@(posedge clk) disable iff (!rst_n)
                   set_started |-> state == CarrierRun && !drop && run_parts[started_set]);

  // Plans start only on a drained engine, and undos only once the carrier has drained
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !parts_busy && drain_count == '0);
  assert property (@(posedge clk) disable iff (!rst_n) plan_valid && !plan_ready |=> plan_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   undo_valid |-> state == CarrierReplay && parts_ended == parts_started);

  // Drops form a suffix within a carrier
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop && user_end |-> set_end.overflow && !admit);
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop && !carrier_next && !accept |=> drop);
  assert property (@(posedge clk) disable iff (!rst_n)
                   set_end_valid && set_end.common |-> kept_user_parts == '0 && !drop
                   && run_carrier == plan_cell);
  assert property (@(posedge clk) disable iff (!rst_n)
                   common_overflow && user_end |-> set_end.overflow);

  // One summary per carrier, and kept totals within the carrier's limits unless the common parts
  // overflowed
  assert property (@(posedge clk) disable iff (!rst_n)
                   plan_sum_valid |-> !summarized[plan_sum.carrier]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   plan_sum_valid && !plan_sum.common_overflow |->
                   plan_sum.kept_cands <= CandCntW'(cell_cfg[plan_sum.carrier].cand_limit)
                   && plan_sum.kept_cces <= cell_cfg[plan_sum.carrier].cce_limit);
  assert property (@(posedge clk) disable iff (!rst_n)
                   plan_sum_valid && plan_sum.carrier != plan_sum.cell_index
                   |-> !plan_sum.common_overflow);
  assert property (@(posedge clk) disable iff (!rst_n)
                   carrier_decided |-> kept_user_parts <= carrier_user_parts);
  assert property (@(posedge clk) disable iff (!rst_n)
                   end_write |-> summarized == plan_carriers);

  // Test plan cover points
  int plans_open;
  logic own_kept_all;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plans_open <= 0;
      own_kept_all <= 1'b0;
    end else begin
      plans_open <= plans_open + (accept ? 1 : 0) - (pend_valid && pend_ready && pend.plan_end ? 1 : 0);
      if (accept) begin
        own_kept_all <= 1'b0;
      end else if (plan_sum_valid && plan_sum.carrier == plan_sum.cell_index) begin
        own_kept_all <= plan_sum.dropped_sets == '0;
      end
    end
  end

  cov_rollback_replay: cover property (@(posedge clk) disable iff (!rst_n)
      undo_valid && undo_ready);
  cov_common_overflow: cover property (@(posedge clk) disable iff (!rst_n)
      set_end_valid && set_end.common && set_end.overflow);
  cov_context_wait: cover property (@(posedge clk) disable iff (!rst_n)
      planning_idle && plans_open == NumContexts);
  cov_carrier_wait_rollback: cover property (@(posedge clk) disable iff (!rst_n)
      state == CarrierReplay && carriers_left != '0);
  cov_scheduled_drop_own_kept: cover property (@(posedge clk) disable iff (!rst_n)
      plan_sum_valid && plan_sum.carrier != plan_sum.cell_index && plan_sum.dropped_sets != '0
      && own_kept_all);
`endif

endmodule
