// Proof top: free configuration, watched items and neighbour choices around the harness
module cal_formal_top
  import cal_pkg::*;
#(
    parameter int unsigned MaxPlanSets   = 3,
    parameter int unsigned MaxSymbols    = 2,
    parameter int unsigned MaxNCce       = 16,
    parameter int unsigned UsedSets      = NumSets,
    parameter int unsigned MaxPlans      = 4,
    parameter bit          ReadyStore    = 1'b0,
    parameter bit          Eager         = 1'b0,
    parameter bit          AllItems      = 1'b0,
    parameter bit          SingleSize    = 1'b0,
    parameter int unsigned ItemOccasions = MaxOccasions,
    parameter int unsigned ItemVids      = MaxVariants
) (
    input logic                                  clk,
    input logic     [          1:0][CandLimitW-1:0] cand_limit,
    input logic     [          1:0][   CceCntW-1:0] cce_limit,
    input logic     [NumCoresets-1:0][     NCceW-1:0] coreset_n_cce,
    input set_row_t [    NumSets-1:0]               set_rows,
    input logic     [    NumSets-1:0][1:0][DciW-1:0] carrier_sizes,
    input logic                                  plan_go,
    input logic     [    NumSets-1:0]            plan_sets,
    input logic     [    NumSets-1:0]            plan_sets1,
    input logic                                  row_go,
    input logic                                  desc_go,
    input logic                                  cand_go,
    input logic                                  cand_done,
    input logic     [     LevelW-1:0]            cand_level,
    input logic     [       CceW-1:0]            cand_start,
    input logic     [MaxVariants-1:0]            cand_vids,
    input logic                                  pend_go,
    input logic                                  free_go,
    input logic     [       OccW-1:0]            watch_occasion,
    input logic     [     LevelW-1:0]            watch_level,
    input logic     [       CceW-1:0]            watch_start,
    input logic     [       VidW-1:0]            watch_vid,
    input logic     [       CceW-1:0]            watch_cce
);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // The tables and the watched node and CCE stay put for the whole trace. A swap between plans is
  // left out because it only adds free bits to every step.
  localparam int unsigned HeldW = 2 * CandLimitW + 2 * CceCntW + NumCoresets * NCceW + $bits(
      set_rows
  ) + $bits(
      carrier_sizes
  ) + OccW + LevelW + CceW + VidW + CceW;

  logic [HeldW-1:0] held;
  logic [HeldW-1:0] last_held;

  assign held = {
    cand_limit,
    cce_limit,
    coreset_n_cce,
    set_rows,
    carrier_sizes,
    watch_occasion,
    watch_level,
    watch_start,
    watch_vid,
    watch_cce
  };

  always_ff @(posedge clk) begin
    last_held <= held;
  end

  always_comb begin
    assume (32'(watch_level) < NumLevels);
    assume (watch_start < CceW'(16));
    assume ((watch_start & CceW'(level_size(watch_level) - 1'b1)) == '0);
    assume (watch_cce < CceW'(16));
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume (held == last_held);
    end
  end

  // Plans taken so far
  logic [2:0] plans;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plans <= '0;
    end else if (u_harness.accept && plans != '1) begin
      plans <= plans + 1'b1;
    end
  end

  always_comb begin
    if (32'(plans) >= MaxPlans) begin
      assume (!plan_go);
    end
  end

  // Sets from UsedSets on stay disabled
  always_comb begin
    for (int unsigned set = UsedSets; set < NumSets; set++) begin
      assume (!set_rows[set].enable);
    end
  end

  // Optionally one DCI size per set and carrier, so that the variants fit the checked items
  always_comb begin
    if (SingleSize) begin
      for (int unsigned set = 0; set < NumSets; set++) begin
        assume (set_rows[set].dci_size1 == '0 && carrier_sizes[set][1] == '0);
      end
    end
  end

  // Optionally the store, hash engine and emitter never stall, and plans and candidates come
  // without gaps. This takes their timing out of the search.
  always_comb begin
    if (ReadyStore) begin
      assume (row_go && desc_go && pend_go);
    end
    if (Eager) begin
      assume (cand_go && (plan_go || 32'(plans) >= MaxPlans));
    end
  end

  cal_formal_harness #(
      .MaxPlanSets  (MaxPlanSets),
      .MaxSymbols   (MaxSymbols),
      .MaxNCce      (MaxNCce),
      .AllItems     (AllItems),
      .ItemOccasions(ItemOccasions),
      .ItemCces     (MaxNCce),
      .ItemVids     (ItemVids)
  ) u_harness (
      .clk           (clk),
      .rst_n         (rst_n),
      .cand_limit    (cand_limit),
      .cce_limit     (cce_limit),
      .coreset_n_cce (coreset_n_cce),
      .set_rows      (set_rows),
      .carrier_sizes (carrier_sizes),
      .plan_go       (plan_go),
      .plan_sets     (plan_sets),
      .plan_sets1    (plan_sets1),
      .row_go        (row_go),
      .desc_go       (desc_go),
      .cand_go       (cand_go),
      .cand_done     (cand_done),
      .cand_level    (cand_level),
      .cand_start    (cand_start),
      .cand_vids     (cand_vids),
      .pend_go       (pend_go),
      .free_go       (free_go),
      .watch_occasion(watch_occasion),
      .watch_level   (watch_level),
      .watch_start   (watch_start),
      .watch_vid     (watch_vid),
      .watch_cce     (watch_cce)
  );

endmodule
