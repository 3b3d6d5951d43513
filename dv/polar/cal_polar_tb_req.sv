// Request driver of the polar decoder testbench
`timescale 1ns / 1ps

module cal_polar_tb_req
  import cal_polar_tb_pkg::req_t;
(
    input  logic            clk,
    input  logic            rst_n,
    input  longint unsigned cycle,
    output logic            req_valid,
    input  logic            req_ready,
    output req_t            req
);

  req_t pending[$];
  int unsigned gap_percent;
  bit paused;
  int unsigned accepted;
  longint unsigned accept_cycles[$];
  longint unsigned last_accept_time;

  initial begin
    req_valid = 1'b0;
    req = '0;
  end

  function automatic void push(req_t value);
    pending.push_back(value);
  endfunction

  // Drops every request not yet offered and the one being offered
  function automatic void flush();
    pending.delete();
    req_valid <= 1'b0;
  endfunction

  function automatic int unsigned waiting();
    return pending.size() + (req_valid ? 1 : 0);
  endfunction

  always @(posedge clk) begin
    bit offer;
    if (req_valid && req_ready && rst_n) begin
      accepted++;
      accept_cycles.push_back(cycle);
      last_accept_time = $time;
    end
    offer = !(req_valid && !(req_ready && rst_n));
    if (offer) begin
      if (pending.size() != 0 && !paused && !(gap_percent != 0 && $urandom % 100 < gap_percent))
      begin
        req <= pending.pop_front();
        req_valid <= 1'b1;
      end else begin
        req_valid <= 1'b0;
        req <= req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      end
    end
  end

endmodule
