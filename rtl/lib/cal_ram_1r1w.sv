// Two-port RAM wrapper, one read and one write port, one cycle read latency
module cal_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             read_enable,
    input  logic [AddrW-1:0] read_addr,
    output logic [Width-1:0] rdata,
    input  logic             write_enable,
    input  logic [AddrW-1:0] write_addr,
    input  logic [Width-1:0] wdata
);

  // A read of the address being written returns the old word, so callers forward.
  logic [Width-1:0] memory[Depth];

  always_ff @(posedge clk) begin
    if (read_enable) begin
      rdata <= memory[read_addr];
    end
    if (write_enable) begin
      memory[write_addr] <= wdata;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) read_enable |-> !$isunknown(read_addr) && int'(read_addr) < Depth);
  assert property (@(posedge clk) write_enable |-> !$isunknown(write_addr) && int'(write_addr) < Depth);
`endif

endmodule
