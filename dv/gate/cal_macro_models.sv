// Behavioural models of the ASAP7 platform memories, at the pins that the RAM wrappers use

// One port. The output is only good in the cycle after a read. An unknown enable, or an unknown
// address on a write, makes every word unknown.
module cal_fakeram_model #(
    parameter int unsigned Words = 256,
    parameter int unsigned Bits  = 64
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(Words)-1:0] addr_in,
    input  logic [         Bits-1:0] wd_in,
    output logic [         Bits-1:0] rd_out
);

  logic [Bits-1:0] memory[Words];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      if ($isunknown(addr_in)) begin
        memory <= '{default: 'x};
      end else begin
        memory[addr_in] <= wd_in;
      end
    end
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= $isunknown(addr_in) ? 'x : memory[addr_in];
    end else begin
      rd_out <= 'x;
    end
    if ($isunknown(ce_in) || (ce_in === 1'b1 && $isunknown(we_in))) begin
      memory <= '{default: 'x};
      rd_out <= 'x;
    end
  end

endmodule

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  cal_fakeram_model #(
      .Words(256),
      .Bits (128)
  ) u_model (
      .*
  );

endmodule

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  cal_fakeram_model #(
      .Words(256),
      .Bits (64)
  ) u_model (
      .*
  );

endmodule

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  cal_fakeram_model #(
      .Words(128),
      .Bits (64)
  ) u_model (
      .*
  );

endmodule
