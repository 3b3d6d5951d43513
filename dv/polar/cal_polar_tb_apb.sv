// APB4 manager of the polar decoder testbench
`timescale 1ns / 1ps

module cal_polar_tb_apb (
    input  logic                               clk,
    input  logic                               rst_n,
    output logic [cal_polar_pkg::ApbAddrW-1:0] paddr,
    output logic                               psel,
    output logic                               penable,
    output logic                               pwrite,
    output logic [                       31:0] pwdata,
    output logic [                        3:0] pstrb,
    output logic [                        2:0] pprot,
    input  logic [                       31:0] prdata,
    input  logic                               pready,
    input  logic                               pslverr
);

  bit busy;
  int unsigned accesses;
  int unsigned wait_states;
  int unsigned aborted;
  longint unsigned access_time;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // The caller starts right after a rising edge, so the setup phase fills the current cycle.
  // pstrb and pprot are random, since the decoder ignores both.
  task automatic access (input bit write, input bit [cal_polar_pkg::ApbAddrW-1:0] addr,
                         input bit [31:0] wdata, output bit [31:0] rdata, output bit error,
                         output bit done);
    int unsigned waited = 0;
    while (busy) @(posedge clk);
    busy  = 1'b1;
    rdata = '0;
    error = 1'b0;
    done  = 1'b0;

    // Setup phase
    paddr <= addr;
    pwrite <= write;
    pwdata <= write ? wdata : $urandom;
    pstrb <= 4'($urandom);
    pprot <= 3'($urandom);
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);

    // Access phase
    penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted++;
        break;
      end
      if (pready) begin
        rdata = prdata;
        error = pslverr;
        done = 1'b1;
        access_time = $time;
        break;
      end
      waited++;
      wait_states++;
      if (waited > 64) break;
    end
    psel <= 1'b0;
    penable <= 1'b0;
    accesses++;
    busy = 1'b0;
  endtask

endmodule
