// Response sink of the polar decoder testbench
`timescale 1ns / 1ps

module cal_polar_tb_rsp
  import cal_polar_tb_pkg::rsp_t;
(
    input  logic            clk,
    input  logic            rst_n,
    input  longint unsigned cycle,
    input  logic            rsp_valid,
    output logic            rsp_ready,
    input  rsp_t            rsp
);

  int unsigned ready_percent = 100;
  int unsigned received;
  int unsigned hold_errors;
  int unsigned reset_errors;
  int unsigned unknown_errors;
  longint unsigned last_cycle;
  longint unsigned first_valid_cycle;
  bit held;
  rsp_t held_rsp;

  initial rsp_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (rsp_valid !== 1'b0) reset_errors++;
      held = 1'b0;
    end else begin
      if ($isunknown(rsp_valid) || (rsp_valid && $isunknown(rsp))) unknown_errors++;
      if (held && (rsp_valid !== 1'b1 || rsp !== held_rsp)) hold_errors++;
      if (rsp_valid && !held) first_valid_cycle = cycle;
      if (rsp_valid && rsp_ready) begin
        received++;
        last_cycle = cycle;
      end
      held = rsp_valid && !rsp_ready;
      held_rsp = rsp;
    end
    rsp_ready <= (ready_percent >= 100) || ($urandom % 100 < ready_percent);
  end

endmodule
