// Unit testbench of the polar list decoder core
`timescale 1ns / 1ps

module tb_polar_core;
  import cal_polar_pkg::*;
  import cal_polar_ref_pkg::*;

  localparam int unsigned CoreCycleTarget = 1250;
  localparam int unsigned StallLimit = 20_000;
  localparam int unsigned ZeroSizes = MaxLogN;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever begin
      #1.176 clk = 1'b1;
      #1.177 clk = 1'b0;
    end
  end

  // Design under test
  logic                                      dec_valid;
  logic                                      dec_ready;
  decode_req_t                               dec_req;
  code_table_t [NumTableSets-1:0]            tables;
  logic                                      chan_buffer;
  logic        [    ChanRowW-1:0]            chan_row_a;
  logic        [    ChanRowW-1:0]            chan_row_b;
  logic        [ ChanRowLlrs-1:0][ChanW-1:0] chan_llr_a;
  logic        [ ChanRowLlrs-1:0][ChanW-1:0] chan_llr_b;
  logic                                      out_valid;
  logic                                      out_ready;
  decode_rsp_t                               out_rsp;
  logic                                      idle;

  cal_polar_core u_dut (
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

  // Channel buffers, read combinationally by row
  logic [ChanW-1:0] chan_mem[NumChanBuffers][MaxN];

  for (genvar i = 0; i < ChanRowLlrs; i++) begin : g_chan_read
    assign chan_llr_a[i] = chan_mem[chan_buffer][ChanRowLlrs*chan_row_a+i];
    assign chan_llr_b[i] = chan_mem[chan_buffer][ChanRowLlrs*chan_row_b+i];
  end

  // One decode: code, channel, descriptor fields and the model's outcome
  class core_case;
    string                          label;
    ref_code_t                      code;
    int                             chan            [    MaxN];
    bit              [   RntiW-1:0] rnti            [NumRntis];
    bit              [NumRntis-1:0] mask;
    int unsigned                    limit;
    bit                             table_set;
    bit                             chan_buffer;
    ref_outcome_t                   expected;
    bit                             check_found;
    bit              [    MaxA-1:0] sent_payload;
    int unsigned                    sent_rnti_index;
    bit                             measure;
    int unsigned                    serial;
    bit                             accepted;
    longint unsigned                start_cycle;
    longint unsigned                valid_cycle;
    bit                             valid_seen;
  endclass

  // Test state
  string           test_name;
  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned     checks_passed;
  int unsigned     checks_failed;
  int unsigned     messages_left = 40;
  bit              finished;
  int unsigned     serial;
  int unsigned     outcomes_taken;
  int unsigned     ready_percent = 100;
  int unsigned     ready_low_cycles;
  int unsigned     gap_percent = 20;
  bit              random_sets;
  bit              next_set;
  int unsigned     set_users           [  NumTableSets];
  int unsigned     buffer_users        [NumChanBuffers];
  core_case        in_flight           [             $];
  bit              dec_fired;
  int unsigned     end_counts          [             3];
  int unsigned     zero_seen           [     ZeroSizes];
  int unsigned     metric_stop_places  [             3];
  longint unsigned measured_cycles     [             $];
  longint unsigned measured_starts     [             $];
  bit              in_reset;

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

  function automatic void close_test(string reason);
    if (finished) return;
    finished = 1'b1;
    if (reason != "") begin
      checks_failed++;
      $display("[%0d] FAILED: %s", cycle, reason);
    end
    $display("polar_core %s: %0d decodes, %0d found, %0d CRC stops, %0d metric stops, %0d cycles",
             test_name, outcomes_taken, end_counts[EndFound], end_counts[EndCrcStop],
             end_counts[EndMetricStop], cycle);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "polar_core %s failed", test_name);
    $finish;
  endfunction

  // CRC24C column of D^(t+24), bit c for D^(23-c), from the generator polynomial
  localparam logic [CrcW-1:0] CrcPoly = 24'hB2B117;

  function automatic logic [CrcW-1:0] crc_column(int unsigned t);
    logic [CrcW-1:0] power;
    logic [CrcW-1:0] column;
    power = CrcPoly;
    for (int unsigned step = 0; step < t; step++) begin
      power = power[CrcW-1] ? ((power << 1) ^ CrcPoly) : (power << 1);
    end
    for (int unsigned c = 0; c < CrcW; c++) column[c] = power[CrcW-1-c];
    return column;
  endfunction

  function automatic logic [CrcW-1:0] crc_start_of(int unsigned a);
    logic [CrcW-1:0] start = '0;
    for (int unsigned t = a; t < a + CrcW; t++) start ^= crc_column(t);
    return start;
  endfunction

  // Transmitted CRC bits of a payload, the last 16 scrambled with the RNTI
  function automatic logic [CrcW-1:0] crc_bits(bit [MaxA-1:0] payload, int unsigned a,
                                               bit [RntiW-1:0] rnti);
    logic [CrcW-1:0] parity;
    parity = crc_start_of(a);
    for (int unsigned j = 0; j < a; j++) if (payload[j]) parity ^= crc_column(a - 1 - j);
    for (int unsigned c = 8; c < CrcW; c++) parity[c] ^= rnti[CrcW-1-c];
    return parity;
  endfunction

  // Code bits of a payload, encoded from the leaves of a code record
  function automatic void encode_leaves(ref_code_t code, bit [MaxA-1:0] payload,
                                        bit [RntiW-1:0] rnti, output bit x[MaxN]);
    logic [CrcW-1:0] parity;
    parity = crc_bits(payload, code.a, rnti);
    foreach (x[i]) x[i] = 1'b0;
    for (int unsigned k = 0; k < code.k; k++) begin
      x[code.info_index[k]] = code.role_crc[k] ? parity[code.role_index[k]]
                                                  : payload[code.role_index[k]];
    end
    for (int unsigned half = 1; half < code.n; half *= 2) begin
      for (int unsigned base = 0; base < code.n; base += 2 * half) begin
        for (int unsigned i = base; i < base + half; i++) x[i] ^= x[i+half];
      end
    end
  endfunction

  // Code tables of one code record, per the heap rule of the node map
  function automatic code_table_t code_table(ref_code_t code);
    code_table_t table_value;
    table_value.zero = '0;
    for (int unsigned i = 0; i < MaxN; i++) begin
      table_value.zero[MaxN+i] = (i >= code.n) || code.frozen[i];
    end
    for (int unsigned h = MaxN - 1; h >= 1; h--) begin
      table_value.zero[h] = table_value.zero[2*h] && table_value.zero[2*h+1];
    end
    table_value.zero[0] = $urandom_range(1, 0);
    for (int unsigned k = 0; k < MaxK; k++) begin
      if (k < code.k) begin
        table_value.role[k].crc   = code.role_crc[k];
        table_value.role[k].index = RoleIdxW'(code.role_index[k]);
      end else begin
        table_value.role[k].crc   = $urandom_range(1, 0);
        table_value.role[k].index = RoleIdxW'($urandom);
      end
    end
    return table_value;
  endfunction

  // Sizes of the zero nodes that the tree walk visits, from the node map
  function automatic void count_zero_nodes(code_table_t table_value, int unsigned log_n);
    int unsigned root = MaxN >> log_n;
    for (int unsigned h = root; h < 2 * MaxN; h++) begin
      int unsigned depth = $clog2(h + 1) - 1;
      if (table_value.zero[h] && (h == root || !table_value.zero[h/2])) begin
        int unsigned size_log = MaxLogN - depth;
        // Nodes below a zero node are never visited, and nodes outside this code's tree are skipped
        if (!outside_tree(h, root)) zero_seen[size_log]++;
      end
    end
  endfunction

  function automatic bit outside_tree(int unsigned h, int unsigned root);
    int unsigned node = h;
    while (node > root) node = node / 2;
    return node != root;
  endfunction

  // Consistency of a code record as the model gives it
  function automatic void check_code(ref_code_t code, string label);
    int unsigned count = 0;
    bit role_seen[MaxK];
    check(code.valid && code.n == (1 << code.n_log) && code.k == code.a + CrcW && code.k <= code.n,
          $sformatf(
          "%s: code record n %0d n_log %0d k %0d a %0d", label, code.n, code.n_log, code.k, code.a
          ));
    for (int unsigned i = 0; i < code.n; i++) begin
      if (!code.frozen[i]) begin
        if (count < code.k)
          check(code.info_index[count] == i, $sformatf(
                "%s: info_index[%0d] %0d, frozen map %0d", label, count, code.info_index[count], i
                ));
        count++;
      end
    end
    check(count == code.k, $sformatf("%s: %0d information leaves, k %0d", label, count, code.k));
    foreach (role_seen[i]) role_seen[i] = 1'b0;
    for (int unsigned k = 0; k < code.k; k++) begin
      int unsigned slot = code.role_crc[k] ? code.a + code.role_index[k] : code.role_index[k];
      if (slot < code.k) role_seen[slot] = 1'b1;
    end
    for (int unsigned k = 0; k < code.k; k++) begin
      check(role_seen[k], $sformatf("%s: role %0d missing", label, k));
    end
  endfunction

  // Random draws
  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967296.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic bit [MaxA-1:0] random_payload(int unsigned a);
    bit [MaxA-1:0] payload;
    for (int unsigned j = 0; j < MaxA; j++) payload[j] = (j < a) ? $urandom_range(1, 0) : 1'b0;
    return payload;
  endfunction

  // Eight RNTIs, some repeated, and a mask holding the sent one
  function automatic void random_rntis(core_case c, output bit [RntiW-1:0] sent);
    int unsigned index;
    for (int unsigned r = 0; r < NumRntis; r++) begin
      c.rnti[r] = $urandom;
      if (r != 0 && $urandom_range(7, 0) == 0) c.rnti[r] = c.rnti[$urandom_range(r-1, 0)];
    end
    c.mask = $urandom;
    index = $urandom_range(NumRntis - 1, 0);
    c.mask[index] = 1'b1;
    sent = c.rnti[index];
    c.sent_rnti_index = NumRntis;
    for (int unsigned r = 0; r < NumRntis; r++) begin
      if (c.mask[r] && c.rnti[r] == sent && c.sent_rnti_index == NumRntis) c.sent_rnti_index = r;
    end
  endfunction

  function automatic int unsigned random_a(int unsigned al_log2);
    int unsigned top = (al_log2 == 0) ? LlrsPerE - CrcW : MaxA;
    return $urandom_range(top, MinA);
  endfunction

  // Soft bits of coded bits: amplitude, then Gaussian noise of the given deviation
  function automatic void soft_bits(bit coded[], real amplitude, real sigma,
                                    output int soft_values[]);
    soft_values = new[coded.size()];
    foreach (coded[i]) begin
      real value = (coded[i] ? -amplitude : amplitude) + sigma * gaussian();
      soft_values[i] = clamp(int'(value), -128, 127);
    end
  endfunction

  function automatic core_case new_case(string label, ref_code_t code);
    core_case c = new;
    c.label = label;
    c.code = code;
    c.limit = 0;
    c.check_found = 1'b0;
    c.measure = 1'b0;
    for (int unsigned r = 0; r < NumRntis; r++) c.rnti[r] = $urandom;
    c.mask = 8'h01;
    c.sent_rnti_index = 0;
    c.sent_payload = '0;
    foreach (c.chan[i]) c.chan[i] = 0;
    return c;
  endfunction

  // Standard code of an AL and A, channel LLRs from the model's encoder and rate recovery
  function automatic core_case coded_case(string label, int unsigned a, int unsigned al_log2,
                                          real amplitude, real sigma);
    core_case c;
    bit [RntiW-1:0] sent;
    bit coded[];
    int soft_values[];
    c = new_case(label, ref_code(a, al_log2));
    check_code(c.code, label);
    random_rntis(c, sent);
    c.sent_payload = random_payload(a);
    ref_encode(c.sent_payload, a, al_log2, sent, coded);
    check(coded.size() == LlrsPerE << al_log2, $sformatf(
          "%s: encoder gave %0d bits", label, coded.size()));
    soft_bits(coded, amplitude, sigma, soft_values);
    ref_rate_recover(c.code, soft_values, c.chan);
    return c;
  endfunction

  // Channel LLRs straight from the leaves, for codes the standard does not build
  function automatic void leaf_channel(core_case c, int amplitude, real sigma);
    bit x[MaxN];
    bit [RntiW-1:0] sent;
    random_rntis(c, sent);
    c.sent_payload = random_payload(c.code.a);
    encode_leaves(c.code, c.sent_payload, sent, x);
    for (int unsigned i = 0; i < c.code.n; i++) begin
      c.chan[i] = clamp(int'((x[i] ? -amplitude : amplitude) + sigma * gaussian()), -63, 63);
    end
  endfunction

  // Hand-made code: the given leaves carry information, with the standard roles of A or shuffled.
  // A shuffled map can put a CRC bit ahead of payload bits it depends on, so a clean codeword of
  // such a code is not expected to be found.
  function automatic ref_code_t leaf_code(int unsigned a, int unsigned log_n, bit info[MaxN],
                                          bit shuffle);
    ref_code_t code;
    ref_code_t roles;
    int unsigned count = 0;
    int unsigned order[$];
    roles = ref_code(a, (a + CrcW <= LlrsPerE) ? 0 : 2);
    code = roles;
    code.n_log = log_n;
    code.n = 1 << log_n;
    for (int unsigned i = 0; i < MaxN; i++) begin
      code.frozen[i] = (i >= code.n) || !info[i];
      if (!code.frozen[i]) code.info_index[count++] = i;
    end
    if (count != code.k) $fatal(1, "hand-made code with %0d leaves for k %0d", count, code.k);
    if (shuffle) begin
      for (int unsigned k = 0; k < code.k; k++) order.push_back(k);
      order.shuffle();
      for (int unsigned k = 0; k < code.k; k++) begin
        code.role_crc[k]   = roles.role_crc[order[k]];
        code.role_index[k] = roles.role_index[order[k]];
      end
    end
    return code;
  endfunction

  // Hand-made code whose information leaves end just below leaf top, or whose last one moves to
  // the last leaf of the code
  function automatic ref_code_t window_code(int unsigned a, int unsigned log_n, int unsigned top,
                                            bit last_leaf = 1'b0);
    bit info[MaxN];
    for (int unsigned i = 0; i < MaxN; i++) info[i] = (i < top) && (i + a + CrcW >= top);
    if (last_leaf) begin
      info[top-(a+CrcW)] = 1'b0;
      info[(1<<log_n)-1] = 1'b1;
    end
    return leaf_code(a, log_n, info, 1'b0);
  endfunction

  function automatic ref_code_t top_code(int unsigned a, int unsigned log_n);
    return window_code(a, log_n, 1 << log_n);
  endfunction

  function automatic ref_code_t scattered_code(int unsigned a, int unsigned log_n);
    bit info[MaxN];
    int unsigned picked = 0;
    foreach (info[i]) info[i] = 1'b0;
    while (picked < a + CrcW) begin
      int unsigned i = $urandom_range((1 << log_n) - 1, 0);
      if (!info[i]) begin
        info[i] = 1'b1;
        picked++;
      end
    end
    return leaf_code(a, log_n, info, $urandom_range(1, 0));
  endfunction

  // Drivers change inputs at the falling edge and learn of handshakes from the monitor
  task automatic send(core_case c);
    code_table_t table_value;
    if (random_sets) begin
      c.table_set   = $urandom_range(1, 0);
      c.chan_buffer = $urandom_range(1, 0);
    end else begin
      c.table_set = next_set;
      c.chan_buffer = next_set;
      next_set = !next_set;
    end
    c.expected = ref_decode(c.code, c.chan, c.rnti, c.mask, c.limit);
    c.serial   = serial++;
    if (c.check_found) begin
      bit found = c.expected.end_kind == EndFound && c.expected.payload == c.sent_payload &&
                  c.expected.rnti_index == c.sent_rnti_index;
      check(found, $sformatf(
            "%s: the model does not find the clean codeword (%s)", c.label, outcome_text(c.expected)
            ));
    end

    while (set_users[c.table_set] != 0 || buffer_users[c.chan_buffer] != 0) @(negedge clk);
    set_users[c.table_set]++;
    buffer_users[c.chan_buffer]++;
    table_value = code_table(c.code);
    count_zero_nodes(table_value, c.code.n_log);
    tables[c.table_set] = table_value;
    for (int unsigned i = 0; i < MaxN; i++)
      chan_mem[c.chan_buffer][i] = (i < c.code.n) ? ChanW'(c.chan[i]) : ChanW'($urandom);
    while (gap_percent != 0 && $urandom_range(99, 0) < gap_percent) @(negedge clk);

    dec_req.table_set = c.table_set;
    dec_req.chan_buffer = c.chan_buffer;
    dec_req.log_n = LogNW'(c.code.n_log);
    dec_req.a = AW'(c.code.a);
    dec_req.k = KW'(c.code.k);
    dec_req.crc_start = c.code.crc_start;
    for (int unsigned r = 0; r < NumRntis; r++) dec_req.rnti[r] = c.rnti[r];
    dec_req.rnti_mask = c.mask;
    dec_req.metric_limit = LimitW'(c.limit);
    dec_valid = 1'b1;
    in_flight.push_back(c);
    do @(negedge clk); while (!dec_fired && !in_reset);
    dec_valid = 1'b0;
    dec_req   = random_req();
  endtask

  // Junk on the descriptor while nothing is offered, and in the tables before the first decode
  function automatic decode_req_t random_req();
    logic [$bits(decode_req_t)-1:0] bits;
    foreach (bits[i]) bits[i] = $urandom_range(1, 0);
    return bits;
  endfunction

  function automatic code_table_t random_table();
    logic [$bits(code_table_t)-1:0] bits;
    foreach (bits[i]) bits[i] = $urandom_range(1, 0);
    return bits;
  endfunction

  // Every outcome checked when taken, in descriptor order
  function automatic string outcome_text(ref_outcome_t o);
    return $sformatf(
        "end %0d stop_bit %0d rnti_index %0d metric %0d payload %035h",
        o.end_kind,
        o.stop_bit,
        o.rnti_index,
        o.metric,
        o.payload
    );
  endfunction

  function automatic string rsp_text(decode_rsp_t r);
    return $sformatf(
        "end %0d stop_bit %0d rnti_index %0d metric %0d payload %035h",
        r.end_kind,
        r.stop_bit,
        r.rnti_index,
        r.metric,
        r.payload
    );
  endfunction

  function automatic void take_outcome(decode_rsp_t seen);
    core_case c;
    ref_outcome_t want;
    bit same;
    string where;
    int unsigned place;
    c = in_flight.pop_front();
    want = c.expected;
    same = seen.end_kind == decode_end_e'(want.end_kind) && seen.stop_bit == want.stop_bit &&
           seen.rnti_index == want.rnti_index && seen.metric == want.metric &&
           seen.payload == want.payload;
    where = $sformatf(
        "decode %0d %s (table set %0d, buffer %0d, N %0d, K %0d, limit %0d)",
        c.serial,
        c.label,
        c.table_set,
        c.chan_buffer,
        c.code.n,
        c.code.k,
        c.limit
    );
    check(same, {where, "\n  seen     ", rsp_text(seen), "\n  expected ", outcome_text(want)});
    if (!same) report_case(c, seen);
    if (c.check_found) begin
      same = seen.end_kind == EndFound && seen.payload == c.sent_payload &&
             seen.rnti_index == c.sent_rnti_index;
      check(same, {where, ": clean codeword not found with its payload and RNTI"});
    end

    if (c.measure) begin
      measured_cycles.push_back(c.valid_cycle - c.start_cycle);
      measured_starts.push_back(c.start_cycle);
    end
    if (want.end_kind < 3) end_counts[want.end_kind]++;
    if (want.end_kind == EndMetricStop) begin
      place = (want.stop_bit == c.code.k) ? 2 : ((want.stop_bit + 1 == c.code.k) ? 1 : 0);
      metric_stop_places[place]++;
    end
    set_users[c.table_set]--;
    buffer_users[c.chan_buffer]--;
    outcomes_taken++;
  endfunction

  // A failing decode is written out whole, so it can be replayed from the log
  int unsigned cases_written;

  function automatic void report_case(core_case c, decode_rsp_t seen);
    string text;
    if (cases_written >= 3) return;
    cases_written++;
    text = $sformatf(
        "CASE %s decode %0d: log_n %0d a %0d k %0d crc_start %06h limit %0d mask %02h rnti",
        c.label,
        c.serial,
        c.code.n_log,
        c.code.a,
        c.code.k,
        c.code.crc_start,
        c.limit,
        c.mask
    );
    for (int unsigned r = 0; r < NumRntis; r++) text = {text, $sformatf(" %04h", c.rnti[r])};
    $display("%s", text);
    text = "CASE info";
    for (int unsigned k = 0; k < c.code.k; k++) begin
      text = {
        text,
        $sformatf(
            " %0d:%s%0d", c.code.info_index[k], c.code.role_crc[k] ? "p" : "a", c.code.role_index[k]
        )
      };
    end
    $display("%s", text);
    text = "CASE chan";
    for (int unsigned i = 0; i < c.code.n; i++) text = {text, $sformatf(" %0d", c.chan[i])};
    $display("%s", text);
    $display("CASE seen %s", rsp_text(seen));
    $display("CASE expected %s", outcome_text(c.expected));
  endfunction

  // Monitor
  decode_rsp_t held_rsp;
  bit          held;

  always @(posedge clk) begin
    cycle++;
    dec_fired = rst_n && dec_valid && dec_ready;
    if (!rst_n) begin
      if (dec_ready || out_valid)
        check(1'b0, $sformatf("dec_ready %0d or out_valid %0d in reset", dec_ready, out_valid));
      held = 1'b0;
    end else begin
      if ($isunknown({dec_ready, out_valid, idle})) check(1'b0, "control output unknown");
      if (out_valid && $isunknown(out_rsp)) check(1'b0, "outcome unknown");

      // The core's clock may be gated on idle, so idle stays low while it holds a decode
      if (in_flight.size() != 0 && in_flight[0].accepted && in_flight[0].start_cycle < cycle)
        check(!idle, $sformatf("idle with decode %0d in flight", in_flight[0].serial));

      // Outcomes first, so an outcome can never belong to a descriptor taken in the same cycle
      if (out_valid) begin
        if (in_flight.size() == 0 || !in_flight[0].accepted) begin
          check(1'b0, $sformatf("outcome offered with no decode in flight: %s", rsp_text(out_rsp)));
        end else if (!in_flight[0].valid_seen) begin
          in_flight[0].valid_seen  = 1'b1;
          in_flight[0].valid_cycle = cycle;
        end
      end
      if (held) check(out_valid && out_rsp == held_rsp, "outcome dropped or changed while held");
      if (out_valid && out_ready && in_flight.size() != 0 && in_flight[0].accepted) begin
        take_outcome(out_rsp);
        last_progress = cycle;
      end
      held = out_valid && !out_ready;
      held_rsp = out_rsp;
      if (out_valid && !out_ready) last_progress = cycle;

      // The newest decode in flight is the one being offered
      if (dec_fired) begin
        in_flight[$].accepted = 1'b1;
        in_flight[$].start_cycle = cycle;
        last_progress = cycle;
      end
    end

    if (!finished && cycle - last_progress > StallLimit) begin
      close_test($sformatf(
                 "watchdog, %0d cycles without progress, %0d decodes in flight",
                 StallLimit,
                 in_flight.size()
                 ));
    end
  end

  // Outcome consumer: random readiness, or long stretches low
  always @(negedge clk) begin
    if (ready_low_cycles != 0) begin
      out_ready = 1'b0;
      ready_low_cycles--;
    end else begin
      out_ready = (ready_percent >= 100) || ($urandom_range(99, 0) < ready_percent);
    end
  end

  // Table sets and channel buffers that no decode holds change under the core
  always @(negedge clk) begin
    if ($urandom_range(7, 0) == 0) begin
      for (int unsigned s = 0; s < NumTableSets; s++) begin
        if (set_users[s] == 0)
          for (int unsigned flip = 0; flip < 8; flip++) begin
            tables[s][$urandom_range($bits(code_table_t)-1, 0)] ^= 1'b1;
          end
      end
      for (int unsigned b = 0; b < NumChanBuffers; b++) begin
        if (buffer_users[b] == 0)
          for (int unsigned flip = 0; flip < 8; flip++) begin
            chan_mem[b][$urandom_range(MaxN-1, 0)] = ChanW'($urandom);
          end
      end
    end
  end

  // Handshake rules on both sides
  property held_until_taken(valid, ready, data);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_dec_hold :
  assert property (held_until_taken(dec_valid, dec_ready, dec_req));
  a_out_hold :
  assert property (held_until_taken(out_valid, out_ready, out_rsp));
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_rsp));

  // Waits until every decode in flight has been answered and the core is idle
  task automatic drain();
    int unsigned waited = 0;
    while (in_flight.size() != 0) @(negedge clk);
    while (!idle && waited < 16) begin
      @(negedge clk);
      waited++;
    end
    check(idle, "core not idle 16 cycles after its last outcome");
  endtask

  // Tests
  localparam int unsigned CleanSizes[12] = '{12, 19, 20, 23, 36, 40, 57, 63, 84, 100, 120, 140};

  task automatic test_clean();
    foreach (CleanSizes[s])
      for (int unsigned al_log2 = 0; al_log2 <= MaxLogAl; al_log2++) begin
        core_case c;
        real amplitude;
        int unsigned a = CleanSizes[s];
        if (a + CrcW > (LlrsPerE << al_log2)) continue;
        amplitude = (s % 3 == 0) ? 127.0 : ((s % 3 == 1) ? 24.0 : 3.0);
        c = coded_case($sformatf("clean AL %0d A %0d", 1 << al_log2, a), a, al_log2, amplitude,
                       0.0);
        c.check_found = 1'b1;
        send(c);
      end
  endtask

  task automatic test_ties();
    for (int unsigned round = 0; round < 20; round++) begin
      int unsigned al_log2 = round % 5;
      int unsigned a = random_a(al_log2);
      core_case c = coded_case(
          $sformatf(
              "ties AL %0d A %0d", 1 << al_log2, a
          ),
          a,
          al_log2,
          (round < 12) ? 0.0 : 100.0,
          0.0
      );
      int magnitude = (round < 5) ? 0 : ((round % 3 == 0) ? 1 : ((round % 3 == 1) ? 8 : 63));
      // All zero, then equal magnitudes with random signs, then a codeword with equal magnitudes
      if (round >= 5) begin
        if (round < 12) begin
          foreach (c.chan[i]) c.chan[i] = $urandom_range(1, 0) ? magnitude : -magnitude;
          c.label = {c.label, $sformatf(" random +-%0d", magnitude)};
        end else begin
          foreach (c.chan[i]) begin
            if (c.chan[i] != 0) c.chan[i] = (c.chan[i] > 0) ? magnitude : -magnitude;
          end
          for (int unsigned flip = 0; flip < round - 10; flip++) begin
            int unsigned i = $urandom_range(c.code.n - 1, 0);
            c.chan[i] = -c.chan[i];
          end
          c.label = {c.label, $sformatf(" codeword +-%0d with %0d flips", magnitude, round - 10)};
        end
      end else begin
        c.label = {c.label, " all zero"};
      end
      if (round % 4 == 3) c.limit = $urandom_range(LimitW'('1), 1);
      send(c);
    end
  endtask

  // Left half frozen and penalized by the given per-leaf amount, right half a clean codeword.
  // With a tail, the payload is zero and only the nonzero CRC bits (and with two winners p23)
  // sit on the last leaves, so at full scale the list still holds the sent path.
  function automatic core_case penalty_case(string label, int unsigned a, int penalty,
                                            bit tail = 1'b0, bit two_winners = 1'b0);
    bit info[MaxN];
    bit x[MaxN];
    ref_code_t code;
    core_case c;
    bit [RntiW-1:0] sent;
    for (int unsigned i = 0; i < MaxN; i++) info[i] = i >= MaxN - (a + CrcW);
    code = leaf_code(a, MaxLogN, info, 1'b0);
    c = new_case(label, code);
    random_rntis(c, sent);
    c.sent_payload = random_payload(a);

    if (tail) begin
      logic [CrcW-1:0] start = crc_start_of(a);
      int unsigned tail_bits[$];
      c.sent_payload = '0;
      for (int unsigned r = 0; r < RntiW; r++) sent[r] = start[CrcW-1-r];
      c.rnti[c.sent_rnti_index] = sent;
      for (int unsigned r = 0; r < NumRntis; r++) begin
        if (r != c.sent_rnti_index && c.rnti[r] == sent) c.rnti[r] = ~sent;
      end
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        if (start[bit_index]) tail_bits.push_back(bit_index);
      end
      if (two_winners) begin
        int unsigned other = (c.sent_rnti_index + 1) % NumRntis;
        tail_bits.push_back(CrcW - 1);
        c.rnti[other] = sent ^ 16'h0001;
        c.mask[other] = 1'b1;
      end
      foreach (tail_bits[t]) begin
        int unsigned target = code.k - tail_bits.size() + t;
        for (int unsigned k = 0; k < code.k; k++) begin
          if (code.role_crc[k] && code.role_index[k] == tail_bits[t]) begin
            code.role_crc[k] = code.role_crc[target];
            code.role_index[k] = code.role_index[target];
            code.role_crc[target] = 1'b1;
            code.role_index[target] = tail_bits[t];
            break;
          end
        end
      end
      c.code = code;
    end

    encode_leaves(c.code, c.sent_payload, sent, x);
    for (int unsigned i = 0; i < MaxN / 2; i++) begin
      int sign = x[i] ? -1 : 1;
      c.chan[i] = -sign * penalty;
      c.chan[i+MaxN/2] = sign * 63;
    end
    return c;
  endfunction

  function automatic int unsigned low_byte_weight(int unsigned a);
    logic [CrcW-1:0] start = crc_start_of(a);
    return $countones(start[7:0]);
  endfunction

  task automatic test_saturated();
    for (int unsigned round = 0; round < 10; round++) begin
      int unsigned al_log2 = round % 5;
      int unsigned a = random_a(al_log2);
      core_case c;
      if (round < 5) begin
        c = coded_case($sformatf("saturated noise AL %0d A %0d", 1 << al_log2, a), a, al_log2, 0.0,
                       0.0);
        foreach (c.chan[i]) c.chan[i] = $urandom_range(1, 0) ? 63 : -63;
      end else begin
        c = coded_case($sformatf("saturated codeword AL %0d A %0d", 1 << al_log2, a), a, al_log2,
                       127.0, 0.0);
        c.check_found = 1'b1;
      end
      send(c);
    end

    // Winner at the metric's full scale, found, then two passing paths tied at full scale, where
    // the lower slot answers with its own RNTI
    for (int unsigned round = 0; round < 2; round++) begin
      int unsigned a = MinA;
      core_case c;
      while (low_byte_weight(a) > 3 - round) a++;
      c = penalty_case(
          $sformatf(
              "metric full scale A %0d%s", a, round ? ", two winners" : ""
          ),
          a,
          16,
          1'b1,
          round
      );
      c.check_found = 1'b1;
      send(c);
      check(c.expected.metric == (1 << MetricW) - 1, $sformatf(
            "full-scale case: model metric %0d", c.expected.metric));
    end
    for (int penalty = 13; penalty <= 17; penalty++) begin
      core_case c = penalty_case(
          $sformatf("metric near full scale, penalty %0d", penalty), random_a(2), penalty, 1'b0
      );
      send(c);
    end
  endtask

  task automatic test_zero_nodes();
    // Standard codes of every AL and many sizes
    for (int unsigned al_log2 = 0; al_log2 <= MaxLogAl; al_log2++)
      for (int unsigned a = MinA; a <= MaxA; a += 16) begin
        core_case c;
        if (a + CrcW > (LlrsPerE << al_log2)) continue;
        c = coded_case($sformatf("zero nodes AL %0d A %0d", 1 << al_log2, a), a, al_log2, 40.0,
                       12.0);
        send(c);
      end

    // Hand-made tables: leaves packed at the top, scattered, and every leaf of N = 128
    for (int unsigned log_n = 7; log_n <= MaxLogN; log_n++)
      foreach (CleanSizes[s]) begin
        core_case c;
        int unsigned a = CleanSizes[s];
        if (a + CrcW > (1 << log_n)) continue;
        c = new_case($sformatf("top leaves N %0d A %0d", 1 << log_n, a), top_code(a, log_n));
        leaf_channel(c, 20, (s % 2 == 0) ? 0.0 : 10.0);
        c.check_found = (s % 2 == 0);
        send(c);
      end
    for (int unsigned round = 0; round < 6; round++) begin
      int unsigned log_n = 7 + round % 3;
      int unsigned a = $urandom_range(log_n == 7 ? 40 : MaxA, MinA);
      int unsigned top = (round < 3) ? a + CrcW : (1 << (log_n - 1));
      core_case c;
      if (top < a + CrcW) top = a + CrcW;
      c = new_case($sformatf("leaves below %0d N %0d A %0d", top, 1 << log_n, a),
                   window_code(a, log_n, top));
      leaf_channel(c, 20, 0.0);
      c.check_found = 1'b1;
      send(c);
    end
    begin
      core_case c = new_case("every leaf N 128", top_code(128 - CrcW, 7));
      leaf_channel(c, 30, 0.0);
      c.check_found = 1'b1;
      send(c);
    end
    for (int unsigned round = 0; round < 12; round++) begin
      int unsigned log_n = 7 + round % 3;
      int unsigned a = $urandom_range(log_n == 7 ? 60 : MaxA, MinA);
      core_case c = new_case(
          $sformatf("scattered leaves N %0d A %0d", 1 << log_n, a), scattered_code(a, log_n)
      );
      leaf_channel(c, 30, (round % 2 == 0) ? 0.0 : 14.0);
      send(c);
    end
    for (int unsigned penalty = 1; penalty <= 3; penalty++) begin
      core_case c = penalty_case(
          $sformatf("half-tree zero node, penalty %0d", penalty), random_a(3), penalty, 1'b0
      );
      c.check_found = 1'b1;
      send(c);
    end

    drain();
    for (int unsigned s = 0; s < ZeroSizes; s++) begin
      $display("zero nodes of %0d leaves: %0d", 1 << s, zero_seen[s]);
      check(zero_seen[s] != 0, $sformatf("no zero node of %0d leaves", 1 << s));
    end
  endtask

  task automatic test_k_equals_e();
    for (int unsigned round = 0; round < 16; round++) begin
      real sigma = (round < 6) ? 0.0 : 4.0 * real'(round - 5);
      core_case c = coded_case($sformatf("K = E AL 1 A 84 sigma %0.0f", sigma), 84, 0, 24.0, sigma);
      c.check_found = (round < 6);
      if (round % 4 == 3) c.limit = $urandom_range(300, 1);
      send(c);
    end
  endtask

  task automatic test_crc_stop();
    for (int unsigned round = 0; round < 40; round++) begin
      int unsigned al_log2 = round % 5;
      int unsigned a = random_a(al_log2);
      core_case c = coded_case(
          $sformatf("noise only AL %0d A %0d", 1 << al_log2, a), a, al_log2, 0.0, 30.0
      );
      c.mask = 8'h01 << (round % NumRntis);
      send(c);
    end
    drain();
    check(end_counts[EndCrcStop] != 0, "no decode ended by a CRC stop");
  endtask

  // Finds a lightly disturbed codeword whose winner metric lies in 2 to the largest limit, from
  // Gaussian noise or, for high-rate codes where noise rarely leaves a decodable word, from a clean
  // codeword with a few channel signs flipped
  function automatic core_case metric_codeword(int unsigned al_log2, int unsigned a);
    core_case c;
    for (int unsigned attempt = 0; attempt < 100; attempt++) begin
      string label = $sformatf("metric AL %0d A %0d", 1 << al_log2, a);
      if (attempt % 2 == 0) begin
        c = coded_case(label, a, al_log2, 16.0, real'(4 + attempt % 10));
      end else begin
        c = coded_case(label, a, al_log2, 16.0, 0.0);
        for (int unsigned flip = 0; flip <= attempt % 3; flip++) begin
          int unsigned i = $urandom_range(c.code.n - 1, 0);
          c.chan[i] = -c.chan[i];
        end
      end
      c.expected = ref_decode(c.code, c.chan, c.rnti, c.mask, 0);
      if (c.expected.end_kind == EndFound && c.expected.metric >= 2 &&
          c.expected.metric < (1 << LimitW))
        return c;
    end
    return null;
  endfunction

  task automatic test_metric_stop();
    // Limit one below, then exactly at, the winner's metric
    for (int unsigned round = 0; round < 10; round++) begin
      int unsigned al_log2 = round % 5;
      int unsigned a = random_a(al_log2);
      core_case base = metric_codeword(al_log2, a);
      int unsigned winner;
      if (base == null) begin
        check(1'b0, $sformatf(
              "no codeword with a usable winner metric at AL %0d A %0d", 1 << al_log2, a));
        continue;
      end
      winner = base.expected.metric;
      for (int unsigned step = 0; step < 2; step++) begin
        core_case c = new_case(
            $sformatf("%s limit %0d, winner %0d", base.label, winner - 1 + step, winner), base.code
        );
        c.chan  = base.chan;
        c.rnti  = base.rnti;
        c.mask  = base.mask;
        c.limit = winner - 1 + step;
        send(c);
        if (step == 0)
          check(c.expected.end_kind == EndMetricStop, $sformatf(
                "%s: model outcome %s", c.label, outcome_text(c.expected)));
        else
          check(c.expected.end_kind == EndFound && c.expected.metric == winner, $sformatf(
                "%s: model outcome %s", c.label, outcome_text(c.expected)));
      end
    end

    // Zero nodes after the last information leaf: a metric stop after the last decision, and one
    // that only the trailing penalties cause
    for (int unsigned round = 0; round < 8; round++) begin
      int unsigned a = random_a(2);
      ref_code_t code = window_code(a, MaxLogN, MaxN / 2, round % 2);
      core_case base = null;
      int unsigned winner;
      int unsigned place_limit[3] = '{0, 0, 0};
      bit done = 1'b0;
      // The last-leaf code needs a codeword whose penalties just before the last leaf lift every
      // path, so it keeps drawing until one offers a limit that stops after the last decision
      for (int unsigned attempt = 0; attempt < 300 && !done; attempt++) begin
        core_case c = new_case($sformatf("trailing zero nodes A %0d", a), code);
        leaf_channel(c, 24, (attempt % 2 == 0) ? 14.0 : 0.0);
        for (int unsigned flip = 0; attempt % 2 == 1 && flip <= attempt % 4; flip++) begin
          int unsigned i = $urandom_range(c.code.n - 1, 0);
          c.chan[i] = -c.chan[i];
        end
        c.expected = ref_decode(c.code, c.chan, c.rnti, c.mask, 0);
        if (c.expected.end_kind != EndFound || c.expected.metric < 2 ||
            c.expected.metric >= (1 << LimitW))
          continue;
        base = c;
        winner = base.expected.metric;
        place_limit = '{0, 0, 0};
        for (int unsigned limit = winner - 1; limit >= 1; limit--) begin
          ref_outcome_t o = ref_decode(base.code, base.chan, base.rnti, base.mask, limit);
          if (o.stop_bit + 2 < base.code.k) break;
          if (o.end_kind == EndMetricStop) place_limit[o.stop_bit+2-base.code.k] = limit;
        end
        done = (round % 2 == 0) || (place_limit[1] != 0);
      end
      if (base == null) begin
        check(1'b0, $sformatf("no trailing-zero codeword with a usable metric at A %0d", a));
        continue;
      end
      for (int unsigned step = 0; step < 4; step++) begin
        core_case c = new_case(base.label, base.code);
        c.chan  = base.chan;
        c.rnti  = base.rnti;
        c.mask  = base.mask;
        c.limit = (step < 2) ? winner - step : place_limit[step-1];
        if (c.limit == 0) continue;
        c.label = $sformatf("%s limit %0d, winner %0d", c.label, c.limit, winner);
        send(c);
      end
    end

    // Noisy and noise-only decodes under small limits, stopped early
    for (int unsigned round = 0; round < 30; round++) begin
      int unsigned al_log2 = round % 5;
      int unsigned a = random_a(al_log2);
      core_case c = coded_case(
          $sformatf(
              "limit AL %0d A %0d", 1 << al_log2, a
          ),
          a,
          al_log2,
          (round % 2 == 0) ? 0.0 : 16.0,
          20.0
      );
      c.limit = $urandom_range(round < 15 ? 40 : 400, 1);
      c.mask  = 8'hFF;
      send(c);
    end
    drain();
    $display("metric stops: %0d before the last information bit, %0d after it, %0d at the end",
             metric_stop_places[0], metric_stop_places[1], metric_stop_places[2]);
    foreach (metric_stop_places[place])
      check(metric_stop_places[place] != 0, $sformatf("no metric stop of place %0d", place));
  endtask

  // Random codes, channels, RNTIs and limits
  task automatic test_random(int unsigned decodes);
    for (int unsigned round = 0; round < decodes; round++) begin
      int unsigned al_log2 = $urandom_range(MaxLogAl, 0);
      int unsigned a = random_a(al_log2);
      int unsigned kind = $urandom_range(9, 0);
      real amplitude = (kind == 0) ? 0.0 : real'($urandom_range(40, 4));
      real sigma = real'($urandom_range(40, 0));
      core_case c;
      if (kind == 9) begin
        int unsigned log_n = $urandom_range(MaxLogN, 7);
        if (log_n == 7) a = $urandom_range(100, MinA);
        c = new_case($sformatf("random leaves N %0d A %0d", 1 << log_n, a),
                     scattered_code(a, log_n));
        leaf_channel(c, int'(amplitude), sigma);
      end else begin
        c = coded_case(
            $sformatf(
                "random AL %0d A %0d amplitude %0.0f sigma %0.0f", 1 << al_log2, a, amplitude, sigma
            ),
            a,
            al_log2,
            amplitude,
            sigma
        );
      end
      if ($urandom_range(2, 0) == 0) c.limit = $urandom_range($urandom_range(1, 0) ? 200 : 2047, 1);
      if ($urandom_range(3, 0) == 0) c.mask = $urandom | 8'h01;
      send(c);
    end
  endtask

  // Cycles of the largest code, alone on an idle core and back to back
  task automatic test_throughput();
    longint unsigned worst = 0;
    longint unsigned total = 0;
    gap_percent = 0;
    for (int unsigned round = 0; round < 6; round++) begin
      core_case c = coded_case("throughput AL 16 A 140", MaxA, MaxLogAl, 40.0, 0.0);
      c.check_found = 1'b1;
      c.measure = 1'b1;
      send(c);
      if (round == 0) drain();
    end
    drain();
    foreach (measured_cycles[i]) begin
      total += measured_cycles[i];
      if (measured_cycles[i] > worst) worst = measured_cycles[i];
    end
    $display(
        "N 512, K 164: %0d cycles alone, worst %0d, mean %0.1f over %0d decodes, %0.2f cycles per information bit",
        measured_cycles[0], worst, real'(total) / real'(measured_cycles.size()),
        measured_cycles.size(), real'(worst) / real'(MaxK));
    check(worst <= CoreCycleTarget, $sformatf(
          "%0d cycles per decode, target %0d", worst, CoreCycleTarget));
    $display("N 512, K 164 back to back: %0.1f cycles from handshake to handshake",
             real'(measured_starts[$] - measured_starts[1]) / real'(measured_starts.size() - 2));

    // Noisy decodes of the same code, for the record
    measured_cycles.delete();
    for (int unsigned round = 0; round < 4; round++) begin
      core_case c = coded_case(
          "throughput AL 16 A 140, noisy", MaxA, MaxLogAl, 8.0, (round < 2) ? 12.0 : 40.0
      );
      c.measure = 1'b1;
      send(c);
      drain();
      $display("N 512, K 164, %s: %0d cycles, %s", (round < 2) ? "noisy" : "noise only",
               measured_cycles[round], outcome_text(c.expected));
    end
  endtask

  task automatic test_backpressure();
    for (int unsigned round = 0; round < 30; round++) begin
      int unsigned al_log2 = $urandom_range(MaxLogAl, 0);
      int unsigned a = random_a(al_log2);
      core_case c = coded_case(
          $sformatf(
              "backpressure AL %0d A %0d", 1 << al_log2, a
          ),
          a,
          al_log2,
          20.0,
          real'($urandom_range(
              20, 0))
      );
      if (round % 3 == 0) ready_low_cycles = $urandom_range(3000, 100);
      ready_percent = (round % 3 == 1) ? 10 : 100;
      send(c);
    end
  endtask

  // Reset in mid-decode: no outcome for the dropped decode, then normal decodes
  task automatic test_reset();
    for (int unsigned round = 0; round < 8; round++) begin
      int unsigned al_log2 = $urandom_range(MaxLogAl, 0);
      int unsigned a = random_a(al_log2);
      core_case c = coded_case(
          $sformatf("cut by reset AL %0d A %0d", 1 << al_log2, a), a, al_log2, 20.0, 6.0
      );
      core_case second = coded_case(
          $sformatf("offered at reset AL %0d A %0d", 1 << al_log2, a), a, al_log2, 20.0, 6.0
      );
      case (round % 4)
        // In mid-decode
        0, 1: begin
          send(c);
          repeat ($urandom_range(round % 2 == 0 ? 20 : 800, 1)) @(negedge clk);
          pulse_reset();
        end
        // While the next descriptor is offered
        2: begin
          send(c);
          fork
            send(second);
          join_none
          repeat ($urandom_range(300, 1)) @(negedge clk);
          pulse_reset();
          wait fork;
        end
        // While the outcome is held
        default: begin
          drain();
          ready_low_cycles = 100_000;
          send(c);
          while (!out_valid) @(negedge clk);
          repeat ($urandom_range(20, 1)) @(negedge clk);
          pulse_reset();
          ready_low_cycles = 0;
        end
      endcase
      for (int unsigned after = 0; after < 3; after++) begin
        al_log2 = $urandom_range(MaxLogAl, 0);
        a = random_a(al_log2);
        c = coded_case($sformatf("after reset AL %0d A %0d", 1 << al_log2, a), a, al_log2, 20.0,
                       0.0);
        c.check_found = 1'b1;
        send(c);
      end
    end
  endtask

  task automatic pulse_reset();
    in_reset = 1'b1;
    rst_n = 1'b0;
    dec_valid = 1'b0;
    while (in_flight.size() != 0) begin
      core_case c = in_flight.pop_front();
      set_users[c.table_set]--;
      buffer_users[c.chan_buffer]--;
    end
    repeat ($urandom_range(4, 1)) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    last_progress = cycle;
  endtask

  initial begin
    int unsigned decodes;
    rst_n = 1'b1;
    dec_valid = 1'b0;
    dec_req = '0;
    out_ready = 1'b0;
    cycle = 0;
    foreach (chan_mem[b, i]) chan_mem[b][i] = ChanW'($urandom);
    for (int unsigned s = 0; s < NumTableSets; s++) tables[s] = random_table();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("DECODES=%d", decodes)) decodes = 200;

    // Power-on reset, asserted before the first clock edge
    #0.1;
    rst_n = 1'b0;
    in_reset = 1'b1;
    repeat ($urandom_range(8, 3)) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    last_progress = cycle;

    case (test_name)
      "clean": test_clean();
      "ties": test_ties();
      "saturated": test_saturated();
      "zero_nodes": test_zero_nodes();
      "k_equals_e": test_k_equals_e();
      "crc_stop": test_crc_stop();
      "metric_stop": test_metric_stop();
      "random": begin
        ready_percent = $urandom_range(100, 40);
        test_random(decodes);
      end
      "sets": begin
        random_sets   = 1'b1;
        ready_percent = 60;
        test_random(decodes);
      end
      "throughput": test_throughput();
      "backpressure": test_backpressure();
      "reset": test_reset();
      default: close_test($sformatf("unknown test %s", test_name));
    endcase
    drain();
    close_test("");
  end

endmodule
