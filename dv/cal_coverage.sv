// Port-level covergroups of the test plan, sampled at each handshake
module cal_coverage #(
    parameter int Lanes = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tick_valid,
    input logic [      2:0] tick_numerology,
    input logic             res_tvalid,
    input logic             res_tready,
    input logic [     63:0] res_tdata,
    input logic [Lanes-1:0] job_tvalid,
    input logic [Lanes-1:0] job_tready,
    input logic             ce_tvalid,
    input logic             ce_tready,
    input logic [      3:0] ce_tkeep,
    input logic             psel,
    input logic             penable,
    input logic             pready,
    input logic             pwrite,
    input logic             pslverr
);

  // Ticks of every numerology, and ticks the block must drop for theirs
  covergroup cg_ticks;
    cp_numerology: coverpoint tick_numerology {
      bins mu[4] = {[0 : 3]};
      bins invalid = {[4 : 7]};
    }
  endgroup

  // Every indication, with and without a DCI found. Without one it is ignored.
  covergroup cg_results;
    cp_found: coverpoint res_tdata[19];
    cp_indication: coverpoint res_tdata[22:20] {
      bins none = {0, 3, 7};
      bins switch_group0 = {1};
      bins switch_group1 = {2};
      bins skip[3] = {[4 : 6]};
    }
    x_found_indication: cross cp_found, cp_indication;
  endgroup

  // CE beats of one to four requests, and the empty end beat of a plan
  covergroup cg_ce_beats;
    cp_keep: coverpoint ce_tkeep {
      bins end_beat = {4'h0};
      bins one = {4'h1};
      bins two = {4'h3};
      bins three = {4'h7};
      bins four = {4'hF};
    }
  endgroup

  // A job held back by its lane, on every lane. A waiting job always belongs to an open plan.
  int unsigned stalled_lane;

  covergroup cg_job_stalls;
    cp_lane: coverpoint stalled_lane {bins lane[] = {[0 : Lanes - 1]};}
  endgroup

  // Reads and writes, completed and refused
  covergroup cg_apb;
    cp_write: coverpoint pwrite;
    cp_error: coverpoint pslverr;
    x_write_error: cross cp_write, cp_error;
  endgroup

  // Each group is built at its first sample. Verilator writes garbage counts for a group that was
  // built but never sampled, and a run without results or CE beats would have one.
  cg_ticks ticks;
  cg_results results;
  cg_ce_beats ce_beats;
  cg_job_stalls job_stalls;
  cg_apb apb;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tick_valid) begin
        if (ticks == null) ticks = new;
        ticks.sample();
      end
      if (res_tvalid && res_tready) begin
        if (results == null) results = new;
        results.sample();
      end
      if (ce_tvalid && ce_tready) begin
        if (ce_beats == null) ce_beats = new;
        ce_beats.sample();
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        if (job_tvalid[lane] && !job_tready[lane]) begin
          if (job_stalls == null) job_stalls = new;
          stalled_lane = lane;
          job_stalls.sample();
        end
      end
      if (psel && penable && pready) begin
        if (apb == null) apb = new;
        apb.sample();
      end
    end
  end

endmodule
