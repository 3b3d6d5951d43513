// Wrapping 32-bit counters of one kind, one per cell, with a shared adder per bump port
//
// Each port names at most one cell a cycle by a one-hot hit vector. When two ports name the same
// cell, the lower port adds both amounts and the higher one stays quiet, so no bump is lost.
// Hits and amounts must come from flops, which keeps the adders off glitching selects.
module cal_fb_counter #(
    parameter int unsigned NumCells = 8,
    parameter int unsigned NumPorts = 1,
    parameter int unsigned AmountW  = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [NumPorts-1:0][NumCells-1:0] bump_hit,
    input  logic [NumPorts-1:0][ AmountW-1:0] bump_amount,
    output logic [NumCells-1:0][        31:0] count
);

  localparam int unsigned CountW = 32;

  logic [NumPorts-1:0][CountW-1:0] selected;
  logic [NumPorts-1:0][CountW-1:0] merged;
  logic [NumPorts-1:0]             owner;
  logic [NumPorts-1:0][CountW-1:0] sum;

  // Read, merge and add
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      selected[port] = '0;
      for (int c = 0; c < NumCells; c++) begin
        if (bump_hit[port][c]) begin
          selected[port] = selected[port] | count[c];
        end
      end

      merged[port] = CountW'(bump_amount[port]);
      owner[port]  = |bump_hit[port];
      for (int other = 0; other < NumPorts; other++) begin
        if (|(bump_hit[port] & bump_hit[other])) begin
          if (other > port) begin
            merged[port] = merged[port] + CountW'(bump_amount[other]);
          end else if (other < port) begin
            owner[port] = 1'b0;
          end
        end
      end

      sum[port] = selected[port] + merged[port];
    end
  end

  // Write back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        for (int c = 0; c < NumCells; c++) begin
          if (owner[port] && bump_hit[port][c]) begin
            count[c] <= sum[port];
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Checkers sample rst_n in delayed terms, which are not flops of the design
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [CountW-1:0] MaxStep = CountW'(NumPorts) * CountW'((64'd1 << AmountW) - 1);

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_check
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bump_hit[port]));
  end

  // A counter only grows, by at most one bump of every port, and wraps
  for (genvar c = 0; c < NumCells; c++) begin : g_cell_check
    assert property (@(posedge clk) disable iff (!rst_n) CountW'(count[c] - $past(
        count[c]
    )) <= MaxStep);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
