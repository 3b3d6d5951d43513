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

  logic                       clk;
  logic                       rst_n;
  logic        [ApbAddrW-1:0] paddr;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic        [        31:0] pwdata;
  logic        [         3:0] pstrb;
  logic        [         2:0] pprot;
  logic        [        31:0] prdata;
  logic                       pready;
  logic                       pslverr;
  events_t                    events;
  logic                       status_idle;
  logic                       status_core_busy;
  logic                       status_rsp_pending;
  logic                       irq;

  int                         checks;
  int                         failures;
  string                      test;
  int unsigned                cycles_out_of_reset;
  int unsigned                timing_errors;
  int unsigned                handovers;
  bit                         completed;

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

  // One APB access, setup then access phase, with events driven in either phase. The caller starts
  // just after a rising edge, and a following call starts the next setup phase at once, so calls
  // in a row make back-to-back transfers. The access phase lasts until pready, sampled at the
  // rising edge that ends it.
  int unsigned wait_states;
  bit          release_due;

  task automatic access (input logic write, input logic [11:0] address, input logic [31:0] data,
                         input events_t access_events, output logic [31:0] read_data,
                         output logic error, input events_t setup_events = '0);
    release_due = 1'b0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= 4'($urandom());
    pprot   <= 3'($urandom());
    events  <= setup_events;
    @(posedge clk);
    penable <= 1'b1;
    events  <= access_events;
    wait_states = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1 || wait_states > 4) break;
      wait_states++;
    end
    check(pready === 1'b1, $sformatf("access to %h not completed", address));
    read_data = prdata;
    error = pslverr;
    release_due = 1'b1;
  endtask

  // The bus goes idle after a transfer that nothing follows in the time step of its last edge.
  // The release is made just after that edge, in a time step of its own, because Verilator keeps
  // the first of two nonblocking writes of one signal in a time step of a suspended process,
  // which would drop the setup phase of a back-to-back transfer.
  always @(posedge clk) begin
    #1;
    if (release_due) begin
      psel    <= 1'b0;
      penable <= 1'b0;
      events  <= '0;
      release_due = 1'b0;
    end
  end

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
    release_due = 1'b0;
    psel    <= 1'b0;
    penable <= 1'b0;
    events  <= pulse_events;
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

    // Reads after a run of events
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
    release_due = 1'b0;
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

  // Transfers with no idle cycle between them. A read returns the register as it stood in its
  // setup cycle: events up to the cycle before it are counted, events in its setup or access
  // cycle are left for the next read, and a write that completed just before is seen.
  task automatic test_back_to_back();
    logic [31:0] value;
    logic error;
    events_t job_only;
    events_t error_only;
    job_only = '0;
    job_only.job = 1'b1;
    error_only = '0;
    error_only.req_error = 1'b1;

    // Write then read of the same register
    write_expect(AddrIrqEnable, 32'h2, 1'b0);
    read_expect(AddrIrqEnable, 32'h2, 1'b0);
    pulse(all_events(2), 3);
    read_expect(AddrJobs, 32'd3, 1'b0);
    write_expect(AddrJobs, 32'hFFFF_FFFF, 1'b0);
    read_expect(AddrJobs, 32'd0, 1'b0);

    // Read then read of two registers, and an unlisted address among them
    read_expect(AddrId, ExpectedId, 1'b0);
    read_expect(AddrBuild, ExpectedBuild, 1'b0);
    read_expect(12'h014, 32'h0, 1'b1);
    read_expect(AddrIdDiscards, 32'd3, 1'b0);
    write_expect(12'h044, 32'hFFFF_FFFF, 1'b1);
    read_expect(AddrSizesSkipped, 32'd6, 1'b0);
    write_expect(AddrBuild, 32'h0, 1'b1);
    read_expect(AddrBuild, ExpectedBuild, 1'b0);

    // Read, write and read of IRQ_ENABLE
    read_expect(AddrIrqEnable, 32'h2, 1'b0);
    write_expect(AddrIrqEnable, 32'h1, 1'b0);
    read_expect(AddrIrqEnable, 32'h1, 1'b0);
    write_expect(AddrIrqEnable, 32'h0, 1'b0);

    // Counter reads while its event occurs. The event of the first read's access cycle is seen
    // by the second read, whose own setup and access events are seen by the third.
    write_expect(AddrJobs, 32'h0, 1'b0);
    access (1'b0, AddrJobs, '0, job_only, value, error);
    check(value === 32'd0 && !error, $sformatf("JOBS %h with an event in its access cycle", value));
    access (1'b0, AddrJobs, '0, job_only, value, error, job_only);
    check(value === 32'd1 && !error, $sformatf(
          "JOBS %h after an event in the previous access cycle", value));
    read_expect(AddrJobs, 32'd3, 1'b0);
    read_expect(AddrJobs, 32'd3, 1'b0);

    // IRQ_STATUS likewise, and an event in the setup cycle of a write that clears the bit
    write_expect(AddrIrqStatus, 32'h3, 1'b0);
    access (1'b0, AddrIrqStatus, '0, '0, value, error, error_only);
    check(value === 32'h0 && !error, $sformatf(
          "IRQ_STATUS %h with an event in its setup cycle", value));
    read_expect(AddrIrqStatus, 32'h1, 1'b0);
    access (1'b1, AddrIrqStatus, 32'h1, '0, value, error, error_only);
    read_expect(AddrIrqStatus, 32'h0, 1'b0);

    // STATUS is sampled in the setup cycle
    fork
      access (1'b0, AddrStatus, '0, '0, value, error);
      begin
        @(posedge clk);
        status_idle <= 1'b0;
        status_core_busy <= 1'b1;
      end
    join
    check(value === 32'h1 && !error, $sformatf("STATUS %h, changed in its access cycle", value));
    read_expect(AddrStatus, 32'h2, 1'b0);
    status_idle <= 1'b1;
    status_core_busy <= 1'b0;
    read_expect(AddrStatus, 32'h1, 1'b0);

    // Every address of the space, each unlisted one read and written
    for (int address = 0; address < 4096; address++) begin
      bit listed = address inside {AddrId, AddrBuild, AddrStatus, AddrIrqStatus, AddrIrqEnable} ||
          (address >= AddrJobs && address <= AddrIdDiscards && address % 4 == 0);
      if (listed) continue;
      read_expect(12'(address), 32'h0, 1'b1);
      write_expect(12'(address), 32'hFFFF_FFFF, 1'b1);
    end
    read_expect(AddrIrqEnable, 32'h0, 1'b0);
    read_expect(AddrJobs, 32'd3, 1'b0);
    check(handovers >= 20, $sformatf("%0d back-to-back transfers", handovers));
  endtask

  // Transfers in the first cycle after reset. A setup cycle there is served at once and returns
  // the reset value. A transfer held through the reset, whose access phase reaches that cycle,
  // waits there for one cycle and then completes. Each reset falls in a back-to-back stream, in
  // a setup cycle, in an access cycle or before the transfer starts.
  task automatic test_first_cycle();
    logic [31:0] value;
    logic error;
    for (int round = 0; round < 8; round++) begin
      bit held = round >= 4;
      bit write = round[0];
      pulse(all_events(1), 2);
      write_expect(AddrIrqEnable, 32'h3, 1'b0);
      read_expect(AddrJobs, 32'd2, 1'b0);

      // A write of 1 or a read of IRQ_ENABLE, cut by a reset at a random point of a cycle
      if (round >= 6) begin
        #(1 + $urandom % 8);
        rst_n <= 1'b0;
        @(posedge clk);
      end
      release_due = 1'b0;
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= write;
      paddr   <= AddrIrqEnable;
      pwdata  <= 32'h1;
      if (round >= 2) begin
        @(posedge clk);
        penable <= 1'b1;
      end
      if (round < 6) begin
        #(1 + $urandom % 8);
        rst_n <= 1'b0;
      end
      @(posedge clk);

      if (!held) begin
        psel    <= 1'b0;
        penable <= 1'b0;
        repeat (1 + $urandom % 3) @(posedge clk);
        rst_n <= 1'b1;
        read_expect(write ? AddrJobs : AddrIrqEnable, 32'h0, 1'b0);
        check(wait_states == 0, "wait state on a transfer set up in the first cycle after reset");
      end else begin
        penable <= 1'b1;
        repeat ($urandom % 3) @(posedge clk);
        rst_n <= 1'b1;
        wait_states = 0;
        forever begin
          @(posedge clk);
          if (pready === 1'b1 || wait_states > 4) break;
          wait_states++;
        end
        check(wait_states == 1 && prdata === 32'h0 && pslverr === 1'b0, $sformatf(
              "%s held through reset: %0d wait states, prdata %h pslverr %b",
              write ? "write" : "read",
              wait_states,
              prdata,
              pslverr
              ));
        release_due = 1'b1;
      end

      // The next transfers follow at once
      read_expect(AddrIrqEnable, (held && write) ? 32'h1 : 32'h0, 1'b0);
      write_expect(AddrIrqEnable, 32'h2, 1'b0);
      read_expect(AddrIrqEnable, 32'h2, 1'b0);
      read_expect(AddrIdDiscards, 32'h0, 1'b0);
      write_expect(AddrJobs, 32'h0, 1'b0);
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
      "back_to_back": test_back_to_back();
      "first_cycle": test_first_cycle();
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

  // Register timing, checked in every cycle. pready is high in the access cycle of a transfer,
  // except that an access phase reaching the first cycle after reset waits there for one cycle.
  // prdata and pslverr are 0 outside the cycle that completes a transfer, and prdata is 0 on a
  // write and on an error.
  bit reset_seen;

  always @(posedge clk) begin
    bit expect_ready;
    bit completing;
    cycles_out_of_reset = !rst_n ? 0 : cycles_out_of_reset < 8 ? cycles_out_of_reset + 1 : 8;
    expect_ready = psel && penable && cycles_out_of_reset >= 2;
    completing = psel && penable && pready;
    if (reset_seen && (pready !== expect_ready ||
        ((!completing || pwrite || pslverr) && prdata !== '0) ||
        (!completing && pslverr !== 1'b0))) begin
      timing_errors++;
      check(1'b0, $sformatf(
            "psel %b penable %b pwrite %b %0d cycles after reset: pready %b prdata %h pslverr %b",
            psel,
            penable,
            pwrite,
            cycles_out_of_reset,
            pready,
            prdata,
            pslverr
            ));
    end
    if (completed && psel && !penable) handovers++;
    completed = completing;
    if (!rst_n) reset_seen = 1'b1;
  end

endmodule
