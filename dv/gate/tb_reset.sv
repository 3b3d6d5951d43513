// Gate-level reset check: from an unknown start, every control output is known once reset is left
`timescale 1ns / 1ps

module tb_reset;

`ifdef CAL_REDUCED
  localparam int Lanes = 1;
  localparam int JobWidth = 64;
`else
  localparam int Lanes = 2;
  localparam int JobWidth = 128;
`endif

  // Cycles in reset, and cycles watched after it
  localparam int ResetCycles = 16;
  localparam int WatchCycles = 200;

  logic                           clk;
  logic                           rst_n;
  logic                           test_mode;
  logic [15:0]                    paddr;
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic [31:0]                    pwdata;
  logic [3:0]                     pstrb;
  logic [2:0]                     pprot;
  logic [31:0]                    prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           tick_valid;
  logic [2:0]                     tick_cell;
  logic [9:0]                     tick_frame;
  logic [6:0]                     tick_slot;
  logic [2:0]                     tick_numerology;
  logic [Lanes-1:0]               job_tvalid;
  logic [Lanes-1:0]               job_tready;
  logic [Lanes-1:0][JobWidth-1:0] job_tdata;
  logic [Lanes-1:0]               job_tlast;
  logic                           ce_tvalid;
  logic                           ce_tready;
  logic [31:0]                    ce_tdata;
  logic [3:0]                     ce_tkeep;
  logic [15:0]                    ce_tuser;
  logic                           ce_tlast;
  logic                           res_tvalid;
  logic                           res_tready;
  logic [63:0]                    res_tdata;
  logic                           irq;
  logic [5:0]                     unit_clk_en;

  initial clk = 1'b0;
  always begin
    #1.176 clk = 1'b1;
    #1.177 clk = 1'b0;
  end

`ifdef CAL_REDUCED
  cal_reduced u_dut (
`else
  cal_flagship u_dut (
`endif
      .*
  );

  // Control outputs by name
  function automatic string unknown_controls();
    string names = "";
    if ($isunknown(job_tvalid)) names = {names, " job_tvalid"};
    if ($isunknown(job_tlast)) names = {names, " job_tlast"};
    if ($isunknown(ce_tvalid)) names = {names, " ce_tvalid"};
    if ($isunknown(ce_tlast)) names = {names, " ce_tlast"};
    if ($isunknown(res_tready)) names = {names, " res_tready"};
    if ($isunknown(irq)) names = {names, " irq"};
    if ($isunknown(unit_clk_en)) names = {names, " unit_clk_en"};
    if ($isunknown(pready)) names = {names, " pready"};
    if ($isunknown(pslverr)) names = {names, " pslverr"};
    return names;
  endfunction

  int passed;
  int failed;

  initial begin
    string names;

    // Quiet bus and streams. Reset starts released and falls before the first clock edge, so that
    // its assertion is an edge, and every flop and memory word still starts unknown.
    rst_n = 1'b1;
    test_mode = 1'b0;
    {paddr, psel, penable, pwrite, pwdata, pstrb, pprot} = '0;
    {tick_valid, tick_cell, tick_frame, tick_slot, tick_numerology} = '0;
    job_tready = '0;
    ce_tready = 1'b0;
    {res_tvalid, res_tdata} = '0;
    #0.5 rst_n = 1'b0;

    repeat (ResetCycles) @(posedge clk);
    #0.5 rst_n = 1'b1;

    for (int cycle = 0; cycle < WatchCycles; cycle++) begin
      @(posedge clk);
      #0.1;
      names = unknown_controls();
      if (names == "") begin
        passed++;
      end else begin
        failed++;
        if (failed <= 10) $display("[%0d] unknown after reset, cycle %0d:%s", $time, cycle, names);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("control outputs unknown after reset");
    $finish;
  end

endmodule
