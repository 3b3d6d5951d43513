// Occasion calendar
//
// Ticks are checked, stamped and queued, and each waits at the head of the queue until the feedback
// unit has written back its group and skip snapshot. We then apply a pending commit of the cell,
// read the rows of the sets that could join the plan back to back, test each set on the serial
// modulo unit and build the per-carrier masks. A tick with any mask bit set moves to the issue
// stage, which sends its Y requests and plan request while we evaluate the next tick.
module cal_calendar #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship
) (
    input logic clk,
    input logic rst_n,
    input logic tick_valid,
    input cal_pkg::tick_t tick,
    input logic init_done,
    input cal_pkg::cell_cfg_t [cal_pkg::MaxCells-1:0] cell_cfg,
    input cal_pkg::set_sum_t [cal_pkg::MaxCells-1:0][cal_pkg::NumSets-1:0] set_sum,
    input logic [cal_pkg::MaxCells-1:0] cell_active,
    input logic [cal_pkg::MaxCells-1:0] commit_pending,
    output logic row_req_valid,
    input logic row_req_ready,
    output cal_pkg::row_req_t row_req,
    input logic row_rsp_valid,
    input cal_pkg::row_rsp_t row_rsp,
    output logic swap_req_valid,
    input logic swap_req_ready,
    output cal_pkg::swap_req_t swap_req,
    input logic swap_rsp_valid,
    input cal_pkg::swap_rsp_t swap_rsp,
    input logic planning_idle,
    input logic y_idle,
    output logic plan_valid,
    input logic plan_ready,
    output cal_pkg::plan_req_t plan,
    output logic y_valid,
    input logic y_ready,
    output cal_pkg::y_req_t y_req,
    input logic ctx_free_valid,
    input logic snap_valid,
    input logic [cal_pkg::QueueIdxW-1:0] snap_index,
    input cal_pkg::cell_state_t snap_state,
    output cal_pkg::cal_event_t event_out,
    output logic [cal_pkg::StampW-1:0] now,
    output logic feedback_wake_pending
);

  import cal_pkg::*;
  import cal_bits_pkg::*;

  localparam int unsigned SlotCountW = FrameW + SlotW;
  localparam int unsigned FrameSlotsW = FrameW + 4;

  typedef struct packed {
    logic [FrameW-1:0]   frame;
    logic [SlotW-1:0]    slot;
    logic [1:0]          numerology;
    logic [StampW-1:0]   arrival;
    logic [MaxCells-1:0] active;
  } queued_tick_t;

  typedef struct packed {
    logic [SetW-1:0]    set;
    logic [PeriodW-1:0] periodicity;
    logic [PeriodW-1:0] offset;
    logic [PeriodW-1:0] duration;
    logic               symbols_present;
  } set_timing_t;

  typedef enum logic [2:0] {
    EvalIdle,
    EvalSwapWait,
    EvalSwapReq,
    EvalSwapRsp,
    EvalSetup,
    EvalFrame,
    EvalRun,
    EvalMask
  } eval_state_e;

  // Cycle stamp
  //
  // The stamp only has to advance while a tick or a plan is in flight, because arrival and completion
  // stamps are both taken then. It keeps counting for a few cycles after the last plan is released,
  // so that the feedback unit, which samples it two to four cycles after completion, still sees it
  // move, and it stops in quiet slots to save the toggling of a free-running counter.
  localparam int unsigned LingerW = 4;

  logic               stamp_busy;
  logic               queue_occupied;
  logic               tags_in_use;
  logic [LingerW-1:0] linger_q;
  logic [ StampW-1:0] now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linger_q <= '0;
    end else if (stamp_busy) begin
      linger_q <= '1;
    end else if (linger_q != '0) begin
      linger_q <= linger_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else if (stamp_busy || linger_q != '0) begin
      now_q <= now_q + 1'b1;
    end
  end

  assign now = now_q;

  // Tick capture
  //
  // The tick and everything its checks read are registered in the port cycle, and the checks run on
  // these flops one cycle later. The tick and error events to the feedback unit come straight from
  // the checks, so they still reach it one cycle after the port cycle, where the results of that
  // cycle wait for them.
  logic tick_valid_q;
  logic tick_init_q;
  tick_t tick_in_q;
  logic [StampW-1:0] tick_arrival_q;
  logic [MaxCells-1:0] tick_active_q;
  logic [MaxCells-1:0] tick_configured_q;
  logic [MaxCells-1:0][1:0] tick_numerology_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_valid_q <= 1'b0;
      tick_init_q  <= 1'b0;
    end else begin
      tick_valid_q <= tick_valid;
      tick_init_q  <= init_done;
    end
  end

  always_ff @(posedge clk) begin
    if (tick_valid) begin
      tick_in_q      <= tick;
      tick_arrival_q <= now_q;
      tick_active_q  <= cell_active;
      for (int c = 0; c < MaxCells; c++) begin
        tick_configured_q[c] <= cell_cfg[c].configured;
        tick_numerology_q[c] <= cell_cfg[c].numerology;
      end
    end
  end

  // Tick checks
  logic tick_cell_ok;
  logic tick_numerology_ok;
  logic tick_slot_ok;
  logic tick_accept;
  logic tick_drop;
  logic queue_full;
  logic [QueueIdxW-1:0] queue_push_index;
  queued_tick_t push_entry;

  assign tick_cell_ok = {1'b0, tick_in_q.cell_index} < (CellW + 1)'(Cfg.NumCells);
  assign tick_numerology_ok = !tick_in_q.numerology[NumerW-1]
      && (!tick_configured_q[tick_in_q.cell_index]
          || tick_numerology_q[tick_in_q.cell_index] == tick_in_q.numerology[1:0]);
  assign tick_slot_ok = tick_in_q.slot < slots_per_frame(tick_in_q.numerology[1:0]);
  assign tick_accept = tick_valid_q && tick_init_q && tick_cell_ok && tick_numerology_ok
      && tick_slot_ok && !queue_full;
  assign tick_drop = tick_valid_q && !tick_accept;

  assign push_entry.frame = tick_in_q.frame;
  assign push_entry.slot = tick_in_q.slot;
  assign push_entry.numerology = tick_in_q.numerology[1:0];
  assign push_entry.arrival = tick_arrival_q;
  assign push_entry.active = tick_active_q;

  // A falling commit_pending ends the commit that queued ticks may carry
  logic [MaxCells-1:0] commit_pending_q;
  logic [MaxCells-1:0] commit_ended;
  logic tick_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= '0;
    end else begin
      commit_pending_q <= commit_pending;
    end
  end

  assign commit_ended = commit_pending_q & ~commit_pending;

  // The commit flag is sampled in the port cycle. One that ends in the check cycle is dropped here,
  // because the queue lets a push win over the end of a commit.
  assign tick_commit = commit_pending_q[tick_in_q.cell_index]
      && commit_pending[tick_in_q.cell_index];

  // Tick queue
  logic head_valid;
  logic [CellW-1:0] head_cell;
  logic head_commit;
  queued_tick_t head_entry;
  cell_state_t head_state;
  logic queue_pop;

  cal_tick_queue #(
      .entry_t(queued_tick_t),
      .Depth  (TickQueueDepth)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (tick_accept),
      .push_cell   (tick_in_q.cell_index),
      .push_commit (tick_commit),
      .push_entry  (push_entry),
      .push_index  (queue_push_index),
      .full        (queue_full),
      .occupied    (queue_occupied),
      .snap_valid  (snap_valid),
      .snap_index  (snap_index),
      .snap_state  (snap_state),
      .commit_ended(commit_ended),
      .head_valid  (head_valid),
      .head_cell   (head_cell),
      .head_commit (head_commit),
      .head_entry  (head_entry),
      .head_state  (head_state),
      .pop         (queue_pop)
  );

  // Evaluator state
  eval_state_e state_q;
  logic [CellW-1:0] cell_q;
  queued_tick_t tick_q;
  cell_state_t cell_state_q;
  logic [MaxCells-1:0][NumSets-1:0] candidate_q;
  logic [NumSets-1:0] to_request_q;
  logic [   SetW-1:0] request_set;
  logic [NumSets-1:0] to_finish_q;
  logic [NumSets-1:0] on_time_q;
  logic [FrameSlotsW-1:0] frame_slots_q;
  logic [SlotCountW-1:0] slot_count_q;
  logic swap_valid_q;
  logic issue_idle_q;

  // Issue stage handshakes
  logic issue_load_valid;
  logic issue_load_ready;
  logic issue_busy;
  logic plan_sent;
  logic [NumCoresets-1:0] coresets_used;
  logic [MaxCells-1:0][NumSets-1:0] plan_mask;

  // Sets worth a row read
  set_sum_t [NumSets-1:0] own_sum;
  logic plannable;
  logic [MaxCells-1:0][NumSets-1:0] candidate;
  logic [NumSets-1:0] to_read;

  assign own_sum = set_sum[cell_q];
  assign plannable = cell_cfg[cell_q].configured && tick_q.active[cell_q]
      && !cell_cfg[cell_q].scheduled;

  always_comb begin
    candidate = '0;
    for (int d = 0; d < Cfg.NumCells; d++) begin
      for (int k = 0; k < NumSets; k++) begin
        if (CellW'(d) == cell_q) begin
          candidate[d][k] = plannable && own_sum[k].enable
              && own_sum[k].group_mask[cell_state_q.group1[d]]
              && (own_sum[k].common || !cell_state_q.skipping[d]);
        end else if (Cfg.CrossCarrier) begin
          candidate[d][k] = plannable && own_sum[k].enable && !own_sum[k].common
              && cell_cfg[d].configured && cell_cfg[d].scheduled
              && cell_cfg[d].sched_cell == cell_q
              && tick_q.active[d] && !cell_state_q.skipping[d]
              && set_sum[d][k].enable && set_sum[d][k].group_mask[cell_state_q.group1[d]];
        end
      end
    end
  end

  always_comb begin
    to_read = '0;
    for (int d = 0; d < MaxCells; d++) begin
      to_read |= candidate[d];
    end
  end

  // Swap
  logic swap_clear;
  logic swap_done;

  assign swap_clear = planning_idle && y_idle && !issue_busy && issue_idle_q;
  assign swap_done = swap_rsp_valid
      && (state_q == EvalSwapRsp || (state_q == EvalSwapReq && swap_req_ready));
  assign swap_req_valid = swap_valid_q;
  assign swap_req.cell_index = cell_q;

  // Row reads, back to back
  logic row_valid_q;
  logic [SetW-1:0] row_set_q;
  logic row_handshake;
  logic row_advance;

  assign row_handshake = row_valid_q && row_req_ready;
  assign row_advance = (state_q == EvalFrame) || row_handshake;
  assign row_req_valid = row_valid_q;
  assign row_req.cell_index = cell_q;
  assign row_req.row = FirstSetRow + RowIdxW'(row_set_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else if (row_advance) begin
      row_valid_q <= (to_request_q != '0);
    end
  end

  assign request_set = SetW'(lowest_index(scan_t'(to_request_q)));

  always_ff @(posedge clk) begin
    if (row_advance && to_request_q != '0) begin
      row_set_q <= request_set;
    end
  end

  // Responses come back a fixed latency after the handshake
  logic [RowReadLatency-1:0] rsp_due_q;
  logic [RowReadLatency-1:0][SetW-1:0] rsp_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_due_q <= '0;
    end else begin
      rsp_due_q <= {rsp_due_q[RowReadLatency-2:0], row_handshake};
    end
  end

  always_ff @(posedge clk) begin
    if (row_handshake) begin
      rsp_set_q[0] <= row_set_q;
    end
    for (int stage = 1; stage < RowReadLatency; stage++) begin
      if (rsp_due_q[stage-1]) begin
        rsp_set_q[stage] <= rsp_set_q[stage-1];
      end
    end
  end

  // Row timing fields, queued for the modulo unit
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the timing fields of a set row matter here
  set_row_t row_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  set_timing_t row_timing;
  logic rows_in_ready;
  logic rows_valid;
  logic rows_ready;
  logic rows_empty;
  set_timing_t rows_head;

  assign row_fields = set_row_t'(row_rsp);
  assign row_timing.set = rsp_set_q[RowReadLatency-1];
  assign row_timing.periodicity = row_fields.periodicity;
  assign row_timing.offset = row_fields.offset;
  assign row_timing.duration = row_fields.duration;
  assign row_timing.symbols_present = (row_fields.symbols != '0);

  cal_fifo #(
      .data_t(set_timing_t),
      .Depth (NumSets)
  ) u_rows (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_due_q[RowReadLatency-1]),
      .in_ready (rows_in_ready),
      .in_data  (row_timing),
      .out_valid(rows_valid),
      .out_ready(rows_ready),
      .out_data (rows_head),
      .empty    (rows_empty)
  );

  // Occasion test
  logic result_valid;
  logic [SetW-1:0] result_set;
  logic result_on_time;
  logic [NumSets-1:0] finish_after;
  logic last_result;

  cal_occasion_eval #(
      .SlotCountW(SlotCountW)
  ) u_occasion (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (rows_valid),
      .in_ready       (rows_ready),
      .slot_count     (slot_count_q),
      .in_set         (rows_head.set),
      .periodicity    (rows_head.periodicity),
      .offset         (rows_head.offset),
      .duration       (rows_head.duration),
      .symbols_present(rows_head.symbols_present),
      .out_valid      (result_valid),
      .out_set        (result_set),
      .out_on_time    (result_on_time)
  );

  always_comb begin
    finish_after = to_finish_q;
    finish_after[result_set] = 1'b0;
  end

  assign last_result = result_valid && (finish_after == '0);

  // Plan masks
  logic [NumSets-1:0] set_planned;

  always_comb begin
    set_planned = '0;
    for (int d = 0; d < MaxCells; d++) begin
      plan_mask[d] = candidate_q[d] & on_time_q;
      set_planned |= plan_mask[d];
    end
  end

  always_comb begin
    coresets_used = '0;
    for (int k = 0; k < NumSets; k++) begin
      if (set_planned[k] && !own_sum[k].common) begin
        coresets_used[own_sum[k].coreset] = 1'b1;
      end
    end
  end

  assign issue_load_valid = (state_q == EvalMask) && (set_planned != '0);
  assign queue_pop = (state_q == EvalIdle) && head_valid;

  // Evaluator sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= EvalIdle;
      swap_valid_q <= 1'b0;
      issue_idle_q <= 1'b1;
    end else begin
      issue_idle_q <= !issue_busy;
      unique case (state_q)
        EvalIdle: begin
          if (head_valid) begin
            if (head_commit && commit_pending[head_cell]) begin
              state_q <= EvalSwapWait;
            end else begin
              state_q <= EvalSetup;
            end
          end
        end
        EvalSwapWait: begin
          if (!commit_pending[cell_q]) begin
            state_q <= EvalSetup;
          end else if (swap_clear) begin
            swap_valid_q <= 1'b1;
            state_q      <= EvalSwapReq;
          end
        end
        EvalSwapReq: begin
          if (swap_req_ready) begin
            swap_valid_q <= 1'b0;
            state_q      <= swap_rsp_valid ? EvalSetup : EvalSwapRsp;
          end
        end
        EvalSwapRsp: begin
          if (swap_rsp_valid) begin
            state_q <= EvalSetup;
          end
        end
        EvalSetup: begin
          state_q <= (to_read != '0) ? EvalFrame : EvalIdle;
        end
        EvalFrame: begin
          state_q <= EvalRun;
        end
        EvalRun: begin
          if (last_result) begin
            state_q <= EvalMask;
          end
        end
        EvalMask: begin
          if (set_planned == '0 || issue_load_ready) begin
            state_q <= EvalIdle;
          end
        end
        default: state_q <= EvalIdle;
      endcase
    end
  end

  // Per-tick bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_request_q <= '0;
      to_finish_q  <= '0;
      on_time_q    <= '0;
    end else begin
      if (state_q == EvalSetup) begin
        to_request_q <= to_read;
        to_finish_q  <= to_read;
        on_time_q    <= '0;
      end else begin
        if (row_advance && to_request_q != '0) begin
          to_request_q[request_set] <= 1'b0;
        end
        if (result_valid) begin
          to_finish_q <= finish_after;
          on_time_q[result_set] <= result_on_time;
        end
      end
    end
  end

  // Tick payload, loaded once per stage
  //
  // The masks and the frame product load in EvalFrame rather than EvalSetup, so that their load
  // enable is a state decode and not the wide any-set test. The slot count follows a cycle later,
  // still ahead of the first row, which cannot reach the modulo unit before the fourth cycle after
  // EvalFrame.
  logic slot_count_load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_load_q <= 1'b0;
    end else begin
      slot_count_load_q <= (state_q == EvalFrame);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      cell_q       <= head_cell;
      tick_q       <= head_entry;
      cell_state_q <= head_state;
    end
    if (state_q == EvalFrame) begin
      candidate_q   <= candidate;
      frame_slots_q <= (FrameSlotsW'(tick_q.frame) << 3) + (FrameSlotsW'(tick_q.frame) << 1);
    end
    if (slot_count_load_q) begin
      slot_count_q <= (SlotCountW'(frame_slots_q) << tick_q.numerology) + SlotCountW'(tick_q.slot);
    end
  end

  // Issue stage
  cal_plan_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .load_valid    (issue_load_valid),
      .load_ready    (issue_load_ready),
      .load_cell     (cell_q),
      .load_frame    (tick_q.frame),
      .load_slot     (tick_q.slot),
      .load_arrival  (tick_q.arrival),
      .load_mask     (plan_mask),
      .load_coresets (coresets_used),
      .flush_valid   (swap_done && swap_rsp.ok),
      .flush_cell    (cell_q),
      .y_valid       (y_valid),
      .y_ready       (y_ready),
      .y_req         (y_req),
      .plan_valid    (plan_valid),
      .plan_ready    (plan_ready),
      .plan          (plan),
      .ctx_free_valid(ctx_free_valid),
      .plan_sent     (plan_sent),
      .busy          (issue_busy),
      .tags_in_use   (tags_in_use)
  );

  // Events to the feedback unit
  //
  // A popped tick is decided when the evaluator leaves it, with or without a plan. The feedback
  // unit follows every tick from acceptance to its decision, and every plan on to its completion.
  logic decide_now;
  logic decided_q;
  logic decided_plan_q;

  assign decide_now = (state_q == EvalSetup && to_read == '0)
      || (state_q == EvalMask && (set_planned == '0 || issue_load_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q      <= 1'b0;
      decided_plan_q <= 1'b0;
    end else begin
      decided_q      <= decide_now;
      decided_plan_q <= issue_load_valid && issue_load_ready;
    end
  end

  assign event_out.tick = tick_accept;
  assign event_out.tick_cell = tick_in_q.cell_index;
  assign event_out.tick_slot_index = queue_push_index;
  assign event_out.tick_commit = tick_commit;
  assign event_out.tick_error = tick_drop;
  assign event_out.decided = decided_q;
  assign event_out.decided_plan = decided_plan_q;
  assign event_out.plan = plan_sent;
  assign event_out.plan_cell = plan.cell_index;

  // A plan event can follow only while the issue stage holds a plan, and a decision event a cycle
  // after the evaluator leaves its tick
  assign feedback_wake_pending = issue_busy || decide_now;

  // Stamp activity
  assign stamp_busy = tick_valid || tick_valid_q || queue_occupied || (state_q != EvalIdle) || issue_busy
      || tags_in_use;

`ifndef SYNTHESIS
  logic row_stall;
  logic swap_stall;

  assign row_stall  = row_req_valid && !row_req_ready;
  assign swap_stall = swap_req_valid && !swap_req_ready;

  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) row_stall |=> row_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n) row_stall |=> $stable(row_req));
  assert property (@(posedge clk) disable iff (!rst_n) swap_stall |=> swap_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n) swap_stall |=> $stable(swap_req));
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_rsp_valid == rsp_due_q[RowReadLatency-1]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_due_q[RowReadLatency-1] |-> rows_in_ready);

  // Swaps
  assert property (@(posedge clk) disable iff (!rst_n)
                   swap_req_valid |-> planning_idle && y_idle && !issue_busy);
  assert property (@(posedge clk) disable iff (!rst_n)
                   swap_rsp_valid |-> swap_done && swap_rsp.cell_index == cell_q);

  // Evaluator
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == EvalSetup |-> rows_empty && !result_valid && rsp_due_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid |-> state_q == EvalRun && to_finish_q[result_set]);
  assert property (@(posedge clk) disable iff (!rst_n) row_req_valid |-> state_q == EvalRun);
  assert property (@(posedge clk) disable iff (!rst_n) !(tick_accept && tick_drop));
  assert property (@(posedge clk) disable iff (!rst_n) issue_load_valid |-> plan_mask != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   rows_valid |-> state_q == EvalRun && !slot_count_load_q);

  // Test plan
  cov_tick_queue_full: cover property (@(posedge clk) disable iff (!rst_n)
      tick_valid_q && tick_init_q && queue_full);
  cov_commit_during_planning: cover property (@(posedge clk) disable iff (!rst_n)
      |(commit_pending & ~commit_pending_q) && !swap_clear);

  // A plan after a long run of the cell's ticks without one, as after a DRX gap
  logic [MaxCells-1:0][6:0] quiet_ticks;
  logic tick_unplanned;

  assign tick_unplanned = (state_q == EvalSetup && to_read == '0)
      || (state_q == EvalMask && set_planned == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_ticks <= '0;
    end else if (issue_load_valid && issue_load_ready) begin
      quiet_ticks[cell_q] <= '0;
    end else if (tick_unplanned) begin
      quiet_ticks[cell_q] <= quiet_ticks[cell_q] + 7'(quiet_ticks[cell_q] != '1);
    end
  end

  cov_long_gap_tick: cover property (@(posedge clk) disable iff (!rst_n)
      issue_load_valid && issue_load_ready && quiet_ticks[cell_q] >= 7'd64);
`endif

endmodule
