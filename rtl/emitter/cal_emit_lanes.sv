// Lane choice, job ids and the decode lane outputs of the job emitter
//
// In the cycle an entry's jobs may go, we hand one job to each lane that has room and a free id,
// the lane with fewer outstanding jobs first and, on a tie, the lane not used last. Each lane
// holds its newest job back until the plan's next job or its plan-end entry decides tlast. The id
// check of a result reads the lane's outstanding bitmap and answers two cycles later.
module cal_emit_lanes #(
    parameter int unsigned NumLanes   = 2,
    parameter int unsigned JobWidth   = 128,
    parameter int unsigned IdsPerLane = 8192
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         job_gate,
    input  logic               [                1:0]                     job_have,
    input  cal_pkg::job_info_t [                1:0]                     job_base,
    input  logic               [ cal_pkg::CellW-1:0]                     job_cell,
    input  logic               [cal_pkg::EpochW-1:0]                     epoch,
    input  logic                                                         close,
    output logic                                                         grant_first,
    output logic                                                         grant_second,
    output logic               [       NumLanes-1:0]                     held,
    output logic                                                         pools_ready,
    output logic               [       NumLanes-1:0]                     exhausted,
    output logic               [       NumLanes-1:0]                     job_tvalid,
    input  logic               [       NumLanes-1:0]                     job_tready,
    output logic               [       NumLanes-1:0][      JobWidth-1:0] job_tdata,
    output logic               [       NumLanes-1:0]                     job_tlast,
    output logic               [       NumLanes-1:0][cal_pkg::CellW-1:0] job_tcell,
    input  logic                                                         ret_valid,
    input  cal_pkg::id_ret_t                                             ret,
    output logic                                                         ret_rsp_valid,
    output logic                                                         ret_rsp_outstanding,
    output logic                                                         idle
);

  import cal_pkg::*;

  localparam int unsigned IdW = $clog2(IdsPerLane);

  // Id pools
  logic      [NumLanes-1:0]               pool_ready;
  logic      [NumLanes-1:0]               pool_busy;
  logic      [NumLanes-1:0]               pool_can;
  logic      [NumLanes-1:0]               pool_checking;
  logic      [NumLanes-1:0][     IdW-1:0] alloc_index;
  logic      [NumLanes-1:0]               check_valid;
  logic      [NumLanes-1:0][     IdW-1:0] check_index_q;
  logic      [NumLanes-1:0]               check_outstanding;

  // Lanes
  logic      [NumLanes-1:0]               lane_push;
  logic      [NumLanes-1:0]               lane_close;
  logic      [NumLanes-1:0][JobWidth-1:0] lane_data;
  logic      [NumLanes-1:0]               lane_room;
  logic      [NumLanes-1:0]               lane_empty;
  logic      [NumLanes-1:0]               lane_hit;
  logic      [NumLanes-1:0]               lane_can;
  job_info_t [NumLanes-1:0]               lane_info;
  logic                                   first_lane;

  // Id check
  logic                                   ret_in_range;
  logic                                   check_stage_valid;
  logic                                   rsp_valid;
  logic                                   rsp_outstanding;

  assign pools_ready = &pool_ready;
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

    assign grant_first = job_gate && job_have[0] && (|lane_can);
    assign grant_second = job_gate && job_have[1] && both_can;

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
    // One lane takes one job a cycle, so the second variant waits for the next cycle
    logic unused_second;

    assign first_lane    = 1'b0;
    assign grant_first   = job_gate && job_have[0] && lane_can[0];
    assign grant_second  = 1'b0;
    assign unused_second = job_have[1];
  end

  // Lanes
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    assign lane_push[lane] = (grant_first && (first_lane == 1'(lane)))
        || (grant_second && (first_lane != 1'(lane)));
    assign lane_close[lane] = close && held[lane];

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
        .exhausted        (exhausted[lane])
    );

    cal_lane_out #(
        .Width(JobWidth)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .push       (lane_push[lane]),
        .push_data  (lane_data[lane]),
        .push_cell  (job_cell),
        .close      (lane_close[lane]),
        .room       (lane_room[lane]),
        .held       (held[lane]),
        .empty      (lane_empty[lane]),
        .query_valid(pool_checking[lane]),
        .query_index(LaneIdxW'(check_index_q[lane])),
        .query_hit  (lane_hit[lane]),
        .tvalid     (job_tvalid[lane]),
        .tready     (job_tready[lane]),
        .tdata      (job_tdata[lane]),
        .tlast      (job_tlast[lane]),
        .tcell      (job_tcell[lane])
    );
  end

  // Id check, answered exactly two cycles after the request
  assign ret_in_range = (int'(ret.lane) < NumLanes) && (int'(ret.index) < IdsPerLane);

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

  assign idle = pools_ready && !(|pool_busy) && (&lane_empty) && !check_stage_valid && !rsp_valid;

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Job streams hold until accepted. The beats sit in a module-level array because Verilator
  // fails $stable on a wire declared inside the generate block although the beat holds.
  logic [NumLanes-1:0][JobWidth:0] lane_beat;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_sva
    assign lane_beat[lane] = {job_tlast[lane], job_tdata[lane]};

    assert property (job_tvalid[lane] && !job_tready[lane] |=> job_tvalid[lane]);
    assert property (job_tvalid[lane] && !job_tready[lane] |=> $stable(lane_beat[lane]));
    assert property (job_tvalid[lane] |-> job_tdata[lane][LaneIdxW] == 1'(lane));
  end

  assert property (lane_push != '0 |-> job_gate);

  // Id check timing
  assert property (ret_valid |-> ##IdCheckLatency ret_rsp_valid);
  assert property (ret_rsp_valid |-> $past(ret_valid, IdCheckLatency));
  // In the reduced build results can come before the bitmap clear ends, and nothing is outstanding
  assert property (ret_valid && !pools_ready |-> ##IdCheckLatency !ret_rsp_outstanding);

  // The tie flag follows the count difference
  if (NumLanes == 2) begin : g_balance_check
    assert property (g_balance.lanes_tied == (g_balance.outstanding_diff == '0));
  end
`endif

endmodule
