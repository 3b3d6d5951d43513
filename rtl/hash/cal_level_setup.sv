// Per-level constants of the set-up pipeline: (Y + n_ci) mod K and the floor-term step
//
// The kept Y mod K plus n_ci stays below 8K, so conditional subtractions of 4K, 2K and K bring
// it below K. Each of them has a single subtractor and registers the trial value, the difference
// and the borrow side by side, and the next stage picks with that registered borrow (Omura's
// conditional correction). K is divided by Mmax in the last NCceW - Level stages, one bit of K
// a stage, so both results leave the last stage together.
module cal_level_setup #(
    parameter int unsigned Level = 0
) (
    input logic clk,
    input logic prep_load,
    input logic [cal_hash_pkg::SetupSteps-1:0] load,
    input logic [cal_pkg::NCceW-Level-2:0] kept_mod,
    input logic [cal_pkg::CellW-1:0] n_ci,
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
  localparam int unsigned Folds = 3;

  // Kept remainder plus n_ci
  logic [KW-1:0] start_q;

  always_ff @(posedge clk) begin
    if (prep_load) begin
      start_q <= KW'(kept_mod) + KW'(n_ci);
    end
  end

  // Conditional subtractions of 4K, 2K and K
  logic [Folds-1:0][KW-1:0] fold_sum_q;
  logic [Folds-1:0][KW-1:0] fold_diff_q;
  logic [Folds-1:0]         fold_below_q;

  for (genvar f = 0; f < Folds; f++) begin : g_fold
    logic [KW-1:0] partial;
    logic [KW+2:0] subtrahend;
    logic [KW+2:0] diff;

    if (f == 0) begin : g_first
      assign partial = start_q;
    end else begin : g_next
      assign partial = fold_below_q[f-1] ? fold_sum_q[f-1] : fold_diff_q[f-1];
    end

    assign subtrahend = (KW + 3)'(n_cce[f] >> Level) << (Folds - 1 - f);
    assign diff = (KW + 3)'(partial) - subtrahend;

    always_ff @(posedge clk) begin
      if (load[f]) begin
        fold_sum_q[f]   <= partial;
        fold_diff_q[f]  <= diff[KW-1:0];
        fold_below_q[f] <= diff[KW+2];
      end
    end
  end

  // The folded sum rides along to the last stage
  logic [Steps-1:Folds][RemW-1:0] offset_q;

  for (genvar s = Folds; s < Steps; s++) begin : g_carry
    logic [RemW-1:0] previous;

    if (s == Folds) begin : g_pick
      assign previous = fold_below_q[Folds-1] ? fold_sum_q[Folds-1][RemW-1:0]
          : fold_diff_q[Folds-1][RemW-1:0];
    end else begin : g_pass
      assign previous = offset_q[s-1];
    end

    always_ff @(posedge clk) begin
      if (load[s]) begin
        offset_q[s] <= previous;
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

  assign offset_mod = offset_q[Steps-1];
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
