// Channel estimator model: takes CE beats with random backpressure
module cal_estimator (
    input  logic clk,
    input  logic ce_tvalid,
    output logic ce_tready
);

  int unsigned busy_percent = 0;
  bit freeze = 1'b0;
  longint unsigned beats;

  initial ce_tready = 1'b0;

  always @(posedge clk) begin
    if (ce_tvalid && ce_tready) beats++;
    ce_tready <= !freeze && (busy_percent == 0 || ($urandom % 100) >= busy_percent);
  end

endmodule
