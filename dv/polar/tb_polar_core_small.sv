// Testbench of the list decoder core at small sizes
`timescale 1ns / 1ps
`include "cal_polar_typedef.svh"

// One core of the given size, fed with one decode at a time. Where the list and widths are the
// shipped ones, every outcome must equal the reference model's. Other sizes decode clean
// codewords of payload bits alone, which must come back whole, and random codes and channels,
// whose outcomes are only checked for range while the core's own assertions watch the datapath.
module tb_polar_core_small_run #(
    parameter int unsigned LogMaxN = 4,
    parameter int unsigned ListSize = 8,
    parameter int unsigned PePerPath = 8,
    parameter int unsigned Rntis = 8,
    parameter int unsigned ChanBits = 7,
    parameter int unsigned IntBits = 8,
    parameter int unsigned MetricBits = 12,
    parameter int unsigned LimitBits = 11,
    parameter int unsigned Decodes = 300,
    parameter int unsigned Seed = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    output bit          done,
    output int unsigned passed,
    output int unsigned failed
);
  import cal_polar_ref_pkg::*;
  import cal_polar_pkg::CrcW;
  import cal_polar_pkg::MaxA;
  import cal_polar_pkg::MaxK;
  import cal_polar_pkg::MinA;
  import cal_polar_pkg::RntiW;
  import cal_polar_pkg::EndFound;

  localparam cal_polar_pkg::cal_polar_cfg_t Cfg = '{
      ListSize: ListSize,
      PePerPath: PePerPath,
      Sizes: cal_polar_pkg::PolarCfg.Sizes,
      Rntis: Rntis,
      LlrBits: cal_polar_pkg::PolarCfg.LlrBits,
      ChanBits: ChanBits,
      IntBits: IntBits,
      MetricBits: MetricBits,
      LimitBits: LimitBits
  };
  localparam int unsigned MaxN = 1 << LogMaxN;
  localparam int unsigned ChanRowW = LogMaxN - $clog2(PePerPath);
  localparam int ChanMax = (1 << (ChanBits - 1)) - 1;
  localparam bit Exact = ListSize == 8 && Rntis == 8 && ChanBits == 7 && IntBits == 8 &&
      MetricBits == 12 && LimitBits == 11;
  localparam int unsigned StallLimit = 64 * MaxN;

  `CAL_POLAR_TYPEDEF_INTERNAL(Cfg, LogMaxN)

  logic                                                        dec_valid;
  logic                                                        dec_ready;
  decode_req_t                                                 dec_req;
  code_table_t [cal_polar_pkg::NumTableSets-1:0]               tables;
  logic                                                        chan_buffer;
  logic        [                   ChanRowW-1:0]               chan_row_a;
  logic        [                   ChanRowW-1:0]               chan_row_b;
  logic        [                  PePerPath-1:0][ChanBits-1:0] chan_llr_a;
  logic        [                  PePerPath-1:0][ChanBits-1:0] chan_llr_b;
  logic                                                        out_valid;
  logic                                                        out_ready;
  decode_rsp_t                                                 out_rsp;
  logic                                                        idle;

  cal_polar_core_small #(
      .LogMaxN   (LogMaxN),
      .ListSize  (ListSize),
      .PePerPath (PePerPath),
      .Rntis     (Rntis),
      .ChanBits  (ChanBits),
      .IntBits   (IntBits),
      .MetricBits(MetricBits),
      .LimitBits (LimitBits)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .dec_valid  (dec_valid),
      .dec_ready  (dec_ready),
      .dec_req    (dec_req),
      .tables     (tables),
      .chan_buffer(chan_buffer),
      .chan_row_a (chan_row_a),
      .chan_row_b (chan_row_b),
      .chan_llr_a (chan_llr_a),
      .chan_llr_b (chan_llr_b),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_rsp    (out_rsp),
      .idle       (idle)
  );

  // Channel buffers
  logic [ChanBits-1:0] chan_mem[2][MaxN];

  for (genvar i = 0; i < PePerPath; i++) begin : g_chan_read
    assign chan_llr_a[i] = chan_mem[chan_buffer][PePerPath*chan_row_a+i];
    assign chan_llr_b[i] = chan_mem[chan_buffer][PePerPath*chan_row_b+i];
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("N %0d L %0d: CHECK FAILED: %s", MaxN, ListSize, what);
    end
  endfunction

  // A code of k leaves. Payload roles come first, so a clean codeword also satisfies the CRC
  // roles that follow them. A code this short holds only some of the A payload bits, and the core
  // leaves the others as they were, so only decided bits are compared.
  function automatic ref_code_t small_code(int unsigned k, int unsigned crc_roles, bit shuffle);
    ref_code_t code;
    int unsigned leaves[$];
    int unsigned payload_index[$];
    int unsigned crc_index[$];
    code = '{default: 0};
    code.valid = 1'b1;
    code.n_log = LogMaxN;
    code.n = MaxN;
    code.k = k;
    code.a = $urandom_range(MaxA, (k > MinA) ? k : MinA);
    code.crc_start = ref_crc_start(code.a);
    for (int unsigned i = 0; i < MaxN; i++) leaves.push_back(i);
    leaves.shuffle();
    leaves = leaves[0:k-1];
    leaves.sort();
    for (int unsigned i = 0; i < 512; i++) code.frozen[i] = 1'b1;
    foreach (leaves[j]) begin
      code.frozen[leaves[j]] = 1'b0;
      code.info_index[j] = leaves[j];
    end
    for (int unsigned j = 0; j < code.a; j++) payload_index.push_back(j);
    for (int unsigned j = 0; j < CrcW; j++) crc_index.push_back(j);
    payload_index.shuffle();
    crc_index.shuffle();
    for (int unsigned j = 0; j < k; j++) begin
      code.role_crc[j]   = j >= k - crc_roles;
      code.role_index[j] = code.role_crc[j] ? crc_index[j] : payload_index[j];
    end
    if (shuffle) begin
      for (int unsigned j = 0; j < k; j++) begin
        int unsigned other = $urandom_range(k - 1, 0);
        bit crc = code.role_crc[j];
        int index = code.role_index[j];
        code.role_crc[j] = code.role_crc[other];
        code.role_index[j] = code.role_index[other];
        code.role_crc[other] = crc;
        code.role_index[other] = index;
      end
    end
    return code;
  endfunction

  // Code bits of a payload, with the CRC bits scrambled by the RNTI
  function automatic void encode(ref_code_t code, bit [MaxA-1:0] payload, bit [RntiW-1:0] rnti,
                                 output bit x[MaxN]);
    bit [CrcW-1:0] parity;
    parity = ref_crc_bits(payload, code.a);
    for (int unsigned c = 8; c < CrcW; c++) begin
      parity[c] ^= rnti[CrcW-1-c];
    end
    foreach (x[i]) x[i] = 1'b0;
    for (int unsigned j = 0; j < code.k; j++) begin
      x[code.info_index[j]] = code.role_crc[j] ? parity[code.role_index[j]]
                                                 : payload[code.role_index[j]];
    end
    for (int unsigned half = 1; half < MaxN; half *= 2) begin
      for (int unsigned base = 0; base < MaxN; base += 2 * half) begin
        for (int unsigned i = base; i < base + half; i++) x[i] ^= x[i+half];
      end
    end
  endfunction

  function automatic code_table_t code_table(ref_code_t code);
    code_table_t table_value;
    table_value = '0;
    for (int unsigned i = 0; i < MaxN; i++) table_value.zero[MaxN+i] = code.frozen[i];
    for (int unsigned h = MaxN - 1; h >= 1; h--) begin
      table_value.zero[h] = table_value.zero[2*h] && table_value.zero[2*h+1];
    end
    for (int unsigned j = 0; j < code.k; j++) begin
      table_value.role[j].crc   = code.role_crc[j];
      table_value.role[j].index = cal_polar_pkg::RoleIdxW'(code.role_index[j]);
    end
    return table_value;
  endfunction

  int unsigned serial;
  bit          set;
  int unsigned ends    [3];
  int unsigned longest;

  // One decode: table set and channel buffer alternate, the outcome is taken under backpressure
  task automatic decode(ref_code_t code, int chan[512], bit [RntiW-1:0] rnti[8], bit [7:0] mask,
                        int unsigned limit, output decode_rsp_t seen);
    int unsigned cycles = 0;
    bit valid_seen = 1'b0;
    tables[set] = code_table(code);
    for (int unsigned i = 0; i < MaxN; i++) chan_mem[set][i] = ChanBits'(chan[i]);
    dec_req = '0;
    dec_req.table_set = set;
    dec_req.chan_buffer = set;
    dec_req.log_n = cal_polar_pkg::LogNW'(LogMaxN);
    dec_req.a = cal_polar_pkg::AW'(code.a);
    dec_req.k = cal_polar_pkg::KW'(code.k);
    dec_req.crc_start = code.crc_start;
    for (int unsigned r = 0; r < Rntis; r++) begin
      dec_req.rnti[r] = rnti[r];
      dec_req.rnti_mask[r] = mask[r];
    end
    dec_req.metric_limit = LimitBits'(limit);
    dec_valid = 1'b1;
    do @(posedge clk); while (!dec_ready);
    @(negedge clk);
    dec_valid = 1'b0;
    set = !set;
    while (1) begin
      out_ready = $urandom_range(3, 0) != 0;
      @(posedge clk);
      if (out_valid && !valid_seen) begin
        valid_seen = 1'b1;
        if (cycles + 1 > longest) longest = cycles + 1;
      end
      if (out_valid && out_ready) break;
      @(negedge clk);
      if (++cycles > StallLimit) begin
        check(1'b0, $sformatf("decode %0d: no outcome in %0d cycles", serial, StallLimit));
        seen = '0;
        return;
      end
    end
    seen = out_rsp;
    if (seen.end_kind < 3) ends[seen.end_kind]++;
    @(negedge clk);
    out_ready = 1'b0;
    serial++;
  endtask

  // One decode of each kind in turn: a clean codeword, a noisy one, and a shuffled code
  task automatic run_one(int unsigned round);
    int unsigned kind = round % 3;
    int unsigned k = $urandom_range((MaxN < MaxK) ? MaxN : MaxK, 1);
    int unsigned crc_roles = (kind == 0 && !Exact) ? 0 : $urandom_range((k < 9) ? k - 1 : 8, 0);
    ref_code_t code = small_code(k, crc_roles, kind == 2 && round % 2 == 1);
    bit [MaxA-1:0] payload = '0;
    bit [MaxA-1:0] decided = '0;
    bit [RntiW-1:0] rnti[8];
    bit [7:0] mask;
    int unsigned sent;
    int unsigned limit = (round % 4 == 3) ? $urandom_range(200, 1) : 0;
    int chan[512];
    bit x[MaxN];
    decode_rsp_t seen;
    string where;

    for (int unsigned r = 0; r < 8; r++) rnti[r] = 16'($urandom);
    mask = '0;
    while (mask[Rntis-1:0] == '0) mask = 8'($urandom);
    sent = $urandom_range(Rntis - 1, 0);
    mask[sent] = 1'b1;
    for (int unsigned j = 0; j < k; j++) begin
      if (!code.role_crc[j]) begin
        payload[code.role_index[j]] = 1'($urandom);
        decided[code.role_index[j]] = 1'b1;
      end
    end
    encode(code, payload, rnti[sent], x);
    chan = '{default: 0};
    for (int unsigned i = 0; i < MaxN; i++) begin
      int magnitude = $urandom_range(ChanMax, 1);
      int noise = (kind == 0) ? 0 : int'($urandom_range(2 * ChanMax, 0)) - ChanMax;
      int value = (x[i] ? -magnitude : magnitude) + noise;
      chan[i] = (value > ChanMax) ? ChanMax : (value < -ChanMax) ? -ChanMax : value;
    end
    if (kind == 0) limit = 0;

    decode(code, chan, rnti, mask, limit, seen);
    where = $sformatf(
        "N %0d L %0d decode %0d (k %0d, a %0d, limit %0d)",
        MaxN,
        ListSize,
        serial - 1,
        k,
        code.a,
        limit
    );
    if (Exact) begin
      ref_outcome_t want = ref_decode(code, chan, rnti, mask, limit);
      check(
          seen.end_kind == cal_polar_pkg::decode_end_e'(want.end_kind)
            && seen.stop_bit == want.stop_bit && seen.rnti_index == want.rnti_index
            && seen.metric == want.metric && (seen.payload & decided) == want.payload,
          $sformatf(
          "%s: end %0d stop %0d RNTI %0d metric %0d, expected %0d %0d %0d %0d",
          where,
          seen.end_kind,
          seen.stop_bit,
          seen.rnti_index,
          seen.metric,
          want.end_kind,
          want.stop_bit,
          want.rnti_index,
          want.metric
          ));
    end else if (kind == 0) begin
      int unsigned first = 0;
      while (!mask[first]) first++;
      check(
          seen.end_kind == EndFound && (seen.payload & decided) == payload && seen.metric == '0
            && seen.rnti_index == first && seen.stop_bit == k,
          $sformatf("%s: clean codeword, end %0d metric %0d", where, seen.end_kind, seen.metric));
    end else begin
      check(
          seen.end_kind != 2'd3 && seen.stop_bit <= k
            && (seen.end_kind != EndFound || limit == 0 || seen.metric <= limit),
          $sformatf(
          "%s: end %0d stop %0d metric %0d out of range",
          where,
          seen.end_kind,
          seen.stop_bit,
          seen.metric
          ));
    end
  endtask

  initial begin
    process::self().srandom($urandom + Seed);
    dec_valid = 1'b0;
    out_ready = 1'b0;
    dec_req = '0;
    tables = '0;
    set = 1'b0;
    @(posedge rst_n);
    @(negedge clk);
    for (int unsigned round = 0; round < Decodes; round++) run_one(round);
    $display(
        "N %0d L %0d, %0d elements a path: %0d found, %0d CRC stops, %0d metric stops, longest decode %0d cycles",
        MaxN, ListSize, PePerPath, ends[0], ends[1], ends[2], longest);
    done = 1'b1;
  end

endmodule

module tb_polar_core_small;
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  // N = 16 and 8 with eight paths at the shipped widths, then the proofs' sizes
  localparam int unsigned NumRuns = 4;

  bit          done  [NumRuns];
  int unsigned passed[NumRuns];
  int unsigned failed[NumRuns];

  tb_polar_core_small_run #(
      .LogMaxN  (4),
      .ListSize (8),
      .PePerPath(8),
      .Seed     (1)
  ) u_exact_16 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  tb_polar_core_small_run #(
      .LogMaxN  (3),
      .ListSize (8),
      .PePerPath(4),
      .Seed     (2)
  ) u_exact_8 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  tb_polar_core_small_run #(
      .LogMaxN   (4),
      .ListSize  (4),
      .PePerPath (8),
      .Rntis     (2),
      .ChanBits  (5),
      .IntBits   (6),
      .MetricBits(8),
      .LimitBits (7),
      .Seed      (3)
  ) u_list_4 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  tb_polar_core_small_run #(
      .LogMaxN   (3),
      .ListSize  (2),
      .PePerPath (4),
      .Rntis     (2),
      .ChanBits  (5),
      .IntBits   (6),
      .MetricBits(8),
      .LimitBits (7),
      .Seed      (4)
  ) u_list_2 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;
    total_passed = 0;
    total_failed = 0;
    wait (done[0] && done[1] && done[2] && done[3]);
    for (int run = 0; run < NumRuns; run++) begin
      total_passed += passed[run];
      total_failed += failed[run];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

endmodule
