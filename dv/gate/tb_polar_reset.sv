// Gate-level reset check of the polar decoder: from an unknown start, every control output is known
// once reset is left
`timescale 1ns / 1ps

module tb_polar_reset;
  import cal_polar_pkg::*;

  // Cycles in reset, and cycles watched after it
  localparam int ResetCycles = 16;
  localparam int WatchCycles = 200;

  logic                     clk;
  logic                     rst_n;
  logic                     test_mode;
  logic [     ApbAddrW-1:0] paddr;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [             31:0] pwdata;
  logic [              3:0] pstrb;
  logic [              2:0] pprot;
  logic [             31:0] prdata;
  logic                     pready;
  logic                     pslverr;
  logic                     req_valid;
  logic                     req_ready;
  req_t                     req;
  logic                     llr_tvalid;
  logic                     llr_tready;
  logic [             63:0] llr_tdata;
  logic [              7:0] llr_tkeep;
  logic                     llr_tlast;
  logic [             15:0] llr_tuser;
  logic                     rsp_valid;
  logic                     rsp_ready;
  rsp_t                     rsp;
  logic                     irq;
  logic [NumGatedUnits-1:0] unit_clk_en;

  initial clk = 1'b0;
  always begin
    #1.176 clk = 1'b1;
    #1.177 clk = 1'b0;
  end

  cal_polar_decoder u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_mode  (test_mode),
      .paddr      (paddr),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req        (req),
      .llr_tvalid (llr_tvalid),
      .llr_tready (llr_tready),
      .llr_tdata  (llr_tdata),
      .llr_tkeep  (llr_tkeep),
      .llr_tlast  (llr_tlast),
      .llr_tuser  (llr_tuser),
      .rsp_valid  (rsp_valid),
      .rsp_ready  (rsp_ready),
      .rsp        (rsp),
      .irq        (irq),
      .unit_clk_en(unit_clk_en)
  );

  // Control outputs by name
  function automatic string unknown_controls();
    string names = "";
    if ($isunknown(req_ready)) names = {names, " req_ready"};
    if ($isunknown(llr_tready)) names = {names, " llr_tready"};
    if ($isunknown(rsp_valid)) names = {names, " rsp_valid"};
    if ($isunknown(pready)) names = {names, " pready"};
    if ($isunknown(pslverr)) names = {names, " pslverr"};
    if ($isunknown(irq)) names = {names, " irq"};
    if ($isunknown(unit_clk_en)) names = {names, " unit_clk_en"};
    return names;
  endfunction

  int passed;
  int failed;

  initial begin
    string names;

    // Quiet bus and streams, with rsp_ready high so a response would leave at once. Reset starts
    // released and falls before the first clock edge, so that its assertion is an edge, and every
    // flop and memory word still starts unknown.
    rst_n = 1'b1;
    test_mode = 1'b0;
    {paddr, psel, penable, pwrite, pwdata, pstrb, pprot} = '0;
    req_valid = 1'b0;
    req = '0;
    {llr_tvalid, llr_tdata, llr_tkeep, llr_tlast, llr_tuser} = '0;
    rsp_ready = 1'b1;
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
