// Clock-enable controller for the six gated units
//
// Each enable is a flop that rises the cycle before a unit's input becomes valid and falls once
// the unit reports idle with nothing aimed at it. Units that pass pulses to one another are
// chained, so a consumer is always clocked whenever its producer is.
module cal_power (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [cal_pkg::NumGatedUnits-1:0]    unit_idle,
    input  logic                                 wake_store,
    input  logic                                 wake_hash,
    input  logic                                 wake_budget,
    input  logic                                 wake_feedback,
    output logic [cal_pkg::NumGatedUnits-1:0]    unit_clk_en
);

  import cal_pkg::*;

  logic store_next;
  logic hash_next;
  logic tracker_next;
  logic budget_next;
  logic emitter_next;
  logic feedback_next;
  logic [NumGatedUnits-1:0] enable_next;

  // Wake and hold terms
  assign store_next = wake_store || !unit_idle[UnitStore];
  assign budget_next = wake_budget || !unit_idle[UnitBudget] || !unit_idle[UnitTracker]
      || !unit_idle[UnitEmitter];
  assign hash_next = wake_hash || budget_next || !unit_idle[UnitHash];
  assign tracker_next = budget_next || !unit_idle[UnitTracker];
  assign feedback_next = wake_feedback || budget_next || hash_next || store_next
      || !unit_idle[UnitFeedback];
  assign emitter_next = budget_next || feedback_next || !unit_idle[UnitEmitter];

  always_comb begin
    enable_next = '0;
    enable_next[UnitStore] = store_next;
    enable_next[UnitHash] = hash_next;
    enable_next[UnitTracker] = tracker_next;
    enable_next[UnitBudget] = budget_next;
    enable_next[UnitEmitter] = emitter_next;
    enable_next[UnitFeedback] = feedback_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_clk_en <= '1;
    end else begin
      unit_clk_en <= enable_next;
    end
  end

`ifndef SYNTHESIS
  // A producer is never clocked without the units it feeds pulses to
  assert property (@(posedge clk) disable iff (!rst_n)
                   unit_clk_en[UnitBudget] |-> unit_clk_en[UnitTracker] && unit_clk_en[UnitHash]
                   && unit_clk_en[UnitEmitter] && unit_clk_en[UnitFeedback]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   unit_clk_en[UnitStore] |-> unit_clk_en[UnitFeedback]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   unit_clk_en[UnitFeedback] |-> unit_clk_en[UnitEmitter]);
`endif

endmodule
