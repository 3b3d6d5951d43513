// Order check between an entry and an exit handshake: each exit is owed, and the n-th exit
// carries the n-th entry's id. We follow one entry at a time, picked freely by watch as it enters,
// and pick again once it has left, so the counters may wrap in a long simulation.
module cal_polar_formal_order #(
    parameter int unsigned IdW = 16,
    parameter int unsigned CountW = 6
) (
    input logic           clk,
    input logic           rst_n,
    input logic           in_fire,
    input logic [IdW-1:0] in_id,
    input logic           out_fire,
    input logic [IdW-1:0] out_id,
    input logic           watch,

    output logic owed,
    output logic in_order,
    // Fewer entries in flight than the counters can tell apart
    output logic room
);

  logic [CountW-1:0] entered;
  logic [CountW-1:0] left;
  logic              watching;
  logic [CountW-1:0] watch_index;
  logic [   IdW-1:0] watch_id;

  assign owed = left != entered;
  assign in_order = !watching || left != watch_index || out_id == watch_id;
  assign room = CountW'(entered - left) != '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered     <= '0;
      left        <= '0;
      watching    <= 1'b0;
      watch_index <= '0;
      watch_id    <= '0;
    end else begin
      entered <= entered + CountW'(in_fire);
      left    <= left + CountW'(out_fire);
      if (in_fire && watch && !watching) begin
        watching    <= 1'b1;
        watch_index <= entered;
        watch_id    <= in_id;
      end else if (out_fire && watching && left == watch_index) begin
        watching <= 1'b0;
      end
    end
  end

endmodule
