// Serial occasion test of one search-space set
//
// We reduce (a - offset) modulo the periodicity with a non-restoring divider: one add or subtract
// of the periodicity a cycle on a single adder-subtractor, picked by the sign of the registered
// remainder. The remainder ends in [-P, P), so the last cycle compares it on the same adder with
// the duration, or with duration - P when it is negative, which saves a correction step. A set
// takes 18 cycles, and the next set loads in the last one.
module cal_occasion_eval #(
    parameter int unsigned SlotCountW = cal_pkg::FrameW + cal_pkg::SlotW
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    output logic                        in_ready,
    input  logic [      SlotCountW-1:0] slot_count,
    input  logic [   cal_pkg::SetW-1:0] in_set,
    input  logic [cal_pkg::PeriodW-1:0] periodicity,
    input  logic [cal_pkg::PeriodW-1:0] offset,
    input  logic [cal_pkg::PeriodW-1:0] duration,
    input  logic                        symbols_present,
    output logic                        out_valid,
    output logic [   cal_pkg::SetW-1:0] out_set,
    output logic                        out_on_time
);

  import cal_pkg::*;

  // Remainder in [-P, P), and one more bit for 2r + bit +/- P
  localparam int unsigned RemW = PeriodW + 1;
  localparam int unsigned SumW = PeriodW + 2;
  localparam int unsigned StepCountW = $clog2(SlotCountW);

  typedef enum logic [1:0] {
    ModIdle,
    ModStep,
    ModFinal
  } mod_state_e;

  mod_state_e state_q;
  logic [StepCountW-1:0] step_q;
  logic load;

  // Operands, loaded only with a new set
  logic [SlotCountW-1:0] dividend_q;
  logic [RemW-1:0] remainder_q;
  logic [PeriodW-1:0] period_q;
  logic [PeriodW-1:0] duration_q;
  logic [RemW-1:0] window_q;
  logic present_q;
  logic [SetW-1:0] set_q;

  // Load arithmetic
  logic [SlotCountW:0] shifted_count;
  logic [RemW-1:0] window;

  assign shifted_count = {1'b0, slot_count} - (SlotCountW + 1)'(offset);
  assign window = {1'b0, duration} - {1'b0, periodicity};

  // Shared adder-subtractor
  logic negative;
  logic stepping;
  logic subtract;
  logic [SumW-1:0] operand_a;
  logic [SumW-1:0] operand_b;
  logic [SumW-1:0] sum;

  assign negative = remainder_q[RemW-1];
  assign stepping = (state_q == ModStep);

  always_comb begin
    if (stepping) begin
      operand_a = {remainder_q, dividend_q[SlotCountW-1]};
      operand_b = SumW'(period_q);
      subtract  = !negative;
    end else begin
      operand_a = {negative, remainder_q};
      operand_b = negative ? {window_q[RemW-1], window_q} : SumW'(duration_q);
      subtract  = 1'b1;
    end
  end

  assign sum = operand_a + (subtract ? ~operand_b : operand_b) + SumW'(subtract);

  // Handshake
  assign in_ready = (state_q == ModIdle) || (state_q == ModFinal);
  assign load = in_valid && in_ready;
  assign out_valid = (state_q == ModFinal);
  assign out_set = set_q;
  assign out_on_time = present_q && sum[SumW-1];

  // Sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ModIdle;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        ModIdle, ModFinal: begin
          if (load) begin
            state_q <= ModStep;
            step_q  <= '0;
          end else begin
            state_q <= ModIdle;
          end
        end
        ModStep: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepCountW'(SlotCountW - 1)) begin
            state_q <= ModFinal;
          end
        end
        default: state_q <= ModIdle;
      endcase
    end
  end

  // A negative dividend starts the remainder at -1, which is its sign bit's weight after the shifts
  always_ff @(posedge clk) begin
    if (load) begin
      dividend_q  <= shifted_count[SlotCountW-1:0];
      remainder_q <= {RemW{shifted_count[SlotCountW]}};
      period_q    <= periodicity;
      duration_q  <= duration;
      window_q    <= window;
      present_q   <= symbols_present;
      set_q       <= in_set;
    end else if (stepping) begin
      dividend_q  <= dividend_q << 1;
      remainder_q <= sum[RemW-1:0];
    end
  end

`ifndef SYNTHESIS
  logic signed [RemW:0] remainder_value;
  logic signed [RemW:0] period_value;

  assign remainder_value = $signed({negative, remainder_q});
  assign period_value = $signed({2'b00, period_q});

  // Remainder stays in [-P, P) while stepping
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q != ModIdle |-> remainder_value >= -period_value);
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q != ModIdle |-> remainder_value < period_value);
  assert property (@(posedge clk) disable iff (!rst_n)
                   load |-> periodicity != '0 && offset < periodicity);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |=> !out_valid);
`endif

endmodule
