// Per-level constants of one descriptor: (Y + n_ci) mod K and the floor-term step
//
// Both divisions run serially, one compare-subtract a cycle. The lane keeps the operands of
// its last results and skips a division whose operands have not changed, which is the usual
// case for the descriptors of one set on other first symbols or carriers.
module cal_level_setup #(
    parameter int unsigned Level = 0
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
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

  logic [    NCceW-1:0] k;
  logic [    SpanW-1:0] span;
  logic                 launch;
  logic                 reuse_quotient;
  logic                 reuse_offset;
  logic                 known_q;
  logic [    NCceW-1:0] known_n_cce_q;
  logic [       MW-1:0] known_m_max_q;
  logic [  OffsetW-1:0] known_offset_q;
  logic [    SpanW-1:0] span_q;
  logic [    SpanW-1:0] low_bits_q;
  logic [    CandW-1:0] minus_k_q;
  logic [       MW-1:0] last_m_q;
  logic [    NCceW-1:0] offset_mod_q;
  logic [    CandW-1:0] offset_mod_minus_k_q;
  logic [    SpanW-1:0] remainder_q;
  logic [SpanDiffW-1:0] remainder_minus_span_q;
  logic                 quotient_busy;
  logic                 quotient_last;
  logic [    NCceW-1:0] quotient;
  logic [       MW-1:0] quotient_remainder;
  logic                 offset_busy;
  logic                 offset_last;
  logic [    NCceW-1:0] offset_remainder;
  logic [    SpanW-1:0] remainder;
  logic [    CandW-1:0] minus_k;

  // Shapes of this level
  assign k = n_cce >> Level;
  assign span = SpanW'(m_max) << Level;
  assign active = (m != '0) && (k != '0);
  assign empty = (m != '0) && (k == '0);
  assign launch = start && active;
  assign minus_k = CandW'(0) - CandW'(k);

  // Results still valid from an earlier descriptor
  assign reuse_quotient = known_q && (known_n_cce_q == n_cce) && (known_m_max_q == m_max);
  assign reuse_offset = known_q && (known_n_cce_q == n_cce) && (known_offset_q == offset);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= 1'b0;
    end else if (launch) begin
      known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      known_n_cce_q  <= n_cce;
      known_m_max_q  <= m_max;
      known_offset_q <= offset;
    end
  end

  // floor(K / Mmax) and K mod Mmax, which give the step of floor(m*N / (L*Mmax))
  cal_serial_divider #(
      .DividendW(NCceW),
      .DivisorW (MW)
  ) u_quotient (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (launch && !reuse_quotient),
      .dividend (k),
      .divisor  (m_max),
      .busy     (quotient_busy),
      .last     (quotient_last),
      .quotient (quotient),
      .remainder(quotient_remainder)
  );

  // (Y + n_ci) mod K, skipped for common sets, whose offset is 0
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OffsetW-1:0] offset_quotient;  // only the remainder is needed
  /* verilator lint_on UNUSEDSIGNAL */

  cal_serial_divider #(
      .DividendW(OffsetW),
      .DivisorW (NCceW)
  ) u_offset (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (launch && !common && !reuse_offset),
      .dividend (offset),
      .divisor  (k),
      .busy     (offset_busy),
      .last     (offset_last),
      .quotient (offset_quotient),
      .remainder(offset_remainder)
  );

  assign busy = quotient_busy || offset_busy;

  // N mod (L * Mmax) = (K mod Mmax) * L + (N mod L)
  assign remainder = (SpanW'(quotient_remainder) << Level) | low_bits_q;

  always_ff @(posedge clk) begin
    if (launch) begin
      span_q     <= span;
      low_bits_q <= n_cce[SpanW-1:0] & SpanW'((1 << Level) - 1);
      minus_k_q  <= minus_k;
      last_m_q   <= m - 1'b1;
      if (common) begin
        offset_mod_q         <= '0;
        offset_mod_minus_k_q <= minus_k;
      end
    end
    if (quotient_last) begin
      remainder_q            <= remainder;
      remainder_minus_span_q <= {1'b0, remainder} - {1'b0, span_q};
    end
    if (offset_last) begin
      offset_mod_q         <= offset_remainder;
      offset_mod_minus_k_q <= CandW'(offset_remainder) + minus_k_q;
    end
  end

  // The quotient is read straight from the divider, whose last shift lands with its last cycle
  assign level_const.offset_mod = offset_mod_q;
  assign level_const.offset_mod_minus_k = offset_mod_minus_k_q;
  assign level_const.minus_k = minus_k_q;
  assign level_const.quotient = quotient;
  assign level_const.remainder = remainder_q;
  assign level_const.remainder_minus_span = remainder_minus_span_q;
  assign level_const.last_m = last_m_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> m <= m_max);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
`endif

endmodule
