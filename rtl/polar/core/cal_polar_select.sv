// Polar decoder list selection: L paths to 2L candidates, the best L kept
//
// Every live path offers two candidates, c = 2p + b, and we keep the L that come first by metric
// and then by c (L = 8 in the shipped build). The first stage forms the candidate metrics and
// compares every pair. The second stage counts for each candidate how many others come first (its
// rank), keeps those of rank below L and packs them into the new slots in candidate order.
module cal_polar_select #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    localparam int unsigned NumPaths = Cfg.ListSize,
    localparam int unsigned IntW = Cfg.IntBits,
    localparam int unsigned MetricW = Cfg.MetricBits,
    localparam int unsigned PathW = $clog2(NumPaths)
) (
    input logic clk,
    input logic rst_n,

    // One decision step, at most one every three cycles
    input logic                             in_valid,
    input logic [NumPaths-1:0]              in_live,
    input logic [NumPaths-1:0][MetricW-1:0] in_metric,
    input logic [NumPaths-1:0][   IntW-1:0] in_llr,

    // New list, two cycles after in_valid, by new slot
    output logic                             out_valid,
    output logic [NumPaths-1:0]              out_live,
    output logic [NumPaths-1:0][  PathW-1:0] out_parent,
    output logic [NumPaths-1:0]              out_bit,
    output logic [NumPaths-1:0][MetricW-1:0] out_metric
);

  localparam int unsigned NumCand = 2 * NumPaths;
  localparam int unsigned CandW = $clog2(NumCand);
  localparam int unsigned NumPairs = NumCand * (NumCand - 1) / 2;
  localparam int unsigned MagW = IntW - 1;
  localparam int unsigned TreeW = 1 << $clog2(MetricW + 1);

  // Place of pair (i, j), i < j, in the upper triangle, row by row
  function automatic int unsigned pair_index(int unsigned i, int unsigned j);
    return i * NumCand - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // The bits of a word sorted, ones first, by an odd-even merge network. Bit k of the result is
  // set when the word holds more than k ones. We count this way rather than with adders because
  // the network is only AND and OR gates with small fan-out, which synthesis cannot stretch into
  // ripple chains.
  function automatic logic [NumCand-1:0] sort_ones(logic [NumCand-1:0] bits);
    logic [NumCand-1:0] word;
    word = bits;
    for (int p = 1; p < NumCand; p *= 2) begin
      for (int k = p; k >= 1; k /= 2) begin
        for (int j = k % p; j + k < NumCand; j += 2 * k) begin
          for (int i = 0; i < k && i + j + k < NumCand; i++) begin
            if ((i + j) / (2 * p) == (i + j + k) / (2 * p)) begin
              logic high;
              logic low;
              high = word[i+j] | word[i+j+k];
              low = word[i+j] & word[i+j+k];
              word[i+j] = high;
              word[i+j+k] = low;
            end
          end
        end
      end
    end
    return word;
  endfunction

  // Comparison left <= right as a tree of (less, equal) pairs over bit groups
  function automatic logic no_greater(logic [MetricW:0] left, logic [MetricW:0] right);
    logic [TreeW-1:0] less;
    logic [TreeW-1:0] equal;
    less = '0;
    equal = '1;
    less[MetricW:0] = ~left & right;
    equal[MetricW:0] = ~(left ^ right);
    for (int span = 1; span < TreeW; span *= 2) begin
      for (int k = 0; k < TreeW; k += 2 * span) begin
        less[k]  = less[k+span] | (equal[k+span] & less[k]);
        equal[k] = equal[k+span] & equal[k];
      end
    end
    return less[0] | equal[0];
  endfunction

  // Sum of a metric and an LLR magnitude with a carry in, as a parallel prefix
  function automatic logic [MetricW:0] add_wide(logic [MetricW-1:0] metric, logic [MagW-1:0] addend,
                                                logic carry);
    logic [MetricW-1:0] other;
    logic [MetricW-1:0] generate_bits;
    logic [MetricW-1:0] propagate;
    logic [MetricW-1:0] group_generate;
    logic [MetricW-1:0] group_propagate;
    logic [MetricW-1:0] sum;
    other = MetricW'(addend);
    generate_bits = metric & other;
    propagate = metric ^ other;
    group_generate = generate_bits;
    group_generate[0] = generate_bits[0] | (propagate[0] & carry);
    group_propagate = propagate;
    for (int span = 1; span < MetricW; span *= 2) begin
      for (int k = MetricW - 1; k >= span; k--) begin
        group_generate[k]  = group_generate[k] | (group_propagate[k] & group_generate[k-span]);
        group_propagate[k] = group_propagate[k] & group_propagate[k-span];
      end
    end
    sum = propagate ^ {group_generate[MetricW-2:0], carry};
    return {group_generate[MetricW-1], sum};
  endfunction

  // Metric of the child against the hard decision, before and after the clamp
  logic [NumPaths-1:0][  MetricW:0] sum;
  logic [NumPaths-1:1]              saturated;
  logic [NumPaths-1:0][MetricW-1:0] penalized;
  logic [NumPaths-1:0]              hard;

  for (genvar p = 0; p < NumPaths; p++) begin : g_path
    logic [MetricW:0] sum_positive;
    logic [MetricW:0] sum_negative;

    // Both signs are added ahead of the sign bit, which drives many selects and settles late.
    // For lambda < 0, |lambda| is the ones' complement of the low bits plus one.
    assign hard[p] = in_llr[p][IntW-1];
    assign sum_positive = add_wide(in_metric[p], in_llr[p][MagW-1:0], 1'b0);
    assign sum_negative = add_wide(in_metric[p], ~in_llr[p][MagW-1:0], 1'b1);
    assign sum[p] = hard[p] ? sum_negative : sum_positive;
    if (p > 0) begin : g_saturated
      assign saturated[p] = sum[p][MetricW] || (&sum[p][MetricW-1:0]);
    end
    assign penalized[p] = sum[p][MetricW] ? '1 : sum[p][MetricW-1:0];
  end

  // Pairwise order: bit set when i comes before j, dead candidates last. Two paths give four
  // metric pairs, and the sign bits pick among them, so the hard-decision muxes stay off the
  // compare path. Sums are compared before the clamp, which changes the order only where the
  // right side reaches the clamp, and then the left side is never above it.
  logic [NumPairs-1:0] ahead;

  for (genvar p = 0; p < NumPaths; p++) begin : g_first
    // Bit 0 comes first unless lambda < 0, or both metrics sit at the clamp
    assign ahead[pair_index(2*p, 2*p+1)] = !hard[p] || (&in_metric[p]);

    for (genvar q = p + 1; q < NumPaths; q++) begin : g_second
      logic [1:0][1:0] lower;

      assign lower[0][0] = no_greater({1'b0, in_metric[p]}, {1'b0, in_metric[q]});
      assign lower[0][1] = no_greater({1'b0, in_metric[p]}, sum[q]);
      assign lower[1][0] = no_greater(sum[p], {1'b0, in_metric[q]}) || (&in_metric[q]);
      assign lower[1][1] = no_greater(sum[p], sum[q]) || saturated[q];

      for (genvar b = 0; b < 2; b++) begin : g_bit_p
        for (genvar d = 0; d < 2; d++) begin : g_bit_q
          logic against_p;
          logic against_q;

          assign against_p = hard[p] ^ (b == 1);
          assign against_q = hard[q] ^ (d == 1);
          assign ahead[pair_index(2*p+b, 2*q+d)] = !in_live[q] || lower[against_p][against_q];
        end
      end
    end
  end

  // First stage registers. Metrics and sums of dead paths are held.
  logic                             stage_valid;
  logic [NumPaths-1:0]              stage_live;
  logic [NumPairs-1:0]              stage_ahead;
  logic [NumPaths-1:0]              stage_hard;
  logic [NumPaths-1:0][MetricW-1:0] stage_base;
  logic [NumPaths-1:0][MetricW-1:0] stage_penalized;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_live  <= in_live;
      stage_ahead <= ahead;
    end
  end

  for (genvar p = 0; p < NumPaths; p++) begin : g_stage_path
    always_ff @(posedge clk) begin
      if (in_valid && in_live[p]) begin
        stage_hard[p]      <= hard[p];
        stage_base[p]      <= in_metric[p];
        stage_penalized[p] <= penalized[p];
      end
    end
  end

  // Candidate metrics
  logic [NumCand-1:0][MetricW-1:0] stage_metric;

  for (genvar p = 0; p < NumPaths; p++) begin : g_candidate
    assign stage_metric[2*p]   = stage_hard[p] ? stage_penalized[p] : stage_base[p];
    assign stage_metric[2*p+1] = stage_hard[p] ? stage_base[p] : stage_penalized[p];
  end

  // Ranks and the kept set
  logic [NumCand-1:0] keep;

  for (genvar i = 0; i < NumCand; i++) begin : g_rank
    logic [ NumCand-1:0] beaten;
    logic [NumPaths-1:0] sorted;

    for (genvar j = 0; j < NumCand; j++) begin : g_other
      if (j < i) begin : g_lower
        assign beaten[j] = stage_ahead[pair_index(j, i)];
      end else if (j > i) begin : g_upper
        assign beaten[j] = !stage_ahead[pair_index(i, j)];
      end else begin : g_self
        assign beaten[j] = 1'b0;
      end
    end

    // Kept when fewer than L candidates come first
    assign sorted  = NumPaths'(sort_ones(beaten));
    assign keep[i] = stage_live[i/2] && !sorted[NumPaths-1];
  end

  // New slot of each kept candidate: the kept candidates below it
  logic [NumPaths-1:0][NumCand-1:0] pick;

  for (genvar i = 0; i < NumCand; i++) begin : g_slot
    localparam logic [NumCand-1:0] Below = (NumCand'(1) << i) - 1'b1;
    logic [NumPaths-1:0] sorted;

    // Slot s when exactly s kept candidates lie below
    assign sorted = NumPaths'(sort_ones(keep & Below));
    assign pick[0][i] = keep[i] && !sorted[0];

    for (genvar s = 1; s < NumPaths; s++) begin : g_pick
      assign pick[s][i] = keep[i] && sorted[s-1] && !sorted[s];
    end
  end

  // Packing into the new slots
  logic [NumPaths-1:0]              live_next;
  logic [NumPaths-1:0][  PathW-1:0] parent_next;
  logic [NumPaths-1:0]              bit_next;
  logic [NumPaths-1:0][MetricW-1:0] metric_next;

  always_comb begin
    for (int s = 0; s < NumPaths; s++) begin
      live_next[s] = |pick[s];
      parent_next[s] = '0;
      bit_next[s] = 1'b0;
      metric_next[s] = '0;
      for (int c = 0; c < NumCand; c++) begin
        logic [CandW-1:0] cand;
        cand = CandW'(c);
        parent_next[s] = parent_next[s] | ({PathW{pick[s][c]}} & cand[CandW-1:1]);
        bit_next[s] = bit_next[s] | (pick[s][c] & cand[0]);
        metric_next[s] = metric_next[s] | ({MetricW{pick[s][c]}} & stage_metric[c]);
      end
    end
  end

  // Output registers, unused slots held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_live  <= '0;
    end else begin
      out_valid <= stage_valid;
      if (stage_valid) begin
        out_live <= live_next;
      end
    end
  end

  for (genvar s = 0; s < NumPaths; s++) begin : g_out
    always_ff @(posedge clk) begin
      if (stage_valid && live_next[s]) begin
        out_parent[s] <= parent_next[s];
        out_bit[s]    <= bit_next[s];
        out_metric[s] <= metric_next[s];
      end
    end
  end

`ifndef SYNTHESIS
  // Inputs: one step in three cycles, live slots a prefix with slot 0 live, LLRs in range
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid ##1 !in_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid |-> in_live[0] && ((in_live & (in_live + 1'b1)) == '0));

  for (genvar p = 0; p < NumPaths; p++) begin : g_input_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_valid && in_live[p] |-> in_llr[p] != {1'b1, {(IntW - 1) {1'b0}}});
  end

  // The step's inputs, two cycles back
  logic [NumPaths-1:0] check_live[2];
  logic [NumPaths-1:0][MetricW-1:0] check_metric[2];

  int unsigned check_kept;
  int unsigned check_out;

  always_comb begin
    check_kept = 0;
    check_out  = 0;
    for (int p = 0; p < NumPaths; p++) begin
      check_kept += 2 * int'(check_live[1][p]);
      check_out += int'(out_live[p]);
    end
    if (check_kept > NumPaths) check_kept = NumPaths;
  end

  always_ff @(posedge clk) begin
    check_live[0]   <= in_live;
    check_live[1]   <= check_live[0];
    check_metric[0] <= in_metric;
    check_metric[1] <= check_metric[0];
  end

  // Outputs: two cycles after the step, a prefix of min(L, 2 live) slots
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##2 out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, 2));
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid |-> out_live[0] && ((out_live & (out_live + 1'b1)) == '0));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> check_out == check_kept);

  // Kept candidates come from live parents, in candidate order, with metrics no lower
  for (genvar s = 0; s < NumPaths; s++) begin : g_output_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_valid && out_live[s] |-> check_live[1][out_parent[s]]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_valid && out_live[s] |-> out_metric[s] >= check_metric[1][out_parent[s]]);
    if (s > 0) begin : g_order
      assert property (@(posedge clk) disable iff (!rst_n)
                       out_valid && out_live[s] |->
                       {out_parent[s], out_bit[s]} > {out_parent[s-1], out_bit[s-1]});
    end
  end

  // Slots outside a step's new list hold, as do all slots between steps. Case equality keeps
  // flops that were never loaded from failing the check.
  for (genvar s = 0; s < NumPaths; s++) begin : g_hold_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(stage_valid && live_next[s]) |=> out_parent[s] === $past(
        out_parent[s]
    ) && out_bit[s] === $past(
        out_bit[s]
    ) && out_metric[s] === $past(
        out_metric[s]
    ));
  end

  // Tie at the cut. No kept metric is above a dropped one, so a kept and a dropped candidate of
  // equal metric mean that the L-th and the (L+1)-th are equal.
  logic tie_at_cut;

  always_comb begin
    tie_at_cut = 1'b0;
    for (int i = 0; i < NumCand; i++) begin
      for (int j = 0; j < NumCand; j++) begin
        if (keep[i] && stage_live[j/2] && !keep[j] && stage_metric[i] == stage_metric[j]) begin
          tie_at_cut = 1'b1;
        end
      end
    end
  end

  cov_select_tie_last: cover property (@(posedge clk) disable iff (!rst_n)
                                       stage_valid && tie_at_cut);
`endif

endmodule
