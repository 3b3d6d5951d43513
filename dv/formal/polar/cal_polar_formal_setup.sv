// Code set-up for the proofs: the port timing of the real one, any length, tables left free
//
// A start that is not cancelled makes us busy from the next cycle until the free choice `finish`
// (the real set-up takes at least 44 cycles), a cancel ends the set-up at once, and done follows
// the last busy cycle of a set-up that was not cancelled. The tables are left undriven.
module cal_polar_setup #(
    parameter type code_table_t = cal_polar_pkg::code_table_t,
    localparam int unsigned LimitN = cal_polar_pkg::MaxLogN + 1,
    localparam int unsigned EW = LimitN + 1,
    localparam int unsigned FrozenW = cal_polar_pkg::MaxLogN
) (
    input logic clk,
    input logic rst_n,

    input  logic                                                 start,
    input  logic                                                 cancel,
    input  logic                                                 start_set,
    input  logic                      [cal_polar_pkg::LogNW-1:0] log_n,
    input  cal_polar_pkg::rate_mode_e                            mode,
    input  logic                      [   cal_polar_pkg::KW-1:0] k,
    input  logic                      [   cal_polar_pkg::AW-1:0] a,
    input  logic                      [                  EW-1:0] e,
    input  logic                      [              LimitN-1:0] puncture_limit,
    input  logic                      [             FrozenW-1:0] frozen_below,
    output logic                                                 busy,
    output logic                                                 done,
    output logic                                                 writing_set,

    output code_table_t [cal_polar_pkg::NumTableSets-1:0] tables
);

  logic finish;
  logic active;
  logic unused;

  assign unused = ^{log_n, mode, k, a, e, puncture_limit, frozen_below};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      active      <= 1'b0;
      done        <= 1'b0;
      writing_set <= 1'b0;
    end else begin
      done <= active && !start && !cancel && !busy;
      if (start || cancel) begin
        busy <= start && !cancel;
      end else if (finish) begin
        busy <= 1'b0;
      end
      if (start && !cancel) begin
        active <= 1'b1;
      end else if (cancel || !busy) begin
        active <= 1'b0;
      end
      if (start) begin
        writing_set <= start_set;
      end
    end
  end

endmodule
