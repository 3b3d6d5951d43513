// Self-checks of the polar decoder's reference model, its encoder and the clean codeword set
`timescale 1ns / 1ps

// The bench has no design under test. The runner still names one for its random start state.
module cal_polar_model;
endmodule

module tb_polar_model;
  import cal_polar_pkg::*;
  import cal_polar_ref_pkg::*;

  cal_polar_model u_model ();

  int passed;
  int failed;
  int setup_file;

  localparam string CleanFile = "dv/polar/tests/cases/clean_codewords.txt";
  localparam string SionnaFile = "dv/polar/tests/cases/sionna_codewords.txt";
  localparam string TablesFile = "dv/polar/tests/cases/standard_tables.txt";
  localparam string SetupFile = "build/model/cases_for_setup.txt";

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  function automatic void setup_case(string line);
    if (setup_file == 0) setup_file = $fopen(SetupFile, "w");
    if (setup_file != 0) $fdisplay(setup_file, "%s", line);
  endfunction

  function automatic string bits_hex(bit bits[]);
    string text;
    bit [3:0] nibble;
    text = "";
    for (int digit = (bits.size() + 3) / 4 - 1; digit >= 0; digit--) begin
      nibble = '0;
      for (int b = 0; b < 4; b++) if (4 * digit + b < bits.size()) nibble[b] = bits[4*digit+b];
      text = {text, $sformatf("%h", nibble)};
    end
    return text;
  endfunction

  // One entry of a CRC table against the generator polynomial, a case for the table's writer if not
  function automatic void check_table_entry(string name, int index, bit [23:0] seen,
                                            bit [23:0] expected);
    check(seen == expected, $sformatf("%s[%0d] = %h, expected %h", name, index, seen, expected));
    if (seen != expected) begin
      setup_case($sformatf(
                 "%s[%0d] is 24'h%h, the generator polynomial gives 24'h%h",
                 name,
                 index,
                 seen,
                 expected
                 ));
    end
  endfunction

  // CRC columns and the code parameters of the specification's examples
  task automatic test_constants();
    ref_code_t code;
    int expected_n[5] = '{128, 256, 512, 512, 512};
    check(ref_crc_col(0) == 24'hE88D4D, "col(0) differs from 24'hE88D4D");
    check(ref_crc_col(1) == 24'h9CCBEB, "col(1) differs from 24'h9CCBEB");
    check(ref_crc_start(40) == 24'hBF88F4, "S0(40) differs from 24'hBF88F4");
    for (int t = 0; t < 164; t++) begin
      check_table_entry("CrcColumn", t, cal_polar_tables_pkg::CrcColumn[t], ref_crc_col(t));
    end
    for (int a = 0; a <= 140; a++) begin
      check_table_entry("CrcStart", a, cal_polar_tables_pkg::CrcStart[a], ref_crc_start(a));
    end

    // N and rate matching against the specification's table
    for (int al_log2 = 0; al_log2 <= 4; al_log2++) begin
      for (int a = 12; a <= 140; a++) begin
        int mode;
        int k;
        code = ref_code(a, al_log2);
        k = a + 24;
        if (al_log2 == 0) mode = (k <= 47) ? int'(ModePuncturing) : int'(ModeShortening);
        else if (al_log2 == 1) mode = (k <= 94) ? int'(ModePuncturing) : int'(ModeShortening);
        else if (al_log2 == 2) mode = int'(ModePuncturing);
        else mode = int'(ModeRepetition);
        check(code.valid == (k <= 108 << al_log2), $sformatf("AL %0d A %0d valid", 1 << al_log2, a
              ));
        if (code.valid) begin
          check(code.n == expected_n[al_log2] && code.mode == mode, $sformatf(
                "AL %0d A %0d: N %0d mode %0d, expected N %0d mode %0d",
                1 << al_log2,
                a,
                code.n,
                code.mode,
                expected_n[al_log2],
                mode
                ));
        end
      end
    end
  endtask

  // Random payloads through the model's encoder and decoder, clean soft bits
  task automatic test_selftest(int rounds);
    longint unsigned state;
    bit [139:0] payload;
    bit coded[];
    int soft_bits[];
    int chan[512];
    bit [15:0] rnti[8];
    ref_code_t code;
    ref_outcome_t outcome;
    int target;
    state = 64'h5EED_0001;
    for (int round = 0; round < rounds; round++) begin
      for (int al_log2 = 0; al_log2 <= 4; al_log2++) begin
        for (int a = 12; a <= 140; a++) begin
          code = ref_code(a, al_log2);
          if (!code.valid) continue;
          if ((a + round) % 4 != 0 && a != 12 && a != 140 && a != 84) continue;
          payload = ref_random_payload(a, state);
          foreach (rnti[r]) rnti[r] = 16'(ref_rand64(state));
          target = int'(ref_rand64(state) % 8);
          rnti[(target+1)%8] = rnti[target];
          ref_encode(payload, a, al_log2, rnti[target], coded);
          ref_clean_soft(coded, 100, soft_bits);
          ref_rate_recover(code, soft_bits, chan);
          outcome = ref_decode(code, chan, rnti, 8'hFF, 0);
          check(
              outcome.end_kind == int'(EndFound) && outcome.payload == payload &&
                outcome.rnti_index == ((target + 1) % 8 < target ? (target + 1) % 8 : target) &&
                outcome.metric == 0 && outcome.stop_bit == code.k,
              $sformatf(
              "selftest AL %0d A %0d: end %0d rnti %0d metric %0d payload %h, sent %h",
              1 << al_log2,
              a,
              outcome.end_kind,
              outcome.rnti_index,
              outcome.metric,
              outcome.payload,
              payload
              ));

          // A mask without the sent RNTI must not find
          outcome =
              ref_decode(code, chan, rnti, ~((8'h1 << target) | (8'h1 << ((target + 1) % 8))), 0);
          check(outcome.end_kind == int'(EndCrcStop), $sformatf(
                "selftest AL %0d A %0d: found without the RNTI in the mask", 1 << al_log2, a));
        end
      end
    end
  endtask

  // Clamps and request rules at the second configuration: channel LLRs of 6 bits, an 11-bit
  // metric and two sizes. The wide one differs only in a metric that never clamps here.
  function automatic cal_polar_cfg_t with_metric_bits(cal_polar_cfg_t cfg, int unsigned bits);
    cfg.MetricBits = bits;
    return cfg;
  endfunction

  localparam cal_polar_cfg_t SmallCfg = cal_polar_l4_pkg::Cfg;
  localparam cal_polar_cfg_t WideMetricCfg = with_metric_bits(SmallCfg, 20);

  task automatic test_config();
    longint unsigned state;
    bit [139:0] payload;
    int soft_bits[];
    int chan[512];
    int wide;
    int clamped;
    int flips[3] = '{10, 66, 90};
    ref_code_t code;
    cal_polar_pkg::req_t req;
    state = 64'h5EED_0002;

    // Repetition sums clamp at 31, and shortened bits enter at 31
    code = ref_code(140, 4);
    soft_bits = new[code.e];
    foreach (soft_bits[k]) soft_bits[k] = (k % 2) ? 100 : -100;
    ref_rate_recover(code, soft_bits, chan, SmallCfg);
    for (int i = 0; i < code.n; i++)
    check(chan[i] == 31 || chan[i] == -31 || chan[i] == 0, $sformatf(
          "small configuration: channel LLR %0d is %0d", i, chan[i]));
    code = ref_code(84, 0);
    check(code.mode == int'(ModeShortening), "A 84 at AL 1 is not shortened");
    soft_bits = new[code.e];
    foreach (soft_bits[k]) soft_bits[k] = 0;
    ref_rate_recover(code, soft_bits, chan, SmallCfg);
    for (int m = code.e; m < code.n; m++) begin
      int d = ref_sub_block_index(m, code.n);
      check(chan[d] == 31, $sformatf("small configuration: shortened bit %0d enters at %0d", d,
                                     chan[d]));
    end

    // A path metric clamps at 2,047. Inverting the soft bits of the lowest code bits of a clean
    // AL 16 codeword costs the path 31 for each, since those bits are frozen.
    code = ref_code(40, 4);
    foreach (flips[i]) begin
      bit coded[];
      payload = ref_random_payload(40, state);
      ref_encode(payload, 40, 4, 16'h1234, coded);
      ref_clean_soft(coded, 60, soft_bits);
      foreach (soft_bits[k])
      if (ref_sub_block_index(k % code.n, code.n) < flips[i]) soft_bits[k] = -soft_bits[k];
      ref_rate_recover(code, soft_bits, chan, SmallCfg);
      wide = ref_path_metric(code, chan, payload, 16'h1234, WideMetricCfg);
      clamped = ref_path_metric(code, chan, payload, 16'h1234, SmallCfg);
      check(wide == 31 * flips[i] && clamped == (wide > 2047 ? 2047 : wide), $sformatf(
            "small configuration, %0d inverted code bits: path metric %0d, %0d without a clamp",
            flips[i], clamped, wide));
    end

    // Two sizes: a third is a request error
    req = '0;
    req.num_sizes = 3'd2;
    req.size_a[0] = 8'd40;
    req.size_a[1] = 8'd50;
    req.rnti_mask[0] = 8'h01;
    req.rnti_mask[1] = 8'h01;
    check(!ref_job_model#(SmallCfg)::request_error(req), "two sizes refused at two sizes");
    req.num_sizes = 3'd3;
    req.size_a[2] = 8'd60;
    req.rnti_mask[2] = 8'h01;
    check(ref_job_model#(SmallCfg)::request_error(req), "three sizes taken at two sizes");
    check(!ref_request_error(req), "three sizes refused by the shipped build");
  endtask

  // (a) encoder against the independent codewords, (b) decode of each of them
  task automatic test_clean(bit decode, string cases = CleanFile);
    int fd;
    int count;
    int al_log2;
    int a;
    bit [15:0] rnti_value;
    bit [139:0] payload;
    bit [1727:0] coded_hex;
    string header;
    bit coded[];
    int soft_bits[];
    int chan[512];
    bit [15:0] rnti[8];
    ref_code_t code;
    ref_outcome_t outcome;
    int lines;
    int mismatches;
    fd = $fopen(cases, "r");
    if (fd == 0) begin
      check(1'b0, {"cannot open ", cases});
      return;
    end
    void'($fgets(header, fd));
    check(header.len() > 0 && header[0] == "#", {cases, " has no header line"});
    lines = 0;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%d %d %h %h %h\n", al_log2, a, rnti_value, payload, coded_hex);
      if (count <= 0) break;
      if (count != 5) begin
        check(1'b0, $sformatf("clean codeword line %0d: %0d fields", lines + 1, count));
        break;
      end
      lines++;
      code = ref_code(a, al_log2);
      if (!decode) begin
        ref_encode(payload, a, al_log2, rnti_value, coded);
        mismatches = 0;
        for (int k = 0; k < code.e; k++) if (coded[k] != coded_hex[k]) mismatches++;
        if (mismatches != 0) begin
          int first;
          first = -1;
          for (int k = code.e - 1; k >= 0; k--) if (coded[k] != coded_hex[k]) first = k;
          $display(
              "CASE encoder AL %0d A %0d RNTI %h payload %h: %0d of %0d coded bits differ, first e_%0d",
              1 << al_log2, a, rnti_value, payload, mismatches, code.e, first);
          setup_case($sformatf(
                     "encoder AL %0d A %0d RNTI %h payload %h: %0d coded bits differ, first e_%0d",
                     1 << al_log2,
                     a,
                     rnti_value,
                     payload,
                     mismatches,
                     first
                     ));
        end
        check(mismatches == 0, $sformatf("encoder differs on AL %0d A %0d", 1 << al_log2, a));
      end else begin
        coded = new[code.e];
        for (int k = 0; k < code.e; k++) coded[k] = coded_hex[k];
        ref_clean_soft(coded, 100, soft_bits);
        ref_rate_recover(code, soft_bits, chan);
        foreach (rnti[r]) rnti[r] = 16'h1234 + 16'(r * 16'h0101);
        rnti[5] = rnti_value;
        outcome = ref_decode(code, chan, rnti, 8'hFF, 0);
        if (outcome.end_kind != int'(EndFound) || outcome.payload != payload ||
            outcome.rnti_index != 5) begin
          $display("CASE decode AL %0d A %0d RNTI %h payload %h: end %0d rnti index %0d payload %h",
                   1 << al_log2, a, rnti_value, payload, outcome.end_kind, outcome.rnti_index,
                   outcome.payload);
        end
        check(
            outcome.end_kind == int'(EndFound) && outcome.payload == payload &&
              outcome.rnti_index == 5,
            $sformatf("clean codeword AL %0d A %0d not decoded", 1 << al_log2, a));
      end
    end
    $fclose(fd);
    $display("%0d clean codewords read from %s", lines, cases);
    check(lines > 0, {"no clean codeword read from ", cases});
  endtask

  // Job wrapper: request and LLR errors, skipped sizes, search order and the metric limit
  function automatic cal_polar_pkg::req_t base_request(int al_log2, int a, bit [15:0] rnti_value);
    cal_polar_pkg::req_t req;
    req = '0;
    req.job_id = 16'hC0DE;
    req.al_log2 = 3'(al_log2);
    req.num_sizes = 3'd1;
    req.size_a[0] = 8'(a);
    req.rnti_mask[0] = 8'h01;
    req.rnti[0] = rnti_value;
    return req;
  endfunction

  function automatic bit empty_response(cal_polar_pkg::rsp_t rsp, status_e status);
    cal_polar_pkg::rsp_t expected;
    expected = '0;
    expected.job_id = 16'hC0DE;
    expected.status = status;
    return rsp == expected;
  endfunction

  task automatic test_job_rules();
    cal_polar_pkg::req_t req;
    cal_polar_pkg::rsp_t rsp;
    ref_events_t ev;
    bit [139:0] payload;
    bit [139:0] payload_b;
    bit coded[];
    int soft_bits[];
    real llr[];
    longint unsigned state;
    int metric;
    state = 64'h0B5E_55ED;

    // Request errors
    for (int variant = 0; variant < 7; variant++) begin
      req = base_request(1, 40, 16'h1234);
      case (variant)
        0: req.al_log2 = 3'd5;
        1: req.num_sizes = 3'd0;
        2: req.num_sizes = 3'd5;
        3: req.size_a[0] = 8'd11;
        4: begin
          req.num_sizes = 3'd2;
          req.size_a[1] = 8'd141;
          req.rnti_mask[1] = 8'h01;
        end
        5: req.rnti_mask[0] = 8'h00;
        default: begin
          req.num_sizes = 3'd4;
          req.size_a = {8'd40, 8'd40, 8'd40, 8'd40};
          req.rnti_mask = {8'h01, 8'h00, 8'h01, 8'h01};
        end
      endcase
      soft_bits = new[216];
      ref_job(req, soft_bits, 1'b0, rsp, ev);
      check(empty_response(rsp, StatusReqError
            ) && ev.jobs == 1 && ev.req_errors == 1 && ev.llr_errors == 0 && ev.decodes == 0,
            $sformatf("request error %0d: status %0d", variant, rsp.status));
    end

    // Ignored fields above num_sizes
    req = base_request(1, 40, 16'h1234);
    req.size_a[1] = 8'd0;
    req.size_a[3] = 8'd255;
    payload = ref_random_payload(40, state);
    ref_encode(payload, 40, 1, 16'h1234, coded);
    ref_clean_soft(coded, 100, soft_bits);
    ref_job(req, soft_bits, 1'b1, rsp, ev);
    check(
        rsp.status == StatusFound && rsp.payload == payload && rsp.a == 8'd40 &&
          rsp.sizes_decoded == 4'b0001 && ev.decodes == 1 && ev.found == 1,
        $sformatf("one size found: status %0d", rsp.status));

    // LLR error
    ref_job(req, soft_bits, 1'b0, rsp, ev);
    check(empty_response(rsp, StatusLlrError) && ev.llr_errors == 1 && ev.decodes == 0,
          "LLR error response");

    // AL 1: a skipped size, then the size sent
    req = base_request(0, 100, 16'h1234);
    req.num_sizes = 3'd3;
    req.size_a[1] = 8'd40;
    req.size_a[2] = 8'd50;
    req.rnti_mask = {8'h00, 8'h01, 8'h01, 8'h01};
    ref_encode(payload, 40, 0, 16'h1234, coded);
    ref_clean_soft(coded, 100, soft_bits);
    ref_job(req, soft_bits, 1'b1, rsp, ev);
    check(
        rsp.status == StatusFound && rsp.size_index == 2'd1 && rsp.a == 8'd40 &&
          rsp.payload == payload && rsp.sizes_skipped == 4'b0001 && rsp.sizes_decoded == 4'b0010 &&
          ev.sizes_skipped == 1 && ev.decodes == 1 && ev.found == 1 && rsp.metric == '0,
        $sformatf(
        "skip then find: status %0d size %0d skipped %b decoded %b",
        rsp.status,
        rsp.size_index,
        rsp.sizes_skipped,
        rsp.sizes_decoded
        ));

    // Found first, so later sizes are neither decoded nor flagged
    req.size_a[0] = 8'd40;
    req.size_a[1] = 8'd100;
    ref_job(req, soft_bits, 1'b1, rsp, ev);
    check(
        rsp.status == StatusFound && rsp.size_index == 2'd0 && rsp.sizes_skipped == 4'b0000 &&
          rsp.sizes_decoded == 4'b0001 && ev.sizes_skipped == 0,
        "found at the first size");

    // Nothing found: every skipped size below num_sizes is flagged
    req = base_request(0, 100, 16'h1234);
    req.num_sizes = 3'd4;
    req.size_a = {8'd120, 8'd30, 8'd90, 8'd100};
    req.rnti_mask = {8'h01, 8'h01, 8'h01, 8'h01};
    foreach (soft_bits[k]) soft_bits[k] = 0;
    ref_job(req, soft_bits, 1'b1, rsp, ev);
    check(
        rsp.status == StatusNotFound && rsp.sizes_skipped == 4'b1011 &&
          rsp.sizes_decoded == 4'b0100 && rsp.payload == '0 && rsp.a == '0 &&
          ev.sizes_skipped == 3 && ev.decodes == 1 && ev.crc_stops + ev.metric_stops == 1,
        $sformatf("not found: skipped %b decoded %b", rsp.sizes_skipped, rsp.sizes_decoded));

    // First size noise for this payload, second size the DCI, duplicate RNTIs
    req = base_request(2, 40, 16'h7777);
    req.num_sizes = 3'd2;
    req.size_a[1] = 8'd60;
    req.rnti_mask[0] = 8'hFF;
    req.rnti_mask[1] = 8'b1011_0100;
    for (int r = 0; r < 8; r++) req.rnti[r] = 16'h1000 + 16'(r);
    req.rnti[5] = 16'hBEEF;
    req.rnti[7] = 16'hBEEF;
    req.rnti[2] = 16'hBEEF;
    payload_b   = ref_random_payload(60, state);
    ref_encode(payload_b, 60, 2, 16'hBEEF, coded);
    ref_clean_soft(coded, 100, soft_bits);
    ref_job(req, soft_bits, 1'b1, rsp, ev);
    check(
        rsp.status == StatusFound && rsp.size_index == 2'd1 && rsp.rnti_index == 3'd2 &&
          rsp.payload == payload_b && rsp.sizes_decoded == 4'b0011 && ev.decodes == 2,
        $sformatf(
        "second size: status %0d size %0d rnti %0d", rsp.status, rsp.size_index, rsp.rnti_index));

    // Metric limit just below and at the winner's metric of a noisy codeword
    metric = 0;
    for (int attempt = 0; attempt < 50 && metric == 0; attempt++) begin
      payload = ref_random_payload(140, state);
      ref_encode(payload, 140, 3, 16'h4A3C, coded);
      ref_channel(coded, 0.0, 1.0, 4.0, state, soft_bits, llr);
      req = base_request(3, 140, 16'h4A3C);
      ref_job(req, soft_bits, 1'b1, rsp, ev);
      if (rsp.status == StatusFound && rsp.payload == payload) metric = int'(rsp.metric);
    end
    check(metric > 1, "no noisy codeword with a metric found");
    if (metric > 1) begin
      req.metric_limit = 11'(metric - 1);
      ref_job(req, soft_bits, 1'b1, rsp, ev);
      check(rsp.status == StatusNotFound && ev.metric_stops == 1 && ev.decodes == 1, $sformatf(
            "limit %0d below metric %0d: status %0d", metric - 1, metric, rsp.status));
      req.metric_limit = 11'(metric);
      ref_job(req, soft_bits, 1'b1, rsp, ev);
      check(rsp.status == StatusFound && int'(rsp.metric) == metric && ev.found == 1, $sformatf(
            "limit at metric %0d: status %0d", metric, rsp.status));
    end
  endtask

  // Noise-only decodes of every AL: no DCI may be found
  task automatic test_noise_only(int count);
    longint unsigned state;
    bit coded[];
    int soft_bits[];
    real llr[];
    int chan[512];
    bit [15:0] rnti[8];
    ref_code_t code;
    ref_outcome_t outcome;
    int found;
    int crc_stops;
    int a;
    int al_log2;
    state = 64'h0A15_E001;
    found = 0;
    crc_stops = 0;
    for (int job = 0; job < count; job++) begin
      al_log2 = job % 5;
      a = 12 + int'(ref_rand64(state) % 129);
      code = ref_code(a, al_log2);
      if (!code.valid) a = 40;
      code  = ref_code(a, al_log2);
      coded = new[code.e];
      ref_channel(coded, 0.0, 0.0, 4.0, state, soft_bits, llr);
      ref_rate_recover(code, soft_bits, chan);
      foreach (rnti[r]) rnti[r] = 16'(ref_rand64(state));
      outcome = ref_decode(code, chan, rnti, 8'h01, 0);
      if (outcome.end_kind == int'(EndFound)) begin
        found++;
        $display("CASE noise-only AL %0d A %0d job %0d found", 1 << al_log2, a, job);
      end
      if (outcome.end_kind == int'(EndCrcStop)) crc_stops++;
    end
    $display("%0d noise-only decodes, %0d found, %0d CRC stops", count, found, crc_stops);
    check(found == 0, $sformatf("%0d noise-only decodes found a DCI", found));
    check(crc_stops == count, "a noise-only decode without a limit did not end in a CRC stop");
  endtask

  // Sweep frames are the same in every simulator: known sums of the first frames of each code
  task automatic test_sweep_frames();
    bit [139:0] payload;
    int soft_bits[];
    real llr[];
    longint sum;
    longint weighted;
    string line;
    int chan[512];
    real chan_real[512];
    bit [15:0] rnti[8];
    ref_code_t code;
    ref_outcome_t fixed_out;
    ref_float_outcome_t float_out;
    longint expected[8] = '{
        -64'sd246878672352,
        -64'sd1015910910930,
        64'sd114412363556,
        -64'sd717215085487,
        -64'sd8276823839924525762,
        64'sd2914562271381304059,
        64'sd2486425664894243082,
        64'sd7504511304670946115
    };
    int index;
    bit print_sums;
    print_sums = $test$plusargs("PRINT_SUMS");
    foreach (rnti[r]) rnti[r] = RefSweepRnti;
    index = 0;
    for (int code_id = 0; code_id < 2; code_id++) begin
      code = ref_code((code_id == 0) ? 40 : 140, (code_id == 0) ? 1 : 3);
      for (int noise_only = 0; noise_only < 2; noise_only++) begin
        for (int frame = 0; frame < 2; frame++) begin
          ref_sweep_frame(code_id, frame, noise_only[0], -1.0, payload, soft_bits, llr);
          sum = 0;
          weighted = 0;
          foreach (soft_bits[k]) begin
            sum += soft_bits[k];
            weighted += longint'(soft_bits[k]) * (k + 1);
          end
          weighted = weighted ^ longint'(payload[63:0]) ^ longint'(payload[139:76]);
          if (print_sums)
            $display("sweep frame %0d %0d %0d: %0d", code_id, noise_only, frame, weighted);
          check(weighted == expected[index], $sformatf(
                "sweep frame code %0d noise %0d frame %0d: sum %0d, expected %0d",
                code_id,
                noise_only,
                frame,
                weighted,
                expected[index]
                ));
          index++;

          // Fixed and floating point agree on a clear signal frame
          if (noise_only == 0) begin
            ref_sweep_frame(code_id, frame, 1'b0, 2.0, payload, soft_bits, llr);
            ref_rate_recover(code, soft_bits, chan);
            ref_rate_recover_float(code, llr, chan_real);
            fixed_out = ref_decode(code, chan, rnti, 8'h01, 0);
            float_out = ref_decode_float(code, chan_real, rnti, 8'h01, 0.0);
            check(
                fixed_out.end_kind == int'(EndFound) && fixed_out.payload == payload &&
                  float_out.end_kind == int'(EndFound) && float_out.payload == payload,
                $sformatf("sweep frame code %0d frame %0d at 2 dB not decoded", code_id, frame));
          end
        end
      end
    end
  endtask

  // The list winner's metric equals that of its own path walked alone, in noisy frames of every AL
  task automatic test_path_metric(int frames_per_al);
    longint unsigned state;
    bit [139:0] payload;
    bit coded[];
    int soft_bits[];
    real llr[];
    int chan[512];
    bit [15:0] rnti[8];
    ref_code_t code;
    ref_outcome_t outcome;
    int a;
    int alone;
    int compared;
    state = 64'h9A7E_0001;
    compared = 0;
    for (int al_log2 = 0; al_log2 <= 4; al_log2++) begin
      for (int frame = 0; frame < frames_per_al; frame++) begin
        a = 12 + int'(ref_rand64(state) % 129);
        if (al_log2 == 0 && a > 84) a = a - 72;
        code = ref_code(a, al_log2);
        payload = ref_random_payload(a, state);
        foreach (rnti[r]) rnti[r] = 16'(ref_rand64(state));
        ref_encode(payload, a, al_log2, rnti[3], coded);
        ref_channel(coded, -1.0 - 0.75 * al_log2, 1.0, 4.0, state, soft_bits, llr);
        ref_rate_recover(code, soft_bits, chan);
        outcome = ref_decode(code, chan, rnti, 8'hFF, 0);
        if (outcome.end_kind != int'(EndFound)) continue;
        alone = ref_path_metric(code, chan, outcome.payload, rnti[outcome.rnti_index]);
        compared++;
        check(alone == outcome.metric, $sformatf(
              "AL %0d A %0d frame %0d: winner metric %0d, its path alone %0d",
              1 << al_log2,
              a,
              frame,
              outcome.metric,
              alone
              ));
      end
    end
    $display("%0d winners compared with their paths alone", compared);
    check(compared > frames_per_al, "too few frames were found to compare");
  endtask

  // The designer's tables against the ones the independent package carries, entry by entry
  task automatic test_tables();
    int fd;
    string header;
    string table_name;
    int index;
    int value;
    int typed;
    int entries[string];
    fd = $fopen(TablesFile, "r");
    if (fd == 0) begin
      check(1'b0, {"cannot open ", TablesFile});
      return;
    end
    void'($fgets(header, fd));
    check(header.len() > 0 && header[0] == "#", "standard table file has no header line");
    while ($fscanf(
        fd, "%s %d %d\n", table_name, index, value
    ) == 3) begin
      case (table_name)
        "reliability": typed = int'(cal_polar_tables_pkg::Reliability[index]);
        "interleaver": typed = int'(cal_polar_tables_pkg::InterleaverPattern[index]);
        "sub_block":   typed = int'(cal_polar_tables_pkg::SubBlockPattern[index]);
        default: begin
          check(1'b0, {"unknown table ", table_name});
          continue;
        end
      endcase
      if (entries.exists(table_name)) entries[table_name]++;
      else entries[table_name] = 1;
      if (typed != value) begin
        setup_case($sformatf(
                   "%s entry %0d is %0d, py3gpp 0.6.0 has %0d", table_name, index, typed, value));
      end
      check(typed == value, $sformatf(
            "%s entry %0d is %0d, py3gpp has %0d", table_name, index, typed, value));
    end
    $fclose(fd);
    check(entries.exists("reliability") && entries["reliability"] == 512 && entries.exists(
          "interleaver") && entries["interleaver"] == 164 && entries.exists("sub_block"
          ) && entries["sub_block"] == 32, "standard table file is incomplete");
  endtask

  initial begin
    string test;
    passed = 0;
    failed = 0;
    setup_file = 0;
    if (!$value$plusargs("TEST=%s", test)) test = "model_selftest";
    case (test)
      "model_selftest": begin
        test_constants();
        test_selftest(1);
        test_config();
      end
      "encoder_vs_clean": begin
        test_tables();
        test_clean(1'b0);
        test_clean(1'b0, SionnaFile);
      end
      "decode_clean": test_clean(1'b1);
      "job_rules": test_job_rules();
      "noise_only": test_noise_only(2000);
      "sweep_frames": test_sweep_frames();
      "path_metric": test_path_metric(200);
      default: check(1'b0, {"unknown test ", test});
    endcase
    if (setup_file != 0) $fclose(setup_file);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
