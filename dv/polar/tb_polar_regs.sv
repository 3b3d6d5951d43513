// Unit testbench of the polar decoder registers
`timescale 1ns / 1ps

module tb_polar_regs;
  import cal_polar_pkg::*;

  // Register map and values of the interface specification
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrBuild = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h00C;
  localparam logic [11:0] AddrIrqEnable = 12'h010;
  localparam logic [11:0] AddrJobs = 12'h020;
  localparam logic [11:0] AddrSizesSkipped = 12'h034;
  localparam logic [11:0] AddrIdDiscards = 12'h040;
  localparam int unsigned NumCounterRegs = 9;
  localparam logic [31:0] ExpectedId = 32'h504F4C52;
  localparam logic [31:0] ExpectedBuild = {4'd8, 4'd7, 4'd8, 4'd4, 8'd16, 8'd8};

  logic                   clk;
  logic                   rst_n;
  logic    [ApbAddrW-1:0] paddr;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic    [        31:0] pwdata;
  logic    [         3:0] pstrb;
  logic    [         2:0] pprot;
  logic    [        31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  events_t                events;
  logic                   status_idle;
  logic                   status_core_busy;
  logic                   status_rsp_pending;
  logic                   irq;

  int                     checks;
  int                     failures;
  string                  test;

  initial clk = 1'b0;
  always #5 clk = !clk;

  cal_polar_regs u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .events            (events),
      .status_idle       (status_idle),
      .status_core_busy  (status_core_busy),
      .status_rsp_pending(status_rsp_pending),
      .irq               (irq)
  );

  // Checks
  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("%s", what);
    end
  endtask

  // One APB access, setup then access phase. The events given are driven in the access phase.
  task automatic access (input logic write, input logic [11:0] address, input logic [31:0] data,
                         input events_t access_events, output logic [31:0] read_data,
                         output logic error);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= 4'($urandom());
    pprot   <= 3'($urandom());
    @(posedge clk);
    penable <= 1'b1;
    events  <= access_events;
    #1;
    check(pready === 1'b1, $sformatf("pready low in the access phase at %h", address));
    read_data = prdata;
    error = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    events  <= '0;
  endtask

  task automatic read_expect(input logic [11:0] address, input logic [31:0] expected,
                             input logic error_expected);
    logic [31:0] value;
    logic error;
    access (1'b0, address, '0, '0, value, error);
    check(value === expected && error === error_expected, $sformatf(
          "read %h: %h pslverr %b, expected %h pslverr %b",
          address,
          value,
          error,
          expected,
          error_expected
          ));
  endtask

  task automatic write_expect(input logic [11:0] address, input logic [31:0] data,
                              input logic error_expected);
    logic [31:0] value;
    logic error;
    access (1'b1, address, data, '0, value, error);
    check(
        error === error_expected && value === '0, $sformatf(
        "write %h: pslverr %b prdata %h, expected pslverr %b", address, error, value, error_expected
        ));
  endtask

  // Events for a number of cycles, outside any access
  task automatic pulse(input events_t pulse_events, input int cycles);
    events <= pulse_events;
    repeat (cycles) @(posedge clk);
    events <= '0;
    @(posedge clk);
  endtask

  function automatic events_t all_events(int sizes_skipped);
    events_t value;
    value = '0;
    value.job = 1'b1;
    value.decode = 1'b1;
    value.found = 1'b1;
    value.crc_stop = 1'b1;
    value.metric_stop = 1'b1;
    value.sizes_skipped = (SizeIdxW + 1)'(sizes_skipped);
    value.req_error = 1'b1;
    value.llr_error = 1'b1;
    value.id_discard = 1'b1;
    return value;
  endfunction

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Identification, status and refused accesses
  task automatic test_access();
    logic [11:0] unlisted[8] = '{
        12'h001,
        12'h014,
        12'h018,
        12'h01C,
        12'h044,
        12'h100,
        12'hFFC,
        12'h022
    };
    read_expect(AddrId, ExpectedId, 1'b0);
    read_expect(AddrBuild, ExpectedBuild, 1'b0);
    read_expect(AddrStatus, 32'h1, 1'b0);
    status_idle <= 1'b0;
    status_core_busy <= 1'b1;
    status_rsp_pending <= 1'b1;
    read_expect(AddrStatus, 32'h6, 1'b0);
    status_idle <= 1'b1;
    status_core_busy <= 1'b0;
    status_rsp_pending <= 1'b0;
    read_expect(AddrIrqStatus, '0, 1'b0);
    read_expect(AddrIrqEnable, '0, 1'b0);
    for (int index = 0; index < NumCounterRegs; index++) begin
      read_expect(AddrJobs + 12'(4 * index), '0, 1'b0);
    end

    // Unlisted addresses, aligned and not
    foreach (unlisted[index]) begin
      read_expect(unlisted[index], '0, 1'b1);
      write_expect(unlisted[index], 32'hFFFF_FFFF, 1'b1);
    end

    // Writes to read-only registers change nothing
    write_expect(AddrId, 32'h0, 1'b1);
    write_expect(AddrBuild, 32'h0, 1'b1);
    write_expect(AddrStatus, 32'hFFFF_FFFF, 1'b1);
    read_expect(AddrId, ExpectedId, 1'b0);
    read_expect(AddrBuild, ExpectedBuild, 1'b0);

    // IRQ_ENABLE keeps its two bits
    write_expect(AddrIrqEnable, 32'hFFFF_FFFF, 1'b0);
    read_expect(AddrIrqEnable, 32'h3, 1'b0);
    write_expect(AddrIrqEnable, 32'h2, 1'b0);
    read_expect(AddrIrqEnable, 32'h2, 1'b0);
  endtask

  // Counters, interrupt status and their meeting rules
  task automatic test_events();
    logic [31:0] value;
    logic error;
    events_t only;

    pulse(all_events(3), 2);
    pulse(all_events(4), 1);
    for (int index = 0; index < NumCounterRegs; index++) begin
      logic [11:0] address;
      address = AddrJobs + 12'(4 * index);
      read_expect(address, address == AddrSizesSkipped ? 32'd10 : 32'd3, 1'b0);
    end
    read_expect(AddrIrqStatus, 32'h3, 1'b0);
    check(irq === 1'b0, "irq high with IRQ_ENABLE 0");

    // Level interrupt through the enables
    write_expect(AddrIrqEnable, 32'h1, 1'b0);
    #1;
    check(irq === 1'b1, "irq low with bit 0 set and enabled");
    write_expect(AddrIrqStatus, 32'h1, 1'b0);
    #1;
    check(irq === 1'b0, "irq high after bit 0 cleared");
    read_expect(AddrIrqStatus, 32'h2, 1'b0);
    write_expect(AddrIrqEnable, 32'h3, 1'b0);
    #1;
    check(irq === 1'b1, "irq low with bit 1 set and enabled");

    // A clear and a set of bit 1 in one cycle leave it set, bit 0 is set by its own event
    only = '0;
    only.llr_error = 1'b1;
    access (1'b1, AddrIrqStatus, 32'h3, only, value, error);
    read_expect(AddrIrqStatus, 32'h2, 1'b0);
    only = '0;
    only.req_error = 1'b1;
    access (1'b1, AddrIrqStatus, 32'h3, only, value, error);
    read_expect(AddrIrqStatus, 32'h1, 1'b0);
    write_expect(AddrIrqStatus, 32'h1, 1'b0);
    read_expect(AddrIrqStatus, 32'h0, 1'b0);
    #1;
    check(irq === 1'b0, "irq high with IRQ_STATUS 0");

    // A counter write and an event of that counter in one cycle: the write wins
    access (1'b1, AddrJobs, 32'h5A5A_5A5A, all_events(2), value, error);
    read_expect(AddrJobs, 32'd0, 1'b0);
    read_expect(AddrIdDiscards, 32'd4, 1'b0);
    read_expect(AddrSizesSkipped, 32'd12, 1'b0);
    for (int index = 0; index < NumCounterRegs; index++) begin
      write_expect(AddrJobs + 12'(4 * index), $urandom(), 1'b0);
      read_expect(AddrJobs + 12'(4 * index), 32'd0, 1'b0);
    end

    // Reads during events see the counter of the access cycle
    pulse(all_events(1), 7);
    read_expect(AddrJobs, 32'd7, 1'b0);
    read_expect(AddrSizesSkipped, 32'd7, 1'b0);
  endtask

  // Saturation. The counter is preset near its top through the hierarchy, because 2^32 events
  // take too long to simulate.
  task automatic test_saturate();
    for (int index = 0; index < NumCounterRegs; index++) begin
      u_dut.counter[index] = 32'hFFFF_FFFD;
    end
    pulse(all_events(4), 1);
    read_expect(AddrJobs, 32'hFFFF_FFFE, 1'b0);
    read_expect(AddrSizesSkipped, 32'hFFFF_FFFF, 1'b0);
    pulse(all_events(1), 3);
    for (int index = 0; index < NumCounterRegs; index++) begin
      read_expect(AddrJobs + 12'(4 * index), 32'hFFFF_FFFF, 1'b0);
    end
    write_expect(AddrJobs, 32'h0, 1'b0);
    read_expect(AddrJobs, 32'h0, 1'b0);
    read_expect(AddrIdDiscards, 32'hFFFF_FFFF, 1'b0);
  endtask

  // Reset in the middle of an access, then an access in the first cycle after it
  task automatic test_reset();
    logic [31:0] value;
    logic error;
    pulse(all_events(2), 5);
    write_expect(AddrIrqEnable, 32'h3, 1'b0);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= AddrIrqEnable;
    pwdata <= 32'h0;
    @(posedge clk);
    penable <= 1'b1;
    #1;
    rst_n <= 1'b0;
    #1;
    check(irq === 1'b0, "irq high in reset");
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    events <= all_events(4);
    @(posedge clk);
    @(negedge clk);
    rst_n  <= 1'b1;
    events <= '0;
    access (1'b0, AddrJobs, '0, '0, value, error);
    check(value === 32'd0 && !error, $sformatf("JOBS %h after reset", value));
    read_expect(AddrIrqEnable, 32'h0, 1'b0);
    read_expect(AddrIrqStatus, 32'h0, 1'b0);
    for (int index = 0; index < NumCounterRegs; index++) begin
      read_expect(AddrJobs + 12'(4 * index), 32'd0, 1'b0);
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "access";
    checks = 0;
    failures = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    events = '0;
    status_idle = 1'b1;
    status_core_busy = 1'b0;
    status_rsp_pending = 1'b0;
    reset_dut();
    @(posedge clk);
    case (test)
      "access": test_access();
      "events": test_events();
      "saturate": test_saturate();
      "reset": test_reset();
      default: begin
        failures++;
        $error("unknown test %s", test);
      end
    endcase
    repeat (2) @(posedge clk);
    $display("%0d checks", checks);
    $display("%0d passed, %0d failed", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
    $finish;
  end

  // Every access completes in its access phase
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready);

endmodule
