// Restoring serial divider, two dividend bits a cycle
//
// Each step shifts two dividend bits into the partial remainder and subtracts D, 2D and 3D from
// it side by side. The three subtractors take the same registered trial value, so they form one
// compare-subtract stage, not a chain. The digit they select is registered as a one-hot pick and
// applied at the input of the next step, so no select is computed in the cycle that uses it. Once
// busy falls, the quotient and remainder are read straight from the step registers and hold
// until the next start.
module cal_serial_divider #(
    parameter int unsigned DividendW = 9,
    parameter int unsigned DivisorW  = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic [DividendW-1:0] dividend,
    input  logic [ DivisorW-1:0] divisor,
    output logic                 busy,
    output logic [DividendW-1:0] quotient,
    output logic [ DivisorW-1:0] remainder
);

  localparam int unsigned Steps = (DividendW + 1) / 2;
  localparam int unsigned PaddedW = 2 * Steps;
  localparam int unsigned CountW = $clog2(Steps + 1);
  localparam int unsigned TrialW = DivisorW + 2;
  localparam int unsigned DiffW = TrialW + 1;

  logic [ CountW-1:0]               count_q;
  logic [PaddedW-1:0]               bits_q;
  logic [ TrialW-1:0]               divisor_q;
  logic [ TrialW-1:0]               triple_q;
  logic [DivisorW-1:0]              trial_q;
  logic [        2:0][DivisorW-1:0] diff_q;
  logic [        3:0]               pick_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PaddedW-1:0]               quotient_q;  // its top digit is the empty first one
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ TrialW-1:0]               trial_next;
  logic [        2:0][ TrialW-1:0] multiple;
  logic [        2:0][  DiffW-1:0] diff_next;
  logic [        3:0]               pick_next;

  assign busy = (count_q != '0);

  // Partial remainder from the pick of the previous step
  always_comb begin
    remainder = '0;
    if (pick_q[0]) remainder = remainder | trial_q;
    if (pick_q[1]) remainder = remainder | diff_q[0];
    if (pick_q[2]) remainder = remainder | diff_q[1];
    if (pick_q[3]) remainder = remainder | diff_q[2];
  end

  assign trial_next = {remainder, bits_q[PaddedW-1-:2]};
  assign multiple[0] = divisor_q;
  assign multiple[1] = {divisor_q[TrialW-2:0], 1'b0};
  assign multiple[2] = triple_q;

  for (genvar j = 0; j < 3; j++) begin : g_sub
    assign diff_next[j] = {1'b0, trial_next} - {1'b0, multiple[j]};
  end

  // The borrows are a thermometer code, so the largest multiple without a borrow wins
  always_comb begin
    if (!diff_next[2][DiffW-1]) begin
      pick_next = 4'b1000;
    end else if (!diff_next[1][DiffW-1]) begin
      pick_next = 4'b0100;
    end else if (!diff_next[0][DiffW-1]) begin
      pick_next = 4'b0010;
    end else begin
      pick_next = 4'b0001;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (start) begin
      count_q <= CountW'(Steps);
    end else if (busy) begin
      count_q <= count_q - 1'b1;
    end
  end

  // Step registers
  always_ff @(posedge clk) begin
    if (start) begin
      bits_q    <= PaddedW'(dividend);
      divisor_q <= TrialW'(divisor);
      triple_q  <= TrialW'(divisor) + {1'b0, divisor, 1'b0};
      trial_q   <= '0;
      pick_q    <= 4'b0001;
    end else if (busy) begin
      bits_q  <= {bits_q[PaddedW-3:0], 2'b00};
      trial_q <= trial_next[DivisorW-1:0];
      pick_q  <= pick_next;
    end
  end

  // Never loaded at a start, which never comes while busy, so the start stays out of their enable
  always_ff @(posedge clk) begin
    if (busy) begin
      diff_q[0] <= diff_next[0][DivisorW-1:0];
      diff_q[1] <= diff_next[1][DivisorW-1:0];
      diff_q[2] <= diff_next[2][DivisorW-1:0];
    end
  end

  // Digits enter one cycle after their step, so the first digit shifted in falls out and the
  // last one is still in the pick
  logic [1:0] digit;

  assign digit = {pick_q[3] || pick_q[2], pick_q[3] || pick_q[1]};

  always_ff @(posedge clk) begin
    if (start) begin
      quotient_q <= '0;
    end else if (busy) begin
      quotient_q <= {quotient_q[PaddedW-3:0], digit};
    end
  end

  assign quotient = DividendW'({quotient_q[PaddedW-3:0], digit});

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> divisor != '0);
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $onehot(pick_q));
  assert property (@(posedge clk) disable iff (!rst_n) !busy && $past(
      busy
  ) |-> TrialW'(remainder) < divisor_q);
`endif

endmodule
