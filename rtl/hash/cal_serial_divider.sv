// Restoring serial divider, one compare-subtract a cycle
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
    output logic                 last,
    output logic [DividendW-1:0] quotient,
    output logic [ DivisorW-1:0] remainder
);

  localparam int unsigned CountW = $clog2(DividendW + 2);
  localparam int unsigned TrialW = DivisorW + 1;
  localparam int unsigned DiffW = DivisorW + 2;

  logic [   CountW-1:0] count_q;
  logic [DividendW-1:0] bits_q;
  logic [ DivisorW-1:0] divisor_q;
  logic [ DivisorW-1:0] trial_q;
  logic [ DivisorW-1:0] diff_q;
  logic                 below_q;
  logic                 step;
  logic [   TrialW-1:0] trial_next;
  logic [    DiffW-1:0] diff_next;

  assign busy = (count_q != '0);
  assign last = (count_q == CountW'(1));
  assign step = busy && !last;

  // The partial remainder is picked by the borrow registered in the previous step
  assign remainder = below_q ? trial_q : diff_q;
  assign trial_next = {remainder, bits_q[DividendW-1]};
  assign diff_next = {1'b0, trial_next} - {2'b00, divisor_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (start) begin
      count_q <= CountW'(DividendW + 1);
    end else if (busy) begin
      count_q <= count_q - 1'b1;
    end
  end

  // Step registers
  always_ff @(posedge clk) begin
    if (start) begin
      bits_q    <= dividend;
      divisor_q <= divisor;
      trial_q   <= '0;
      below_q   <= 1'b1;
    end else if (step) begin
      bits_q  <= {bits_q[DividendW-2:0], 1'b0};
      trial_q <= trial_next[DivisorW-1:0];
      diff_q  <= diff_next[DivisorW-1:0];
      below_q <= diff_next[DiffW-1];
    end
  end

  // Quotient bits enter one cycle after their step, so the first bit shifted in falls out
  always_ff @(posedge clk) begin
    if (start) begin
      quotient <= '0;
    end else if (busy) begin
      quotient <= {quotient[DividendW-2:0], !below_q};
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> divisor != '0);
  assert property (@(posedge clk) disable iff (!rst_n) last |-> remainder < divisor_q);
`endif

endmodule
