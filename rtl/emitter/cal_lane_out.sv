// Decode lane output: the held-back job and a two-entry output queue
module cal_lane_out #(
    parameter int unsigned Width = 128
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         push,
    input  logic [            Width-1:0] push_data,
    input  logic [   cal_pkg::CellW-1:0] push_cell,
    input  logic                         close,
    output logic                         room,
    output logic                         held,
    output logic                         empty,
    input  logic                         query_valid,
    input  logic [cal_pkg::LaneIdxW-1:0] query_index,
    output logic                         query_hit,
    output logic                         tvalid,
    input  logic                         tready,
    output logic [            Width-1:0] tdata,
    output logic                         tlast,
    output logic [   cal_pkg::CellW-1:0] tcell
);

  import cal_pkg::*;

  typedef struct packed {
    logic             last;
    logic [CellW-1:0] cell_index;
    logic [Width-1:0] data;
  } beat_t;

  logic              hold_valid;
  logic              hold_last;
  logic  [CellW-1:0] hold_cell;
  logic  [Width-1:0] hold_data;
  logic              head_valid;
  logic              tail_valid;
  beat_t             head;
  beat_t             tail;
  logic              enqueue;
  logic              dequeue;
  beat_t             enqueue_beat;
  logic              head_from_tail;
  logic              head_from_input;
  logic              tail_from_input;
  logic              hold_drain;

  // The held job moves to the queue when the next job arrives. A closed plan's last job drains on
  // its own once the queue has room, so a plan end never waits for a stalled lane.
  assign hold_drain = hold_valid && hold_last && !tail_valid;
  assign enqueue = (push && hold_valid) || hold_drain;
  assign dequeue = head_valid && tready;
  assign enqueue_beat = '{last: hold_last, cell_index: hold_cell, data: hold_data};

  assign head_from_tail = dequeue && tail_valid;
  assign head_from_input = enqueue && (!head_valid || (dequeue && !tail_valid));
  assign tail_from_input = enqueue && !head_from_input;

  // Held job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_last  <= 1'b0;
    end else if (push) begin
      hold_valid <= 1'b1;
      hold_last  <= 1'b0;
    end else if (hold_drain) begin
      hold_valid <= 1'b0;
      hold_last  <= 1'b0;
    end else if (close && hold_valid) begin
      hold_last <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      hold_data <= push_data;
      hold_cell <= push_cell;
    end
  end

  // Output queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      tail_valid <= 1'b0;
    end else begin
      head_valid <= head_from_input || head_from_tail || (head_valid && !dequeue);
      tail_valid <= tail_from_input || (tail_valid && !dequeue);
    end
  end

  always_ff @(posedge clk) begin
    if (head_from_tail) begin
      head <= tail;
    end else if (head_from_input) begin
      head <= enqueue_beat;
    end
    if (tail_from_input) begin
      tail <= enqueue_beat;
    end
  end

  // Ids handed to the lane in the last cycles
  //
  // A result counts only for a job that the lane had before the result arrived. The id check
  // reads its word ResultCheckDelay cycles after the result's port cycle and answers a cycle
  // later, so ids handed over in those cycles are reported as taken, to avoid freeing a job that
  // the result cannot belong to.
  localparam int unsigned RecentDepth = ResultCheckDelay + 1;

  logic [RecentDepth-1:0]               recent_valid;
  logic [RecentDepth-1:0][LaneIdxW-1:0] recent_index;
  logic                                 recent_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid <= '0;
    end else begin
      recent_valid <= {recent_valid[RecentDepth-2:0], tvalid && tready};
    end
  end

  always_ff @(posedge clk) begin
    recent_index <= {recent_index[RecentDepth-2:0], head.data[LaneIdxW-1:0]};
  end

  // The compared ids are held at zero outside a check, so the compares stay still as jobs move
  logic [   LaneIdxW-1:0] query_mask;
  logic [   LaneIdxW-1:0] hold_id;
  logic [   LaneIdxW-1:0] head_id;
  logic [   LaneIdxW-1:0] tail_id;
  logic [RecentDepth-1:0] recent_match;

  assign query_mask = {LaneIdxW{query_valid}};
  assign hold_id = hold_data[LaneIdxW-1:0] & query_mask;
  assign head_id = head.data[LaneIdxW-1:0] & query_mask;
  assign tail_id = tail.data[LaneIdxW-1:0] & query_mask;

  always_comb begin
    for (int i = 0; i < RecentDepth; i++) begin
      recent_match[i] = recent_valid[i] && ((recent_index[i] & query_mask) == query_index);
    end
  end

  assign recent_hit = |recent_match;

  // Ids taken but not yet accepted by the lane, or accepted too recently
  assign query_hit = query_valid && ((hold_valid && (hold_id == query_index))
      || (head_valid && (head_id == query_index)) || (tail_valid && (tail_id == query_index))
      || recent_hit);

  assign room = !hold_valid || !tail_valid;
  assign held = hold_valid && !hold_last;
  assign empty = !hold_valid && !head_valid;
  assign tvalid = head_valid;
  assign tdata = head.data;
  // Qualified so that tlast leaves reset known although the FIFO words are not reset
  assign tlast = head_valid && head.last;
  assign tcell = head.cell_index;

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (push |-> room);
  assert property (!(push && close));
  assert property (close |-> !hold_last);
  assert property (tail_valid |-> head_valid);
  assert property (enqueue && tail_valid |-> dequeue);
  assert property (tvalid && !tready |=> tvalid);
  assert property (tvalid && !tready |=> $stable(tdata) && $stable(tlast) && $stable(tcell));
`endif

endmodule
