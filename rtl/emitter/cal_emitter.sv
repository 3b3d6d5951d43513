// Job emitter: admitted entries in, decode jobs and CE requests out
//
// One entry sits in the issue stage at a time. It pushes its CE requests into the CE queue, up to
// four a beat, and in the cycle its last beat goes it hands one job to each lane that has room
// and a free id, the lane with fewer outstanding jobs first. Each lane holds its newest job back
// until the plan's next job or its plan-end entry decides tlast, and a plan completes once every
// stream it used has accepted its last beat, independently of older plans.
module cal_emitter #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship,
    localparam int unsigned NumLanes = Cfg.NumLanes,
    localparam int unsigned JobWidth = Cfg.JobWidth
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          pend_valid,
    output logic                                                          pend_ready,
    input  cal_pkg::entry_t                                               pend,
    input  cal_pkg::ctx_t        [cal_pkg::NumContexts-1:0]               ctx,
    input  logic                 [     cal_pkg::EpochW-1:0]               epoch,
    input  logic                 [     cal_pkg::StampW-1:0]               now,
    output logic                 [            NumLanes-1:0]               job_tvalid,
    input  logic                 [            NumLanes-1:0]               job_tready,
    output logic                 [            NumLanes-1:0][JobWidth-1:0] job_tdata,
    output logic                 [            NumLanes-1:0]               job_tlast,
    output logic                                                          ce_tvalid,
    input  logic                                                          ce_tready,
    output logic                 [                    31:0]               ce_tdata,
    output logic                 [                     3:0]               ce_tkeep,
    output logic                 [                    15:0]               ce_tuser,
    output logic                                                          ce_tlast,
    output logic                                                          ctx_free_valid,
    output logic                 [       cal_pkg::TagW-1:0]               ctx_free_tag,
    input  logic                                                          ret_valid,
    input  cal_pkg::id_ret_t                                              ret,
    output logic                                                          ret_rsp_valid,
    output logic                                                          ret_rsp_outstanding,
    output cal_pkg::emit_event_t                                          emit_event,
    output logic                                                          idle
);

  import cal_pkg::*;

  localparam int unsigned IdsPerLane = Cfg.IdsPerLane;
  localparam int unsigned IdW = $clog2(IdsPerLane);
  localparam int unsigned NumStreams = NumLanes + 1;
  localparam int unsigned CeStream = NumLanes;
  localparam int unsigned CesPerBeat = 4;
  localparam int unsigned DeltaW = 16;
  localparam int unsigned DeltaIdxW = $clog2(DeltaW);
  localparam int unsigned CountW = $clog2(DeltaW + 1);
  localparam int unsigned SeenW = $clog2(NumContexts + 1);

  typedef logic [DeltaW-1:0] delta_t;

  typedef struct packed {
    logic                            last;
    ce_user_t                        user;
    logic [CesPerBeat-1:0]           keep;
    logic [CesPerBeat-1:0][CceW-1:0] data;
  } ce_beat_t;

  typedef struct packed {
    logic [TagW-1:0]       tag;
    logic [PlanSeqW-1:0]   seq;
    logic [NumStreams-1:0] need;
    logic                  complete;
    logic                  reported;
    logic [StampW-1:0]     finish;
  } closed_t;

  // Lowest set bit as a one-hot, through a log-depth prefix OR
  function automatic delta_t lowest_bit(delta_t bits);
    delta_t below;
    below = bits << 1;
    for (int shift = 1; shift < DeltaW; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  function automatic logic [DeltaIdxW-1:0] encode_bit(delta_t onehot);
    logic [DeltaIdxW-1:0] index;
    index = '0;
    for (int i = 0; i < DeltaW; i++) begin
      if (onehot[i]) begin
        index = index | DeltaIdxW'(i);
      end
    end
    return index;
  endfunction

  // Variant-dependent job fields on top of the entry's own
  function automatic job_info_t with_variant(
      job_info_t common, logic [MaxVariants-1:0][DciW-1:0] sizes, logic [MaxVariants-1:0] classes,
      logic [15:0] user_id, logic [15:0] cell_id, logic [RntiW-1:0] rnti, delta_t vid);
    job_info_t            info;
    logic      [DciW-1:0] size;
    logic                 user_scrambling;
    size = '0;
    for (int v = 0; v < MaxVariants; v++) begin
      if (vid[v]) begin
        size = size | sizes[v];
      end
    end
    user_scrambling = |(vid & classes);
    info = common;
    info.dci_size = size;
    info.scrambling_class = user_scrambling;
    info.rnti = user_scrambling ? rnti : '0;
    info.scrambling_id = user_scrambling ? user_id : cell_id;
    return info;
  endfunction

  // Id pools
  logic        [  NumLanes-1:0]               pool_ready;
  logic        [  NumLanes-1:0]               pool_busy;
  logic        [  NumLanes-1:0]               pool_can;
  logic        [  NumLanes-1:0]               pool_checking;
  logic        [  NumLanes-1:0]               pool_exhausted;
  logic        [  NumLanes-1:0][     IdW-1:0] alloc_index;
  logic        [  NumLanes-1:0]               check_valid;
  logic        [  NumLanes-1:0][     IdW-1:0] check_index_q;
  logic        [  NumLanes-1:0]               check_outstanding;
  logic                                       pools_ready;

  // Lanes
  logic        [  NumLanes-1:0]               lane_push;
  logic        [  NumLanes-1:0]               lane_close;
  logic        [  NumLanes-1:0][JobWidth-1:0] lane_data;
  logic        [  NumLanes-1:0]               lane_room;
  logic        [  NumLanes-1:0]               lane_held;
  logic        [  NumLanes-1:0]               lane_empty;
  logic        [  NumLanes-1:0]               lane_hit;
  logic        [  NumLanes-1:0][   CellW-1:0] lane_cell;
  logic        [  NumLanes-1:0]               lane_can;
  job_info_t   [  NumLanes-1:0]               lane_info;

  // Input queue and issue stage
  logic                                       queue_valid;
  logic                                       queue_ready;
  entry_t                                     queue_entry;
  logic                                       queue_empty;
  logic                                       pend_fifo_ready;
  logic                                       ent_valid;
  entry_t                                     ent;
  logic                                       is_entry;
  logic                                       is_end;
  logic                                       stage_free;
  logic                                       entry_done;
  logic                                       end_ok;

  // CE side of the entry
  delta_t      [CesPerBeat-1:0]               cce_pick;
  delta_t                                     cce_left;
  logic        [    CountW-1:0]               cce_count;
  logic                                       ce_pending;
  logic                                       ce_last_beat;
  logic                                       ce_beat_push;
  logic                                       ce_finish;
  logic                                       plan_has_ce;
  ce_beat_t                                   ce_data_beat;
  ce_beat_t                                   ce_end_beat;

  // Job side of the entry
  delta_t      [           1:0]               vid_pick;
  logic                                       vids_load;
  delta_t                                     vids_next;
  delta_t      [           1:0]               pick_next;
  logic        [    CountW-1:0]               vid_count;
  logic        [           2:0]               vid_have;
  logic                                       job_gate;
  logic                                       first_lane;
  logic                                       grant_first;
  logic                                       grant_second;
  logic                                       jobs_finish;
  delta_t                                     vids_left;
  job_info_t                                  job_common;
  job_info_t   [           1:0]               job_base;

  // CE queue
  logic                                       ce_fifo_in_valid;
  logic                                       ce_fifo_in_ready;
  ce_beat_t                                   ce_fifo_in;
  ce_beat_t                                   ce_out;
  logic                                       ce_fifo_empty;

  // Plan completion
  closed_t     [NumContexts-1:0]                             closed;
  closed_t     [NumContexts-1:0]                             closed_next;
  logic        [      SeenW-1:0]                             closed_count;
  logic        [   PlanSeqW-1:0]                             close_seq;
  logic                                                      close_room;
  logic        [ NumStreams-1:0]                             stream_last;
  logic        [ NumStreams-1:0][      SeenW-1:0]            last_seen;
  logic        [NumContexts-1:0][ NumStreams-1:0][SeenW-1:0] ahead;
  logic        [NumContexts-1:0]                             held_plan;
  logic        [NumContexts-1:0]                             plan_met;
  logic        [NumContexts-1:0]                             newly_complete;
  logic        [NumContexts-1:0]                             report_pick;
  logic                                                      head_leave;
  logic                                                      report_valid;
  logic        [       TagW-1:0]                             report_tag;
  logic        [   PlanSeqW-1:0]                             report_seq;
  logic        [     StampW-1:0]                             report_finish;
  logic                                                      free_valid;
  logic        [       TagW-1:0]                             free_tag;

  // Id check
  logic                                       ret_in_range;
  logic                                       check_stage_valid;
  logic                                       rsp_valid;
  logic                                       rsp_outstanding;

  // Input queue, closed until the bitmaps are clear
  assign pools_ready = &pool_ready;
  assign pend_ready  = pend_fifo_ready && pools_ready;

  cal_fifo #(
      .data_t(entry_t),
      .Depth (2)
  ) u_pend_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_valid && pools_ready),
      .in_ready (pend_fifo_ready),
      .in_data  (pend),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data (queue_entry),
      .empty    (queue_empty)
  );

  // Issue stage
  assign is_entry = ent_valid && !ent.plan_end;
  assign is_end = ent_valid && ent.plan_end;
  assign stage_free = !ent_valid || entry_done || end_ok;
  assign queue_ready = stage_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= 1'b0;
    end else if (stage_free) begin
      ent_valid <= queue_valid;
    end
  end

  // The entry's masks shrink in place as its CE beats and jobs leave
  always_ff @(posedge clk) begin
    if (stage_free) begin
      if (queue_valid) begin
        ent <= queue_entry;
      end
    end else if (is_entry) begin
      if (ce_beat_push) begin
        ent.cce_delta <= cce_left;
      end
      ent.vids <= vids_left;
    end
  end

  // The two lowest variants are picked whenever the variants are written, so the job fields that
  // depend on them come from flops
  assign vids_load = (stage_free && queue_valid) || (is_entry && (grant_first || grant_second));
  assign vids_next = stage_free ? queue_entry.vids : vids_left;
  assign pick_next[0] = lowest_bit(vids_next);
  assign pick_next[1] = lowest_bit(vids_next & ~pick_next[0]);

  always_ff @(posedge clk) begin
    if (vids_load) begin
      vid_pick <= pick_next;
    end
  end

  // Up to four CCEs a beat
  always_comb begin
    cce_left = ent.cce_delta;
    for (int k = 0; k < CesPerBeat; k++) begin
      cce_pick[k] = lowest_bit(cce_left);
      cce_left = cce_left & ~cce_pick[k];
    end
  end

  assign cce_count = CountW'($countones(ent.cce_delta));
  assign ce_pending = |ent.cce_delta;
  assign ce_last_beat = (cce_count <= CountW'(CesPerBeat));
  assign ce_beat_push = is_entry && ce_pending && ce_fifo_in_ready;
  assign ce_finish = !ce_pending || (ce_beat_push && ce_last_beat);

  // Start is a multiple of L and the delta lies below L, so the CCE index is an OR
  always_comb begin
    ce_data_beat.last = 1'b0;
    ce_data_beat.user.slot = ctx[ent.tag].slot;
    ce_data_beat.user.first_symbol = ctx[ent.tag].occ_symbol[ent.occasion];
    ce_data_beat.user.coreset = ctx[ent.tag].occ_coreset[ent.occasion];
    ce_data_beat.user.cell_index = ctx[ent.tag].cell_index;
    for (int k = 0; k < CesPerBeat; k++) begin
      ce_data_beat.keep[k] = |cce_pick[k];
      ce_data_beat.data[k] = ce_data_beat.keep[k] ? (ent.start | CceW'(encode_bit(cce_pick[k]))) :
          '0;
    end
  end

  always_comb begin
    ce_end_beat = '0;
    ce_end_beat.last = 1'b1;
    ce_end_beat.user.slot = ctx[ent.tag].slot;
    ce_end_beat.user.cell_index = ctx[ent.tag].cell_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_has_ce <= 1'b0;
    end else if (end_ok) begin
      plan_has_ce <= 1'b0;
    end else if (ce_beat_push) begin
      plan_has_ce <= 1'b1;
    end
  end

  // Variant count
  assign vid_count   = CountW'($countones(ent.vids));
  assign vid_have[0] = (vid_count != '0);
  assign vid_have[1] = (vid_count >= CountW'(2));
  assign vid_have[2] = (vid_count >= CountW'(3));

  always_comb begin
    job_common = '0;
    job_common.slot = ctx[ent.tag].slot;
    job_common.frame = ctx[ent.tag].frame;
    job_common.start = ent.start;
    job_common.level = ent.level;
    job_common.first_symbol = ctx[ent.tag].occ_symbol[ent.occasion];
    job_common.coreset = ctx[ent.tag].occ_coreset[ent.occasion];
    job_common.common = ent.common;
    job_common.set = ent.set;
    job_common.carrier = ent.carrier;
    job_common.cell_index = ctx[ent.tag].cell_index;
  end

  assign job_base[0] = with_variant(
      job_common,
      ctx[ent.tag].vid_size,
      ctx[ent.tag].vid_class,
      ctx[ent.tag].occ_scrambling_id[ent.occasion],
      16'(ctx[ent.tag].cell_id),
      ctx[ent.tag].c_rnti,
      vid_pick[0]
  );
  assign job_base[1] = with_variant(
      job_common,
      ctx[ent.tag].vid_size,
      ctx[ent.tag].vid_class,
      ctx[ent.tag].occ_scrambling_id[ent.occasion],
      16'(ctx[ent.tag].cell_id),
      ctx[ent.tag].c_rnti,
      vid_pick[1]
  );

  // Jobs leave no earlier than the entry's last CE beat
  assign job_gate = is_entry && ce_finish;
  assign lane_can = lane_room & pool_can;

  if (NumLanes == 2) begin : g_balance
    localparam int unsigned DiffW = LaneIdxW + 2;

    // Outstanding jobs of lane 0 minus lane 1, so the comparison is a sign bit
    logic signed [DiffW-1:0] outstanding_diff;
    logic signed [DiffW-1:0] diff_next;
    logic signed [      2:0] diff_step;
    logic                    lane0_fewer;
    logic                    lanes_tied;
    logic                    last_lane;
    logic                    both_can;
    logic        [      1:0] lane_freed;
    logic        [      1:0] pushed_q;
    logic        [      1:0] freed_q;
    logic                    check_stage_lane;
    logic                    rsp_lane;

    // The counts trail the pushes and frees by a cycle, which keeps the adder off the grant logic
    assign lane0_fewer = outstanding_diff[DiffW-1];
    assign both_can = &lane_can;

    always_comb begin
      if (both_can) begin
        first_lane = lanes_tied ? !last_lane : !lane0_fewer;
      end else begin
        first_lane = !lane_can[0];
      end
    end

    assign grant_first = job_gate && vid_have[0] && (|lane_can);
    assign grant_second = job_gate && vid_have[1] && both_can;

    assign lane_freed[0] = rsp_valid && rsp_outstanding && !rsp_lane;
    assign lane_freed[1] = rsp_valid && rsp_outstanding && rsp_lane;
    assign diff_step = 3'(pushed_q[0]) - 3'(pushed_q[1]) - 3'(freed_q[0]) + 3'(freed_q[1]);
    assign diff_next = outstanding_diff + DiffW'(diff_step);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        check_stage_lane <= 1'b0;
        rsp_lane         <= 1'b0;
      end else begin
        if (ret_valid) begin
          check_stage_lane <= ret.lane;
        end
        if (check_stage_valid) begin
          rsp_lane <= check_stage_lane;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_diff <= '0;
        lanes_tied       <= 1'b1;
        last_lane        <= 1'b1;
        pushed_q         <= '0;
        freed_q          <= '0;
      end else begin
        pushed_q <= lane_push;
        freed_q  <= lane_freed;
        if (diff_step != '0) begin
          outstanding_diff <= diff_next;
          lanes_tied       <= (diff_next == '0);
        end
        if (grant_second) begin
          last_lane <= !first_lane;
        end else if (grant_first) begin
          last_lane <= first_lane;
        end
      end
    end
  end else begin : g_single
    assign first_lane   = 1'b0;
    assign grant_first  = job_gate && vid_have[0] && lane_can[0];
    assign grant_second = 1'b0;
  end

  assign vids_left = ent.vids & ~(vid_pick[0] & {DeltaW{grant_first}})
      & ~(vid_pick[1] & {DeltaW{grant_second}});
  assign jobs_finish = !vid_have[0]
      || (grant_first && (!vid_have[1] || (grant_second && !vid_have[2])));
  assign entry_done = is_entry && ce_finish && jobs_finish;

  // Plan end: release held jobs with tlast, queue the CE end beat, wait for completion
  assign end_ok = is_end && (!plan_has_ce || ce_fifo_in_ready) && close_room;

  // Lanes
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    assign lane_push[lane] = (grant_first && (first_lane == 1'(lane)))
        || (grant_second && (first_lane != 1'(lane)));
    assign lane_close[lane] = end_ok && lane_held[lane];

    always_comb begin
      lane_info[lane] = (first_lane == 1'(lane)) ? job_base[0] : job_base[1];
      lane_info[lane].id.epoch = epoch;
      lane_info[lane].id.lane = 1'(lane);
      lane_info[lane].id.index = LaneIdxW'(alloc_index[lane]);
    end

    if (JobWidth == 128) begin : g_full
      assign lane_data[lane] = JobWidth'(pack_job_full(lane_info[lane]));
    end else begin : g_reduced
      assign lane_data[lane] = JobWidth'(pack_job_reduced(lane_info[lane]));
    end

    assign check_valid[lane] = ret_valid && ret_in_range && (ret.lane == 1'(lane));

    cal_id_pool #(
        .IdsPerLane(IdsPerLane)
    ) u_pool (
        .clk              (clk),
        .rst_n            (rst_n),
        .ready            (pool_ready[lane]),
        .busy             (pool_busy[lane]),
        .can_alloc        (pool_can[lane]),
        .alloc            (lane_push[lane]),
        .alloc_index      (alloc_index[lane]),
        .check_valid      (check_valid[lane]),
        .check_index      (ret.index[IdW-1:0]),
        .check_index_q    (check_index_q[lane]),
        .check_reserved   (lane_hit[lane]),
        .check_outstanding(check_outstanding[lane]),
        .checking         (pool_checking[lane]),
        .exhausted        (pool_exhausted[lane])
    );

    cal_lane_out #(
        .Width(JobWidth)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .push       (lane_push[lane]),
        .push_data  (lane_data[lane]),
        .push_cell  (ctx[ent.tag].cell_index),
        .close      (lane_close[lane]),
        .room       (lane_room[lane]),
        .held       (lane_held[lane]),
        .empty      (lane_empty[lane]),
        .query_valid(pool_checking[lane]),
        .query_index(LaneIdxW'(check_index_q[lane])),
        .query_hit  (lane_hit[lane]),
        .tvalid     (job_tvalid[lane]),
        .tready     (job_tready[lane]),
        .tdata      (job_tdata[lane]),
        .tlast      (job_tlast[lane]),
        .tcell      (lane_cell[lane])
    );

    assign stream_last[lane] = job_tvalid[lane] && job_tready[lane] && job_tlast[lane];
  end

  // CE queue
  assign ce_fifo_in_valid = ce_beat_push || (end_ok && plan_has_ce);
  assign ce_fifo_in = is_end ? ce_end_beat : ce_data_beat;

  cal_fifo #(
      .data_t(ce_beat_t),
      .Depth (2)
  ) u_ce_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ce_fifo_in_valid),
      .in_ready (ce_fifo_in_ready),
      .in_data  (ce_fifo_in),
      .out_valid(ce_tvalid),
      .out_ready(ce_tready),
      .out_data (ce_out),
      .empty    (ce_fifo_empty)
  );

  assign ce_tdata = ce_out.data;
  assign ce_tkeep = ce_out.keep;
  assign ce_tuser = ce_out.user;
  assign ce_tlast = ce_tvalid && ce_out.last;
  assign stream_last[CeStream] = ce_tvalid && ce_tready && ce_tlast;

  // Closed plans, oldest first
  //
  // Streams keep plan order, so the n-th unmatched last beat of a stream belongs to the n-th held
  // plan that uses the stream. A plan completes on its own last beats, even ahead of an older plan,
  // and is stamped in the cycle after the handshake. Reports go out one a cycle, oldest first, and
  // the oldest plan leaves and frees its context once it has reported.
  assign close_room = (closed_count != SeenW'(NumContexts));

  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      held_plan[i] = (SeenW'(i) < closed_count);
      for (int stream = 0; stream < NumStreams; stream++) begin
        ahead[i][stream] = '0;
        for (int j = 0; j < i; j++) begin
          ahead[i][stream] = ahead[i][stream] + SeenW'(closed[j].need[stream]);
        end
      end
    end
  end

  for (genvar i = 0; i < NumContexts; i++) begin : g_closed
    logic [NumStreams-1:0] met;

    for (genvar stream = 0; stream < NumStreams; stream++) begin : g_met
      assign met[stream] = !closed[i].need[stream] || (last_seen[stream] > ahead[i][stream]);
    end

    assign plan_met[i] = &met;
    assign newly_complete[i] = held_plan[i] && !closed[i].complete && plan_met[i];
  end

  always_comb begin
    report_pick = '0;
    for (int i = NumContexts - 1; i >= 0; i--) begin
      if (held_plan[i] && closed[i].complete && !closed[i].reported) begin
        report_pick = '0;
        report_pick[i] = 1'b1;
      end
    end
  end

  assign head_leave = closed[0].reported;

  always_comb begin
    closed_next = closed;
    for (int i = 0; i < NumContexts; i++) begin
      if (newly_complete[i]) begin
        closed_next[i].complete = 1'b1;
        closed_next[i].finish   = now;
      end
      if (report_pick[i]) begin
        closed_next[i].reported = 1'b1;
      end
    end
    if (end_ok) begin
      closed_next[closed_count[SeenW-2:0]] = '{
          tag: ent.tag,
          seq: close_seq,
          need: {plan_has_ce, lane_held},
          complete: 1'b0,
          reported: 1'b0,
          finish: '0
      };
    end
    if (head_leave) begin
      for (int i = 0; i < NumContexts - 1; i++) begin
        closed_next[i] = closed_next[i+1];
      end
      closed_next[NumContexts-1] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed       <= '0;
      closed_count <= '0;
      close_seq    <= '0;
    end else begin
      closed       <= closed_next;
      closed_count <= closed_count + SeenW'(end_ok) - SeenW'(head_leave);
      if (end_ok) begin
        close_seq <= close_seq + 1'b1;
      end
    end
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_seen[stream] <= '0;
      end else begin
        unique case ({
          stream_last[stream], head_leave && closed[0].need[stream]
        })
          2'b10:   last_seen[stream] <= last_seen[stream] + 1'b1;
          2'b01:   last_seen[stream] <= last_seen[stream] - 1'b1;
          default: ;
        endcase
      end
    end
  end

  // Completion reports and context frees
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
      free_valid   <= 1'b0;
    end else begin
      report_valid <= |report_pick;
      free_valid   <= head_leave;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumContexts; i++) begin
      if (report_pick[i]) begin
        report_tag    <= closed[i].tag;
        report_seq    <= closed[i].seq;
        report_finish <= closed[i].finish;
      end
    end
    if (head_leave) begin
      free_tag <= closed[0].tag;
    end
  end

  assign ctx_free_valid = free_valid;
  assign ctx_free_tag   = free_tag;

  // Id check, answered exactly two cycles after the request
  assign ret_in_range   = (int'(ret.lane) < NumLanes) && (int'(ret.index) < IdsPerLane);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_stage_valid <= 1'b0;
      rsp_valid         <= 1'b0;
      rsp_outstanding   <= 1'b0;
    end else begin
      check_stage_valid <= ret_valid;
      rsp_valid <= check_stage_valid;
      rsp_outstanding <= check_stage_valid && (|check_outstanding);
    end
  end

  assign ret_rsp_valid = rsp_valid;
  assign ret_rsp_outstanding = rsp_outstanding;

  // Events
  always_comb begin
    emit_event = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      emit_event.job[lane] = job_tvalid[lane] && job_tready[lane];
      emit_event.job_cell[lane] = lane_cell[lane];
    end
    emit_event.ce = ce_tvalid && ce_tready && (|ce_tkeep);
    emit_event.ce_cell = ce_out.user.cell_index;
    emit_event.ce_count = ce_tkeep[3] ? 3'd4 : ce_tkeep[2] ? 3'd3 : ce_tkeep[1] ? 3'd2
        : ce_tkeep[0] ? 3'd1 : 3'd0;
    emit_event.plan_done = report_valid;
    emit_event.plan_seq = report_seq;
    emit_event.plan_cell = ctx[report_tag].cell_index;
    emit_event.plan_arrival = ctx[report_tag].arrival;
    emit_event.plan_finish = report_finish;
  end

  // An arriving entry or id check also counts as work, so the next cycle's clock never depends
  // on the sender staying awake
  assign idle = pools_ready && !(|pool_busy) && queue_empty && !ent_valid && (&lane_empty)
      && ce_fifo_empty && closed_count == '0 && !report_valid && !free_valid && !check_stage_valid
      && !rsp_valid && !pend_valid && !ret_valid;

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Output streams hold until accepted
  logic   [CeStream:0][JobWidth:0] stream_beat;
  logic   [  CceW-1:0]             level_mask;
  delta_t                          delta_mask;
  logic                            ce_sent_since_end;
  logic                            ce_done_now;
  int                              plans_open;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_sva
    assign stream_beat[lane] = {job_tlast[lane], job_tdata[lane]};

    assert property (job_tvalid[lane] && !job_tready[lane] |=> job_tvalid[lane]);
    assert property (job_tvalid[lane] && !job_tready[lane] |=> $stable(stream_beat[lane]));
    assert property (job_tvalid[lane] |-> job_tdata[lane][LaneIdxW] == 1'(lane));
  end

  assign stream_beat[CeStream] = (JobWidth + 1)'({ce_tlast, ce_tuser, ce_tkeep, ce_tdata});

  assert property (ce_tvalid && !ce_tready |=> ce_tvalid);
  assert property (ce_tvalid && !ce_tready |=> $stable(stream_beat[CeStream]));

  // Beat shape: low bytes only, and only the empty beat ends a plan
  assert property (ce_tvalid |-> ce_tkeep inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});
  assert property (ce_tvalid |-> ce_tlast == (ce_tkeep == '0));

  // Every end beat follows at least one request of its plan
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_sent_since_end <= 1'b0;
    end else if (ce_tvalid && ce_tready) begin
      ce_sent_since_end <= !ce_tlast;
    end
  end

  assert property (ce_tvalid && ce_tlast |-> ce_sent_since_end);

  // One plan_done per plan-end entry, with at most one plan per context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plans_open <= 0;
    end else begin
      plans_open <= plans_open + int'(end_ok) - int'(free_valid);
    end
  end

  assert property (free_valid |-> plans_open > 0);
  assert property (report_valid |-> plans_open > 0);
  assert property (plans_open <= int'(NumContexts));

  // Id check timing
  assert property (ret_valid |-> ##IdCheckLatency ret_rsp_valid);
  assert property (ret_rsp_valid |-> $past(ret_valid, IdCheckLatency));
  // In the reduced build results can come before the bitmap clear ends, and nothing is outstanding
  assert property (ret_valid && !pools_ready |-> ##IdCheckLatency !ret_rsp_outstanding);

  // Inputs
  assign level_mask = CceW'(level_size(ent.level)) - 1'b1;
  assign delta_mask = DeltaW'((32'(1) << level_size(ent.level)) - 1);

  assert property (pend_valid && pend_ready |-> pools_ready);
  assert property (pend_valid && !pend_ready |=> pend_valid && $stable(pend));
  assert property (is_entry |-> (ent.start & level_mask) == '0);
  assert property (is_entry |-> (ent.cce_delta & ~delta_mask) == '0);
  assert property (lane_push != '0 |-> is_entry);

  // An entry's jobs never pass its CE requests
  assign ce_done_now = ce_fifo_in_valid && ce_fifo_in_ready && (cce_left == '0);

  assert property (lane_push != '0 |-> ent.cce_delta == '0 || ce_done_now);

  // The picks follow the variants, and the tie flag the count difference
  assert property (is_entry |-> vid_pick[0] == lowest_bit(ent.vids)
                   && vid_pick[1] == lowest_bit(ent.vids & ~vid_pick[0]));
  if (NumLanes == 2) begin : g_balance_check
    assert property (g_balance.lanes_tied == (g_balance.outstanding_diff == '0));
  end

  // Last beats never run ahead of the plans that need them
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_seen_check
    assert property (last_seen[stream] <= closed_count);
  end
  assert property (closed_count <= SeenW'(NumContexts));

  // Output streams back-pressured while a plan is open, and a lane out of ids with a job waiting
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_cov
    cov_job_backpressure: cover property (job_tvalid[lane] && !job_tready[lane]
                                          && (ent_valid || closed_count != '0));
    cov_lane_out_of_ids: cover property (is_entry && vid_have[0] && pool_exhausted[lane]);
  end
  cov_ce_backpressure: cover property (ce_tvalid && !ce_tready
                                       && (ent_valid || closed_count != '0));
`endif

endmodule
