// Job buffer for the proofs: the read data is left undriven, so every read returns a free word
module cal_ram_1p #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 128,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             enable,
    input  logic             write,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  logic unused;

  assign unused = ^{clk, enable, write, addr, wdata};

endmodule
