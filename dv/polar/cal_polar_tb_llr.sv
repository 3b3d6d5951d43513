// LLR packet source of the polar decoder testbench
`timescale 1ns / 1ps

module cal_polar_tb_llr (
    input  logic                   clk,
    input  logic                   rst_n,
    input  longint unsigned        cycle,
    output logic                   llr_tvalid,
    input  logic                   llr_tready,
    output logic            [63:0] llr_tdata,
    output logic            [ 7:0] llr_tkeep,
    output logic                   llr_tlast,
    output logic            [15:0] llr_tuser
);

  typedef struct packed {
    bit [63:0] data;
    bit [7:0]  keep;
    bit        last;
    bit [15:0] user;
  } beat_t;

  beat_t pending[$];
  int unsigned gap_percent;
  bit paused;
  longint unsigned beats_sent;
  int unsigned packets_sent;
  longint unsigned last_beat_cycle;
  longint unsigned first_beat_cycle;
  bit in_packet;

  initial begin
    llr_tvalid = 1'b0;
    llr_tdata  = '0;
    llr_tkeep  = '0;
    llr_tlast  = 1'b0;
    llr_tuser  = '0;
  end

  function automatic void push_packet(bit [15:0] id, bit [63:0] data[$], bit [7:0] keep[$]);
    foreach (data[t]) pending.push_back('{data[t], keep[t], t == data.size() - 1, id});
  endfunction

  function automatic void flush();
    pending.delete();
    llr_tvalid <= 1'b0;
    in_packet = 1'b0;
  endfunction

  function automatic int unsigned waiting();
    return pending.size() + (llr_tvalid ? 1 : 0);
  endfunction

  // A beat once offered holds until taken, reset included, so a packet cut by a reset goes on
  // after it unless the test flushes the source
  always @(posedge clk) begin
    bit offer;
    beat_t beat;
    if (llr_tvalid && llr_tready && rst_n) begin
      beats_sent++;
      if (!in_packet) first_beat_cycle = cycle;
      in_packet = !llr_tlast;
      if (llr_tlast) begin
        packets_sent++;
        last_beat_cycle = cycle;
      end
    end
    offer = !(llr_tvalid && !(llr_tready && rst_n));
    if (offer) begin
      if (pending.size() != 0 && !paused && !(gap_percent != 0 && $urandom % 100 < gap_percent))
      begin
        beat = pending.pop_front();
        llr_tdata  <= beat.data;
        llr_tkeep  <= beat.keep;
        llr_tlast  <= beat.last;
        llr_tuser  <= beat.user;
        llr_tvalid <= 1'b1;
      end else begin
        llr_tvalid <= 1'b0;
        llr_tdata  <= {$urandom, $urandom};
        llr_tkeep  <= 8'($urandom);
        llr_tlast  <= 1'($urandom);
        llr_tuser  <= 16'($urandom);
      end
    end
  end

endmodule
