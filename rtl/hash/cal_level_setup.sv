// Per-level constants of the set-up pipeline: (Y + n_ci) mod K and the floor-term step
//
// Both reductions are restoring divisions with one dividend bit per pipeline stage. Each stage
// has a single subtractor and registers the trial value, the difference and the borrow side by
// side, and the next stage picks its partial remainder with that registered borrow (Omura's
// conditional correction). The division of K by Mmax runs in the last NCceW - Level stages, so
// both results leave the last stage together.
module cal_level_setup #(
    parameter int unsigned Level = 0
) (
    input logic clk,
    input logic [cal_hash_pkg::SetupSteps-1:0] load,
    input logic [cal_hash_pkg::SetupSteps-1:0] offset_bit,
    input logic [cal_hash_pkg::SetupSteps:0][cal_pkg::NCceW-1:0] n_cce,
    input logic [cal_hash_pkg::SetupSteps:0][cal_pkg::MW-1:0] m_max,
    input logic [cal_pkg::MW-1:0] last_m,
    output cal_hash_pkg::level_const_t level_const
);

  import cal_pkg::*;
  import cal_hash_pkg::*;

  localparam int unsigned Steps = SetupSteps;
  localparam int unsigned KW = NCceW - Level;
  localparam int unsigned RemW = KW - 1;
  localparam int unsigned QuotStart = Steps - KW;
  localparam int unsigned QuotRemW = MW - 1;

  // (Y + n_ci) mod K
  logic [Steps-1:0][RemW-1:0] sum_q;
  logic [Steps-1:0][RemW-1:0] diff_q;
  logic [Steps-1:0]           below_q;

  for (genvar s = 0; s < Steps; s++) begin : g_offset
    logic [RemW-1:0] partial;
    logic [  KW-1:0] trial;
    logic [  KW-1:0] k;
    logic [    KW:0] diff;

    if (s == 0) begin : g_first
      assign partial = '0;
    end else begin : g_next
      assign partial = below_q[s-1] ? sum_q[s-1] : diff_q[s-1];
    end

    assign trial = {partial, offset_bit[s]};
    assign k = KW'(n_cce[s] >> Level);
    assign diff = {1'b0, trial} - {1'b0, k};

    always_ff @(posedge clk) begin
      if (load[s]) begin
        sum_q[s]   <= trial[RemW-1:0];
        diff_q[s]  <= diff[RemW-1:0];
        below_q[s] <= diff[KW];
      end
    end
  end

  // floor(K / Mmax) and K mod Mmax, MSB of K first
  logic [Steps-1:QuotStart][QuotRemW-1:0] quot_sum_q;
  logic [Steps-1:QuotStart][QuotRemW-1:0] quot_diff_q;
  logic [Steps-1:QuotStart]               quot_below_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Stage s holds the s - QuotStart digits found so far, zero-extended here
  logic [Steps-1:QuotStart][      KW-1:0] digits;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = QuotStart; s < Steps; s++) begin : g_quotient
    logic [QuotRemW-1:0] partial;
    logic [      MW-1:0] trial;
    logic [        MW:0] diff;

    if (s == QuotStart) begin : g_first
      assign partial   = '0;
      assign digits[s] = '0;
    end else begin : g_next
      logic [s-QuotStart-1:0] digits_q;

      assign partial   = quot_below_q[s-1] ? quot_sum_q[s-1] : quot_diff_q[s-1];
      assign digits[s] = KW'(digits_q);

      always_ff @(posedge clk) begin
        if (load[s]) begin
          digits_q <= (s - QuotStart)'({digits[s-1], !quot_below_q[s-1]});
        end
      end
    end

    assign trial = {partial, n_cce[s][Steps-1-s+Level]};
    assign diff  = {1'b0, trial} - {1'b0, m_max[s]};

    always_ff @(posedge clk) begin
      if (load[s]) begin
        quot_sum_q[s]   <= trial[QuotRemW-1:0];
        quot_diff_q[s]  <= diff[QuotRemW-1:0];
        quot_below_q[s] <= diff[MW];
      end
    end
  end

  // Level constants from the last stage. N mod (L * Mmax) = (K mod Mmax) * L + (N mod L).
  logic [    RemW-1:0] offset_mod;
  logic [QuotRemW-1:0] quot_remainder;
  logic [   SpanW-1:0] remainder;
  logic [   SpanW-1:0] span;
  logic [   NCceW-1:0] k;

  assign offset_mod = below_q[Steps-1] ? sum_q[Steps-1] : diff_q[Steps-1];
  assign quot_remainder = quot_below_q[Steps-1] ? quot_sum_q[Steps-1] : quot_diff_q[Steps-1];
  assign remainder = (SpanW'(quot_remainder) << Level)
      | (n_cce[Steps][SpanW-1:0] & SpanW'((1 << Level) - 1));
  assign span = SpanW'(m_max[Steps]) << Level;
  assign k = n_cce[Steps] >> Level;

  assign level_const.offset_mod = NCceW'(offset_mod);
  assign level_const.offset_mod_minus_k = CandW'(offset_mod) - CandW'(k);
  assign level_const.minus_k = CandW'(0) - CandW'(k);
  assign level_const.quotient = NCceW'({digits[Steps-1], !quot_below_q[Steps-1]});
  assign level_const.remainder = remainder;
  assign level_const.remainder_minus_span = {1'b0, remainder} - {1'b0, span};
  assign level_const.last_m = last_m;

endmodule
