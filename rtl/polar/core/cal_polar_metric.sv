// Polar decoder path metrics, zero-node penalties, stops and winner
//
// Zero rows add the negative parts of their f or g values to the metrics through a short
// pipeline: the negative values are picked in the execute cycle, summed in the next, and
// subtracted from the metric with saturation in the one after. A one-value row (a frozen leaf)
// skips the tree and lands a cycle earlier, which a leaf right after it needs. A decision step
// replaces the metrics with the new list's.
module cal_polar_metric #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    localparam int unsigned NumPaths = Cfg.ListSize,
    localparam int unsigned NumPe = Cfg.PePerPath,
    localparam int unsigned IntW = Cfg.IntBits,
    localparam int unsigned MetricW = Cfg.MetricBits,
    localparam int unsigned LimitW = Cfg.LimitBits,
    localparam int unsigned PathW = $clog2(NumPaths),
    localparam int unsigned ElemW = cal_polar_core_pkg::elem_bits(Cfg.PePerPath)
) (
    input logic clk,
    input logic rst_n,

    input logic start,

    // Values of a zero row, from the processing elements
    input  logic                                     pen_valid,
    input  logic                                     pen_single,
    input  logic [   ElemW-1:0]                      pen_count,
    input  logic [NumPaths-1:0]                      pen_path,
    input  logic [NumPaths-1:0][NumPe-1:0][IntW-1:0] pen_value,
    output logic                                     pen_busy,

    // New list of a decision step
    input logic                             copy_valid,
    input logic [NumPaths-1:0][MetricW-1:0] copy_metric,

    output logic [NumPaths-1:0][MetricW-1:0] metric,

    // Stops, from flops
    input  logic [NumPaths-1:0] live,
    input  logic [NumPaths-1:0] pass,
    input  logic [  LimitW-1:0] limit,
    output logic                crc_fail,
    output logic                limit_fail,

    // Winner: the passing live path of lowest metric, lowest slot among equals
    input  logic               win_start,
    output logic               win_valid,
    output logic [  PathW-1:0] win_slot,
    output logic [MetricW-1:0] win_metric,
    output logic               win_above
);

  localparam int unsigned PenaltyW = cal_polar_core_pkg::penalty_bits(Cfg.PePerPath, Cfg.IntBits);
  localparam logic [MetricW-1:0] MetricMax = '1;
  localparam int unsigned HalfPaths = NumPaths / 2;

  typedef struct packed {
    logic               valid;
    logic [PathW-1:0]   slot;
    logic [MetricW-1:0] metric;
  } entry_t;

  // Negative values are kept as they are, and the metric subtracts their sum
  localparam int unsigned SumW = PenaltyW + 1;
  localparam int unsigned TotalW = MetricW + 2;

  logic                                       part_valid;
  logic [NumPaths-1:0][  NumPe-1:0][IntW-1:0] part;
  logic                                       single_valid;
  logic [NumPaths-1:0][   IntW-1:0]           single;
  logic                                       sum_valid;
  logic [NumPaths-1:0][   SumW-1:0]           sum;

  logic [NumPaths-1:0][  NumPe-1:0][IntW-1:0] part_next;
  logic [NumPaths-1:0][   IntW-1:0]           single_next;
  logic [NumPaths-1:0][   SumW-1:0]           sum_next;
  logic [NumPaths-1:0][MetricW-1:0]           metric_next;

  // Execute cycle: the negative values of the row, or the one value of a frozen leaf
  always_comb begin
    for (int p = 0; p < NumPaths; p++) begin
      single_next[p] = pen_value[p][0][IntW-1] ? pen_value[p][0] : '0;
      for (int e = 0; e < NumPe; e++) begin
        part_next[p][e] = (pen_value[p][e][IntW-1] && ElemW'(e) < pen_count) ? pen_value[p][e] : '0;
      end
    end
  end

  // Row sums
  always_comb begin
    for (int p = 0; p < NumPaths; p++) begin
      sum_next[p] = '0;
      for (int e = 0; e < NumPe; e++) begin
        sum_next[p] = sum_next[p] + SumW'($signed(part[p][e]));
      end
    end
  end

  // Saturating adds
  always_comb begin
    for (int p = 0; p < NumPaths; p++) begin
      logic signed [  SumW-1:0] negative;
      logic signed [TotalW-1:0] total;
      negative = (sum_valid ? sum[p] : '0) + (single_valid ? SumW'($signed(single[p])) : '0);
      total = $signed({2'b00, metric[p]}) - TotalW'(negative);
      metric_next[p] = (total > TotalW'(MetricMax)) ? MetricMax : total[MetricW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid   <= 1'b0;
      single_valid <= 1'b0;
      sum_valid    <= 1'b0;
      metric       <= '0;
    end else if (start) begin
      part_valid   <= 1'b0;
      single_valid <= 1'b0;
      sum_valid    <= 1'b0;
      metric       <= '0;
    end else begin
      part_valid   <= pen_valid && !pen_single;
      single_valid <= pen_valid && pen_single;
      sum_valid    <= part_valid;
      if (copy_valid) begin
        metric <= copy_metric;
      end else if (sum_valid || single_valid) begin
        for (int p = 0; p < NumPaths; p++) begin
          if (live[p]) begin
            metric[p] <= metric_next[p];
          end
        end
      end
    end
  end

  // Penalty data, no reset
  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPaths; p++) begin
      if (pen_valid && pen_path[p]) begin
        if (pen_single) begin
          single[p] <= single_next[p];
        end else begin
          part[p] <= part_next[p];
        end
      end
      if (part_valid) begin
        sum[p] <= sum_next[p];
      end
    end
  end

  assign pen_busy = part_valid || single_valid || sum_valid;

  // Stops
  always_comb begin
    logic [NumPaths-1:0] above;
    for (int p = 0; p < NumPaths; p++) begin
      above[p] = metric[p] > MetricW'(limit);
    end
    crc_fail   = (pass & live) == '0;
    limit_fail = limit != '0 && (above | ~live) == '1;
  end

  // Winner in two cycles: the best of each half of the slots, then the last compare
  function automatic entry_t better(entry_t low, entry_t high);
    return (low.valid && (!high.valid || low.metric <= high.metric)) ? low : high;
  endfunction

  function automatic entry_t best_of(entry_t [HalfPaths-1:0] group);
    entry_t [HalfPaths-1:0] level;
    level = group;
    for (int span = 1; span < HalfPaths; span *= 2) begin
      for (int k = 0; k + span < HalfPaths; k += 2 * span) begin
        level[k] = better(level[k], level[k+span]);
      end
    end
    return level[0];
  endfunction

  entry_t [NumPaths-1:0] entries;
  entry_t [         1:0] halves;
  entry_t [         1:0] halves_next;
  entry_t                best;
  logic                  halves_valid;

  for (genvar p = 0; p < NumPaths; p++) begin : g_entry
    assign entries[p] = '{valid: live[p] && pass[p], slot: PathW'(p), metric: metric[p]};
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    assign halves_next[h] = best_of(entries[HalfPaths*h+:HalfPaths]);
  end
  assign best = better(halves[0], halves[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halves_valid <= 1'b0;
      win_valid    <= 1'b0;
      halves       <= '0;
      win_slot     <= '0;
      win_metric   <= '0;
      win_above    <= 1'b0;
    end else begin
      halves_valid <= win_start;
      win_valid    <= halves_valid;
      if (win_start) begin
        halves <= halves_next;
      end
      if (halves_valid) begin
        win_slot   <= best.slot;
        win_metric <= best.metric;
        win_above  <= limit != '0 && best.metric > MetricW'(limit);
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) copy_valid |-> !pen_busy);
  assert property (@(posedge clk) disable iff (!rst_n) halves_valid |-> best.valid);

  // The penalty adder holds a row sum or a frozen leaf's value, not both. The schedule never
  // issues a one-value row in the cycle after a zero row of several values, because the node after
  // such a row is at stage 2 or above.
  assert property (@(posedge clk) disable iff (!rst_n) !(sum_valid && single_valid));
`endif

endmodule
