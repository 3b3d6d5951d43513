// One-port RAM wrapper, one cycle read latency, no write mask
module cal_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             enable,
    input  logic             write,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  // Behavioral model. Synthesis maps arrays over 4,096 bits to the platform macros.
  logic [Width-1:0] memory[Depth];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        memory[addr] <= wdata;
      end else begin
        rdata <= memory[addr];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) enable |-> !$isunknown({write, addr}));
  assert property (@(posedge clk) enable |-> int'(addr) < Depth);
`endif

endmodule
