// Top-level testbench of the polar decoder
`timescale 1ns / 1ps

// With CAL_POLAR_CFG_L4 defined the bench builds the decoder at the second configuration of
// cal_polar_l4_pkg, under the name of that bench.
`ifdef CAL_POLAR_CFG_L4
module tb_polar_decoder_l4;
`else
module tb_polar_decoder;
`endif
  import cal_polar_pkg::*;
  import cal_polar_tb_pkg::*;
  import cal_polar_tb_pkg::req_t;
  import cal_polar_tb_pkg::rsp_t;
  import cal_polar_tb_pkg::NumPaths;
  import cal_polar_tb_pkg::MaxSizes;
  import cal_polar_tb_pkg::NumRntis;
  import cal_polar_tb_pkg::MetricW;
  import cal_polar_tb_pkg::LimitW;
  import cal_polar_tb_pkg::SizeIdxW;
  import cal_polar_tb_pkg::RntiIdxW;

  logic                                clk;
  logic                                rst_n;
  logic                                test_mode;
  logic            [     ApbAddrW-1:0] paddr;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic            [             31:0] pwdata;
  logic            [              3:0] pstrb;
  logic            [              2:0] pprot;
  logic            [             31:0] prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                req_valid;
  logic                                req_ready;
  req_t                                req;
  logic                                llr_tvalid;
  logic                                llr_tready;
  logic            [             63:0] llr_tdata;
  logic            [              7:0] llr_tkeep;
  logic                                llr_tlast;
  logic            [             15:0] llr_tuser;
  logic                                rsp_valid;
  logic                                rsp_ready;
  rsp_t                                rsp;
  logic                                irq;
  logic            [NumGatedUnits-1:0] unit_clk_en;
  longint unsigned                     cycle;

  // Clock, 2.353 ns
  initial clk = 1'b0;
  always begin
    #1.176 clk = 1'b1;
    #1.177 clk = 1'b0;
  end

