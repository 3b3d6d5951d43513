// Accepted ticks in arrival order, each released once its snapshot has been written back
module cal_tick_queue #(
    parameter  type         entry_t = logic,
    parameter  int unsigned Depth   = cal_pkg::TickQueueDepth,
    localparam int unsigned IndexW  = $clog2(Depth)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         push,
    input  logic                 [   cal_pkg::CellW-1:0] push_cell,
    input  logic                                         push_commit,
    input  entry_t                                       push_entry,
    output logic                 [           IndexW-1:0] push_index,
    output logic                                         full,
    output logic                                         occupied,
    input  logic                                         snap_valid,
    input  logic                 [           IndexW-1:0] snap_index,
    input  cal_pkg::cell_state_t                         snap_state,
    input  logic                 [cal_pkg::MaxCells-1:0] commit_ended,
    output logic                                         head_valid,
    output logic                 [   cal_pkg::CellW-1:0] head_cell,
    output logic                                         head_commit,
    output entry_t                                       head_entry,
    output cal_pkg::cell_state_t                         head_state,
    input  logic                                         pop
);

  import cal_pkg::*;

  localparam int unsigned CountW = IndexW + 1;

  logic [IndexW-1:0] write_ptr_q;
  logic [IndexW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic [Depth-1:0] snapped_q;
  logic [Depth-1:0] commit_q;
  logic [CellW-1:0] cells_q[Depth];
  entry_t entries_q[Depth];
  cell_state_t states_q[Depth];

  assign push_index = write_ptr_q;
  assign full = (count_q == CountW'(Depth));
  assign occupied = (count_q != '0);
  assign head_valid = (count_q != '0) && snapped_q[read_ptr_q];
  assign head_cell = cells_q[read_ptr_q];
  assign head_commit = commit_q[read_ptr_q];
  assign head_entry = entries_q[read_ptr_q];
  assign head_state = states_q[read_ptr_q];

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Snapshot flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapped_q <= '0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (push && write_ptr_q == IndexW'(slot)) begin
          snapped_q[slot] <= 1'b0;
        end else if (snap_valid && snap_index == IndexW'(slot)) begin
          snapped_q[slot] <= 1'b1;
        end
      end
    end
  end

  // A flag drops when the cell's pending commit ends (taken, refused or withdrawn), so that a later
  // commit of the same cell is never applied by a tick that only saw an earlier one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= '0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (push && write_ptr_q == IndexW'(slot)) begin
          commit_q[slot] <= push_commit;
        end else if (commit_ended[cells_q[slot]]) begin
          commit_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Payload
  always_ff @(posedge clk) begin
    if (push) begin
      cells_q[write_ptr_q]   <= push_cell;
      entries_q[write_ptr_q] <= push_entry;
    end
    if (snap_valid) begin
      states_q[snap_index] <= snap_state;
    end
  end

  // Pointers wrap on their own width
  if (Depth != 2 ** IndexW) begin : g_depth_check
    $error("cal_tick_queue depth must be a power of two");
  end

`ifndef SYNTHESIS
  logic [IndexW-1:0] snap_distance;

  assign snap_distance = snap_index - read_ptr_q;

  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // A snapshot lands on a queued tick that has none yet
  assert property (@(posedge clk) disable iff (!rst_n)
                   snap_valid |-> CountW'(snap_distance) < count_q && !snapped_q[snap_index]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   snap_valid && push |-> snap_index != write_ptr_q);
`endif

endmodule
