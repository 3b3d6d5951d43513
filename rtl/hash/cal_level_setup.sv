// Per-level constants of one descriptor: (Y + n_ci) mod K and the floor-term step
//
// Both divisions run serially, two bits a cycle, and their results are read straight from the
// dividers once they are idle. The lane keeps the operands of each divider's last run and skips
// a division whose operands have not changed, which is the usual case for the descriptors of one
// set on other first symbols. The shape and reuse flags are registered in the check cycle after
// the descriptor is captured, so the start and every divider load enable come from flops.
module cal_level_setup #(
    parameter int unsigned Level = 0
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   check,
    input  logic                                                   start,
    input  logic                       [       cal_pkg::NCceW-1:0] n_cce,
    input  logic                       [          cal_pkg::MW-1:0] m,
    input  logic                       [          cal_pkg::MW-1:0] m_max,
    input  logic                                                   common,
    input  logic                       [cal_hash_pkg::OffsetW-1:0] offset,
    output logic                                                   active,
    output logic                                                   empty,
    output logic                                                   busy,
    output cal_hash_pkg::level_const_t                             level_const
);

  import cal_pkg::*;
  import cal_hash_pkg::*;

  logic [  NCceW-1:0] k;
  logic [  SpanW-1:0] span;
  logic [  CandW-1:0] minus_k;
  logic               launch;
  logic               active_q;
  logic               empty_q;
  logic               reuse_quotient_q;
  logic               reuse_offset_q;
  logic               quotient_known_q;
  logic [  NCceW-1:0] quotient_n_cce_q;
  logic [     MW-1:0] quotient_m_max_q;
  logic               offset_known_q;
  logic [  NCceW-1:0] offset_n_cce_q;
  logic [OffsetW-1:0] offset_q;
  logic               common_q;
  logic [  SpanW-1:0] span_q;
  logic [  SpanW-1:0] low_bits_q;
  logic [  CandW-1:0] minus_k_q;
  logic [     MW-1:0] last_m_q;

  // Shape of this level
  assign k = n_cce >> Level;
  assign span = SpanW'(m_max) << Level;
  assign minus_k = CandW'(0) - CandW'(k);

  // Shape and reuse flags. No start comes between the check and the start of its descriptor,
  // so the known operands hold still in between.
  always_ff @(posedge clk) begin
    if (check) begin
      active_q <= (m != '0) && (k != '0);
      empty_q <= (m != '0) && (k == '0);
      reuse_quotient_q <= quotient_known_q && (quotient_n_cce_q == n_cce)
          && (quotient_m_max_q == m_max);
      reuse_offset_q <= offset_known_q && (offset_n_cce_q == n_cce) && (offset_q == offset);
    end
  end

  assign active = active_q;
  assign empty = empty_q;
  assign launch = start && active_q;

  // Operands of each divider's last run. A common set leaves the offset divider alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quotient_known_q <= 1'b0;
      offset_known_q   <= 1'b0;
    end else if (launch) begin
      quotient_known_q <= 1'b1;
      if (!common) begin
        offset_known_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      quotient_n_cce_q <= n_cce;
      quotient_m_max_q <= m_max;
      common_q         <= common;
      span_q           <= span;
      low_bits_q       <= n_cce[SpanW-1:0] & SpanW'((1 << Level) - 1);
      minus_k_q        <= minus_k;
      last_m_q         <= m - 1'b1;
      if (!common) begin
        offset_n_cce_q <= n_cce;
        offset_q       <= offset;
      end
    end
  end

  // floor(K / Mmax) and K mod Mmax, which give the step of floor(m*N / (L*Mmax))
  logic             quotient_busy;
  logic [NCceW-1:0] quotient;
  logic [   MW-1:0] quotient_remainder;

  cal_serial_divider #(
      .DividendW(NCceW),
      .DivisorW (MW)
  ) u_quotient (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (launch && !reuse_quotient_q),
      .dividend (k),
      .divisor  (m_max),
      .busy     (quotient_busy),
      .quotient (quotient),
      .remainder(quotient_remainder)
  );

  // (Y + n_ci) mod K, skipped for common sets, whose offset is 0
  logic             offset_busy;
  logic [NCceW-1:0] offset_remainder;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OffsetW-1:0] offset_quotient;  // only the remainder is needed
  /* verilator lint_on UNUSEDSIGNAL */

  cal_serial_divider #(
      .DividendW(OffsetW),
      .DivisorW (NCceW)
  ) u_offset (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (launch && !common && !reuse_offset_q),
      .dividend (offset),
      .divisor  (k),
      .busy     (offset_busy),
      .quotient (offset_quotient),
      .remainder(offset_remainder)
  );

  assign busy = quotient_busy || offset_busy;

  // The partial remainders change at every divider step, so they reach the two adders only
  // while the lane is idle, where they hold. N mod (L * Mmax) = (K mod Mmax) * L + (N mod L).
  logic [    SpanW-1:0] remainder;
  logic [    NCceW-1:0] offset_mod;
  logic [SpanDiffW-1:0] remainder_minus_span;
  logic [    CandW-1:0] offset_mod_minus_k;

  assign remainder = ((SpanW'(quotient_remainder) << Level) | low_bits_q) & {SpanW{!busy}};
  assign offset_mod = offset_remainder & {NCceW{!busy && !common_q}};
  assign remainder_minus_span = {1'b0, remainder} - {1'b0, span_q};
  assign offset_mod_minus_k = CandW'(offset_mod) + minus_k_q;

  assign level_const.offset_mod = offset_mod;
  assign level_const.offset_mod_minus_k = offset_mod_minus_k;
  assign level_const.minus_k = minus_k_q;
  assign level_const.quotient = quotient;
  assign level_const.remainder = remainder;
  assign level_const.remainder_minus_span = remainder_minus_span;
  assign level_const.last_m = last_m_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> m <= m_max);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) check |-> !start);
  assert property (@(posedge clk) disable iff (!rst_n) check |=> !check);
`endif

endmodule