`ifdef CAL_POLAR_CFG_L4
  cal_polar_decoder_l4 u_dut (
`else
  cal_polar_decoder u_dut (
`endif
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

  // Bus-functional models

  cal_polar_tb_apb u_apb (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_mode(test_mode),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr)
  );

  cal_polar_tb_req u_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .cycle    (cycle),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req      (req)
  );

  cal_polar_tb_llr u_llr (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata (llr_tdata),
      .llr_tkeep (llr_tkeep),
      .llr_tlast (llr_tlast),
      .llr_tuser (llr_tuser)
  );

  cal_polar_tb_rsp u_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .cycle    (cycle),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp      (rsp)
  );

  cal_polar_tb_scoreboard u_sb (
      .clk        (clk),
      .rst_n      (rst_n),
      .cycle      (cycle),
      .rsp_valid  (rsp_valid),
      .rsp_ready  (rsp_ready),
      .rsp        (rsp),
      .unit_clk_en(unit_clk_en)
  );

  // The covergroups are written for the shipped records
`ifndef CAL_POLAR_CFG_L4
  cal_polar_coverage u_coverage (.*);
`endif

  // Checks and verdict

  string test_name;
  int unsigned reset_port_errors;
  int unsigned unknown_port_errors;
  bit reset_seen;
  int unsigned model_disagreements;
  bit [NumIrqs-1:0] irq_enable_shadow;
  bit [NumIrqs-1:0] irq_known_set;
  int unsigned irq_errors;
  int unsigned idle_errors;
  int unsigned status_idle_reads;
  longint unsigned outstanding;
  bit busy_at_setup;
  longint unsigned accept_stamps[$];
  longint unsigned irq_cleared_at[NumIrqs];
  bit trace;
  logic [NumGatedUnits-1:0] trace_enables;
  longint unsigned test_start_cycle;
  longint unsigned watchdog_limit = 200000;
  int unsigned checks_passed;
  int unsigned checks_failed;
  int unsigned messages_left = 40;
  bit finished;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (messages_left > 0) begin
        messages_left--;
        $display("[%0d] CHECK FAILED: %s", cycle, what);
      end
    end
  endfunction

  function automatic void note(string what);
    $display("[%0d] %s", cycle, what);
  endfunction

  function automatic void close_test(string reason);
    int unsigned failed;
    if (finished) return;
    finished = 1'b1;
    if (reason != "") begin
      checks_failed++;
      $display("[%0d] FAILED: %s", cycle, reason);
      $display("  req_valid %b req_ready %b llr_tvalid %b llr_tready %b rsp_valid %b rsp_ready %b",
               req_valid, req_ready, llr_tvalid, llr_tready, rsp_valid, rsp_ready);
      $display("  unit_clk_en %b, %0d responses outstanding, %0d requests and %0d beats unsent",
               unit_clk_en, u_sb.expected.size(), u_req.waiting(), u_llr.waiting());
    end
    check(u_sb.unexpected == 0, $sformatf("%0d responses with no job", u_sb.unexpected));
    check(u_rsp.hold_errors == 0, $sformatf(
          "%0d responses changed or dropped before rsp_ready", u_rsp.hold_errors));
    check(u_rsp.reset_errors == 0, $sformatf(
          "rsp_valid high in %0d reset cycles", u_rsp.reset_errors));
    check(u_rsp.unknown_errors == 0, $sformatf(
          "%0d cycles with an unknown response", u_rsp.unknown_errors));
    check(reset_port_errors == 0, $sformatf(
          "ready, rsp_valid or pready high in %0d reset cycles", reset_port_errors));
    check(unknown_port_errors == 0, $sformatf(
          "%0d cycles with unknown control outputs", unknown_port_errors));
    check(u_apb.timing_errors == 0, $sformatf(
          "%0d cycles against the register timing", u_apb.timing_errors));
    check(irq_errors == 0, $sformatf("irq wrong in %0d cycles", irq_errors));
    check(idle_errors == 0, $sformatf(
          "STATUS.idle read 1 with requests unanswered %0d times", idle_errors));
    check(model_disagreements == 0, $sformatf(
          "%0d jobs where ref_job and the search rules disagree", model_disagreements));
    failed = checks_failed + u_sb.mismatched;
    $display("%s: %0d responses matched, %0d mismatched, %0d APB accesses, %0d cycles", test_name,
             u_sb.matched, u_sb.mismatched, u_apb.accesses, cycle - test_start_cycle);
    $display("%0d passed, %0d failed", checks_passed + u_sb.matched, failed);
    if (failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction

  // Port rules in and out of reset. The synchronized reset rises at the second rising edge after
  // the pin, and the ports hold their reset values until then. Test mode takes the pin itself.

  int unsigned cycles_out_of_reset;

  always @(posedge clk) begin
    cycles_out_of_reset = !rst_n ? 0 : cycles_out_of_reset < 3 ? cycles_out_of_reset + 1 : 3;
    if (!rst_n) reset_seen = 1'b1;
    if (reset_seen && cycles_out_of_reset < (test_mode ? 1 : 3)) begin
      if (req_ready !== 1'b0 || llr_tready !== 1'b0 || rsp_valid !== 1'b0 || pready !== 1'b0)
        reset_port_errors++;
    end else if (reset_seen && $isunknown(
            {req_ready, llr_tready, rsp_valid, pready, irq, unit_clk_en}
        )) begin
      unknown_port_errors++;
    end
    if (trace && rst_n) begin
      if (req_valid && req_ready) note($sformatf("request 0x%04h accepted", req.job_id));
      if (llr_tvalid && llr_tready && llr_tlast) note($sformatf("last beat of 0x%04h", llr_tuser));
      if (rsp_valid && rsp_ready) note($sformatf("response %s", rsp_text(rsp)));
      if (unit_clk_en !== trace_enables) note($sformatf("unit_clk_en %b", unit_clk_en));
    end
    trace_enables = unit_clk_en;
    watch_irq_and_idle();
    if (!finished && cycle - test_start_cycle > watchdog_limit)
      close_test($sformatf("watchdog, %0d cycles", watchdog_limit));
    cycle++;
  end

  // Interrupt and STATUS.idle seen from the ports. An error event comes no earlier than the
  // acceptance of its request, so an error response whose request was accepted after the last
  // W1C write of its bit shows that bit set. irq must be high while such a bit is enabled and low
  // while no bit is enabled. STATUS is sampled in the setup cycle of its read, so a read with idle
  // set must find every request accepted before that cycle answered, counting a response taken in
  // it as answered.

  function automatic void watch_irq_and_idle();
    bit taken;
    if (!rst_n) begin
      irq_enable_shadow = '0;
      irq_known_set = '0;
      outstanding = 0;
      busy_at_setup = 1'b0;
      accept_stamps.delete();
      return;
    end
    if (!reset_seen) return;
    if (((irq_known_set & irq_enable_shadow) != 0 && irq !== 1'b1) ||
        (irq_enable_shadow == 0 && irq !== 1'b0)) begin
      if (irq_errors++ < 4)
        note($sformatf(
             "irq %b with IRQ_ENABLE %b and IRQ_STATUS bits %b known set",
             irq,
             irq_enable_shadow,
             irq_known_set
             ));
    end
    taken = rsp_valid && rsp_ready;
    if (psel && !penable) busy_at_setup = outstanding > (taken ? 1 : 0);
    if (psel && penable && pready && !pwrite && !pslverr && paddr == RegStatus && prdata[0]) begin
      status_idle_reads++;
      if (busy_at_setup) idle_errors++;
    end
    if (taken) begin
      longint unsigned accepted_at = accept_stamps.size() != 0 ? accept_stamps.pop_front() : 0;
      for (int b = 0; b < NumIrqs; b++)
      if (rsp.status == (b == IrqReqError ? StatusReqError : StatusLlrError) &&
            accepted_at >= irq_cleared_at[b])
        irq_known_set[b] = 1'b1;
    end
    if (psel && penable && pready && pwrite && !pslverr) begin
      if (paddr == RegIrqEnable) irq_enable_shadow = pwdata[NumIrqs-1:0];
      if (paddr == RegIrqStatus)
        for (int b = 0; b < NumIrqs; b++)
        if (pwdata[b]) begin
          irq_known_set[b]  = 1'b0;
          irq_cleared_at[b] = cycle;
        end
    end
    if (req_valid && req_ready) begin
      outstanding++;
      accept_stamps.push_back(cycle);
    end
    if (taken && outstanding != 0) outstanding--;
  endfunction

  // Test processes start once the plusargs are read
  bit test_started;
  bit test_claimed;

  `include "tb_polar_decoder_model.svh"
  `include "tb_polar_decoder_tasks.svh"
  `include "tb_polar_decoder_tests.svh"
  `include "tb_polar_decoder_config.svh"

  initial begin
    int unsigned limit;
    test_mode = 1'b0;
    rst_n = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed";
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_limit = limit;
    trace = $test$plusargs("TRACE");
    test_started = 1'b1;
    @(posedge clk);
    if (!test_claimed) close_test($sformatf("unknown test %s", test_name));
  end

endmodule
