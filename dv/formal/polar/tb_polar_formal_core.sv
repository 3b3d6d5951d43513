// Random-stimulus run of the core's lazy-copy, list and progress properties
`timescale 1ns / 1ps

module tb_polar_formal_core;
  import cal_polar_pkg::role_t;

  // N = 8 with four paths of four elements, or N = 16 with two paths of eight
`ifdef CAL_POLAR_FORMAL_N16
  localparam int unsigned LogMaxN = 4;
  localparam int unsigned ListSize = 2;
  localparam int unsigned PePerPath = 8;
  localparam int unsigned DecodeBound = 85;
`else
  localparam int unsigned LogMaxN = 3;
  localparam int unsigned ListSize = 4;
  localparam int unsigned PePerPath = 4;
  localparam int unsigned DecodeBound = 45;
`endif
  localparam int unsigned Rntis = 2;
  localparam int unsigned N = 1 << LogMaxN;

  int unsigned                                 cycles = 20000;
  // Every leaf an information bit and no early stop, for the longest decode, in every table or
  // in the one drawn last
  bit                                          all_information = 1'b0;
  bit                                          full_table = 1'b0;

  logic                                        clk = 1'b0;
  logic                                        rst_n = 1'b0;

  logic                                        dec_valid;
  logic        [                    1:0]       table_load;
  logic        [          PePerPath-1:0][ 4:0] chan_llr_a;
  logic        [          PePerPath-1:0][ 4:0] chan_llr_b;
  logic                                        out_ready;
  logic                                        req_table_set;
  logic                                        req_chan_buffer;
  logic        [  cal_polar_pkg::AW-1:0]       req_a;
  logic        [cal_polar_pkg::CrcW-1:0]       req_crc_start;
  logic        [              Rntis-1:0][15:0] req_rnti;
  logic        [              Rntis-1:0]       req_rnti_mask;
  logic        [                    6:0]       req_metric_limit;
  logic        [                  N-1:0]       leaf_frozen;
  role_t       [                  N-1:0]       leaf_role;

  always #1 clk = !clk;

  cal_polar_formal_core #(
      .LogMaxN    (LogMaxN),
      .ListSize   (ListSize),
      .PePerPath  (PePerPath),
      .Rntis      (Rntis),
      .DecodeBound(DecodeBound)
  ) u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .dec_valid       (dec_valid),
      .table_load      (table_load),
      .chan_llr_a      (chan_llr_a),
      .chan_llr_b      (chan_llr_b),
      .out_ready       (out_ready),
      .req_table_set   (req_table_set),
      .req_chan_buffer (req_chan_buffer),
      .req_a           (req_a),
      .req_crc_start   (req_crc_start),
      .req_rnti        (req_rnti),
      .req_rnti_mask   (req_rnti_mask),
      .req_metric_limit(req_metric_limit),
      .leaf_frozen     (leaf_frozen),
      .leaf_role       (leaf_role)
  );

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // A table of any frozen set with at least one information bit, and legal roles for A
  task automatic draw_table();
    logic [cal_polar_pkg::AW-1:0] a;
    a = cal_polar_pkg::AW'($urandom_range(cal_polar_pkg::MaxA, cal_polar_pkg::MinA));
    full_table = all_information || chance(10);
    if (full_table || chance(30)) begin
      leaf_frozen = '0;
    end else begin
      leaf_frozen = N'($urandom());
      leaf_frozen[$urandom_range(N-1)] = 1'b0;
    end
    for (int index = 0; index < N; index++) begin
      leaf_role[index].crc = !full_table && chance(60);
      if (leaf_role[index].crc) begin
        leaf_role[index].index = cal_polar_pkg::RoleIdxW'($urandom_range(cal_polar_pkg::CrcW - 1));
      end else begin
        leaf_role[index].index = cal_polar_pkg::RoleIdxW'($urandom_range(a - 1));
      end
    end
    req_a = a;
  endtask

  // Descriptor fields and handshakes for the next cycle. The table of the set named by the
  // descriptor is loaded first, so the descriptor's A fits its roles.
  task automatic draw_choices();
    if (!dec_valid || u_harness.dec_ready) begin
      req_table_set = 1'($urandom_range(1));
      if (chance(50)) begin
        draw_table();
        table_load = 2'b01 << req_table_set;
        dec_valid  = 1'b0;
      end else begin
        table_load = '0;
        dec_valid  = chance(40) && u_harness.tables[req_table_set] == u_harness.table_next;
      end
    end
    req_chan_buffer = 1'($urandom_range(1));
    req_crc_start = cal_polar_pkg::CrcW'($urandom());
    req_rnti = {$urandom(), $urandom()};
    req_rnti_mask = chance(20) ? Rntis'(1) : Rntis'($urandom_range(3, 1));
    req_metric_limit = full_table || chance(50) ? '0 : 7'($urandom());
    for (int element = 0; element < PePerPath; element++) begin
      chan_llr_a[element] = 5'($urandom());
      chan_llr_b[element] = 5'($urandom());
    end
    out_ready = chance(60);
  endtask

  // Events the run must reach
  int unsigned decodes = 0;
  int unsigned shared_reads = 0;
  int unsigned full_lists = 0;
  int unsigned passes_cleared = 0;
  int unsigned found = 0;
  int unsigned crc_stops = 0;
  int unsigned metric_stops = 0;
  int unsigned longest = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      shared_reads <= shared_reads + 32'(|u_harness.read_shared);
      full_lists <= full_lists + 32'(u_harness.decoding && u_harness.live[ListSize-1]);
      passes_cleared <= passes_cleared + 32'(u_harness.decoding && |u_harness.failed_now
          && !u_harness.failed_now[0]);
      if (u_harness.out_valid && out_ready) begin
        decodes <= decodes + 1;
        found <= found + 32'(u_harness.out_rsp.end_kind == cal_polar_pkg::EndFound);
        crc_stops <= crc_stops + 32'(u_harness.out_rsp.end_kind == cal_polar_pkg::EndCrcStop);
        metric_stops <= metric_stops
            + 32'(u_harness.out_rsp.end_kind == cal_polar_pkg::EndMetricStop);
      end
      if (u_harness.out_valid && 32'(u_harness.cycles) > longest) begin
        longest <= 32'(u_harness.cycles);
      end
    end
  end

  initial begin
    dec_valid = 1'b0;
    void'($value$plusargs("CYCLES=%d", cycles));
    all_information = $test$plusargs("ALL_INFORMATION");
    draw_table();
    table_load = 2'b11;
    draw_choices();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      draw_choices();
    end

    @(negedge clk);
    $display("decodes %0d, found %0d, CRC stops %0d, metric stops %0d", decodes, found, crc_stops,
             metric_stops);
    $display("shared reads %0d, full lists %0d, cleared pass flags %0d, longest decode %0d cycles",
             shared_reads, full_lists, passes_cleared, longest);
    if (decodes < 50 || longest != DecodeBound || shared_reads == 0 || full_lists == 0 || passes_cleared == 0 || found == 0
        || crc_stops == 0 || metric_stops == 0) begin
      $error("the run did not reach every case");
      $display("0 passed, 1 failed");
    end else begin
      $display("1 passed, 0 failed");
    end
    $finish;
  end

endmodule
