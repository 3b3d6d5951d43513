// Behavioural models of the ASAP7 platform memories, at the pins that the RAM wrappers use

// One port, 256 x 128. The output is only good in the cycle after a read.
module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] memory[256];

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

// One read and one write port, 128 x 64, both on the same clock. A read of the word being written
// returns the old word. The output is only good in the cycle after a read.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] memory[128];

  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in === 1'b1 && $isunknown(waddr_in))) begin
      memory <= '{default: 'x};
    end else if (wen_in === 1'b1) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
