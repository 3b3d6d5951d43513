// Unit testbench of the two-port RAM wrapper, against a plain array
`timescale 1ns / 1ps

// One wrapper with its own stimulus and reference
module tb_ram_lane #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        active,
    input  int unsigned same_percent,
    input  int unsigned read_percent,
    input  int unsigned write_percent,
    output int unsigned checks,
    output int unsigned errors,
    output int unsigned same_address,
    output int unsigned held_checks
);

  logic             read_enable;
  logic [AddrW-1:0] read_addr;
  logic [Width-1:0] rdata;
  logic             write_enable;
  logic [AddrW-1:0] write_addr;
  logic [Width-1:0] wdata;

  cal_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk,
      .rst_n,
      .read_enable,
      .read_addr,
      .rdata,
      .write_enable,
      .write_addr,
      .wdata
  );

  // Reference
  logic [Width-1:0] model        [Depth];
  bit   [Depth-1:0] known;
  logic [Width-1:0] expected;
  bit               expect_known;
  bit               read_last;

  // A small window of addresses keeps reads landing on written words
  function automatic logic [AddrW-1:0] pick_address(bit near);
    int unsigned base;
    base = near ? (Depth / 3) : 0;
    if (near) return AddrW'(base + $urandom_range(0, 15));
    return AddrW'($urandom_range(0, Depth - 1));
  endfunction

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) word[i+:32] = $urandom();
    return word;
  endfunction

  initial begin
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_addr = '0;
    write_addr = '0;
    wdata = '0;
  end

  // Stimulus, changed on the falling edge
  always @(negedge clk) begin
    bit near;
    near = $urandom_range(0, 1) == 1;
    read_enable = active && rst_n && $urandom_range(0, 99) < read_percent;
    write_enable = active && $urandom_range(0, 99) < write_percent;
    write_addr = pick_address(near);
    wdata = random_word();
    if ($urandom_range(0, 99) < same_percent) begin
      read_addr = write_addr;
    end else begin
      read_addr = pick_address(near);
    end
    if (!read_enable && $urandom_range(0, 1) == 1) begin
      read_addr = 'x;
    end
    if (!write_enable && $urandom_range(0, 1) == 1) begin
      write_addr = 'x;
      wdata = 'x;
    end
  end

  // A reset leaves every word unknown, because the live value table restarts at bank 0. Writes
  // during reset come without reads, as the emitter's clear does, and are kept.
  always @(negedge rst_n) known <= '0;

  always @(posedge clk) begin
    if (read_enable) begin
      expected <= model[read_addr];
      expect_known <= known[read_addr];
      if (write_enable && write_addr == read_addr) same_address <= same_address + 1;
    end
    if (write_enable) begin
      model[write_addr] <= wdata;
      known[write_addr] <= 1'b1;
    end
    read_last <= read_enable;
  end

  initial begin
    checks = 0;
    errors = 0;
    same_address = 0;
    held_checks = 0;
    expect_known = 1'b0;
    read_last = 1'b0;
  end

  // rdata is compared just before the next rising edge
  always @(negedge clk) begin
    if (rst_n && expect_known) begin
      checks <= checks + 1;
      if (!read_last) held_checks <= held_checks + 1;
      if (rdata !== expected) begin
        errors <= errors + 1;
        if (errors < 10) begin
          $error("ram %0dx%0d: rdata %h, expected %h (%0s)", Depth, Width, rdata, expected,
                 read_last ? "read" : "held");
        end
      end
    end
  end

endmodule

module tb_ram;

`ifdef CAL_ASAP7_MACROS
  localparam bit Macros = 1'b1;
`else
  localparam bit Macros = 1'b0;
`endif
  localparam int unsigned Lanes = 5;

  logic clk;
  logic rst_n;
  logic active;
  int unsigned same_percent;
  int unsigned read_percent;
  int unsigned write_percent;
  int unsigned checks[Lanes];
  int unsigned errors[Lanes];
  int unsigned same_address[Lanes];
  int unsigned held_checks[Lanes];

  initial clk = 1'b0;
  always #1.176 clk = ~clk;

  // Node table, pending list, id bitmap, and two arrays two tiles wide that end inside a row, one
  // on each macro
  localparam int unsigned LaneDepth[Lanes] = '{992, 1024, 128, 300, 96};
  localparam int unsigned LaneWidth[Lanes] = '{64, 57, 64, 100, 100};

  int unsigned table_bits[Lanes];
  int unsigned tile_words[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    tb_ram_lane #(
        .Depth(LaneDepth[lane]),
        .Width(LaneWidth[lane])
    ) u_lane (
        .clk,
        .rst_n,
        .active,
        .same_percent,
        .read_percent,
        .write_percent,
        .checks      (checks[lane]),
        .errors      (errors[lane]),
        .same_address(same_address[lane]),
        .held_checks (held_checks[lane])
    );

`ifdef CAL_ASAP7_MACROS
    assign table_bits[lane] = $bits(u_lane.u_ram.g_macro.live_bank);
    assign tile_words[lane] = u_lane.u_ram.g_macro.TileDepth;
`else
    assign table_bits[lane] = 0;
    assign tile_words[lane] = 0;
`endif
  end

  // Phases of traffic: mixed, reads and writes on one address, reads alone, writes alone
  task automatic phase(int unsigned cycles, int unsigned same, int unsigned reads,
                       int unsigned writes);
    same_percent  = same;
    read_percent  = reads;
    write_percent = writes;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    string test_name;
    int unsigned cycles;
    int unsigned total_checks;
    int unsigned total_errors;
    int unsigned failed;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = Macros ? "macros" : "flops";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20_000;
    $display("ram %s: %0s, %0d cycles a phase", test_name, Macros ? "macro banks" : "flop array",
             cycles);
    failed = 0;
    if (test_name != (Macros ? "macros" : "flops")) begin
      $error("test %s does not match the build of the wrapper", test_name);
      failed++;
    end

    active = 1'b0;
    same_percent = 0;
    read_percent = 0;
    write_percent = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n  = 1'b1;
    active = 1'b1;

    phase(cycles, 25, 70, 60);
    phase(cycles / 4, 90, 95, 95);
    phase(cycles / 4, 10, 100, 0);
    phase(cycles / 4, 10, 0, 100);
    phase(cycles / 4, 25, 30, 30);

    // Contents are lost at a reset, and traffic resumes behind it
    reset(40);
    phase(cycles, 25, 70, 60);
    active = 1'b0;
    repeat (4) @(posedge clk);

    total_checks = 0;
    total_errors = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      $display("lane %0d, %0dx%0d: %0d checks, %0d held, %0d same-address writes, %0d errors",
               lane, LaneDepth[lane], LaneWidth[lane], checks[lane], held_checks[lane],
               same_address[lane], errors[lane]);
      total_checks += checks[lane];
      total_errors += errors[lane];
      if (checks[lane] < cycles / 2 || held_checks[lane] < cycles / 20
          || same_address[lane] < cycles / 20) begin
        $error("lane %0d saw too few checks, held words or same-address writes", lane);
        failed++;
      end
      // Every lane must have been mapped onto the macro banks, short arrays on the short macro
      if (Macros && (table_bits[lane] != LaneDepth[lane]
          || tile_words[lane] != (LaneDepth[lane] <= 128 ? 128 : 256))) begin
        $error("lane %0d is not built on the macro banks it needs", lane);
        failed++;
      end
    end

    $display("%0d passed, %0d failed", total_checks - total_errors, total_errors + failed);
    if (total_errors + failed != 0) $fatal(1, "ram %s failed", test_name);
    $finish;
  end

endmodule
