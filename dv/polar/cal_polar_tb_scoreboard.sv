// Response scoreboard of the polar decoder testbench
`timescale 1ns / 1ps

module cal_polar_tb_scoreboard
  import cal_polar_pkg::*;
  import cal_polar_tb_pkg::*;
  import cal_polar_tb_pkg::rsp_t;
(
    input logic                  clk,
    input logic                  rst_n,
    input longint unsigned       cycle,
    input logic                  rsp_valid,
    input logic                  rsp_ready,
    input rsp_t                  rsp,
    input logic            [2:0] unit_clk_en
);

  tb_job expected[$];
  counts_t counts;
  int unsigned matched;
  int unsigned mismatched;
  int unsigned unexpected;
  int unsigned messages_left = 20;

  // Core cycles of the oldest unanswered job, counted while unit_clk_en bit 2 is high
  longint unsigned core_cycles;

  function automatic void push(tb_job job);
    expected.push_back(job);
  endfunction

  // Reset drops every job in flight, and the counters restart from zero
  function automatic void flush();
    expected.delete();
    foreach (counts[i]) counts[i] = 0;
  endfunction

  function automatic void clear_counts();
    foreach (counts[i]) counts[i] = 0;
  endfunction

  function automatic void add_discards(int unsigned count);
    counts[EvIdDiscards] += count;
  endfunction

  function automatic void report(string text);
    if (messages_left > 0) begin
      messages_left--;
      $display("[%0d] SCOREBOARD: %s", cycle, text);
    end
  endfunction

  always @(posedge clk) begin
    tb_job job;
    if (rst_n && unit_clk_en[UnitCore]) core_cycles++;
    if (rst_n && rsp_valid && rsp_ready) begin
      if (expected.size() == 0) begin
        unexpected++;
        report($sformatf("response with no job waiting: %s", rsp_text(rsp)));
      end else begin
        job = expected.pop_front();
        job.response_cycle = cycle;
        job.core_cycles = core_cycles;
        core_cycles = 0;
        if (rsp === job.expected) begin
          matched++;
        end else begin
          mismatched++;
          report($sformatf(
                 "%s\n    seen     %s\n    expected %s",
                 job.label,
                 rsp_text(
                     rsp
                 ),
                 rsp_text(
                     job.expected
                 )
                 ));
        end
        foreach (counts[i]) counts[i] += job.events[i];
      end
    end
  end

endmodule
