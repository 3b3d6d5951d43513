// Tests of the polar decoder, included in tb_polar_decoder. +TEST= picks one.

// Sizes and rate-matching modes, one clean job each
task automatic test_al_sizes();
  int unsigned cases[$][2];
  start_test(400000);
  for (int unsigned al = 0; al <= MaxLogAl; al++) begin
    cases.push_back('{al, 12});
    cases.push_back('{al, 140});
  end
  cases.push_back('{0, 23});
  cases.push_back('{0, 24});
  cases.push_back('{0, 84});
  cases.push_back('{0, 85});
  cases.push_back('{1, 70});
  cases.push_back('{1, 71});

  // The specification's table of N and rate matching, against the model
  for (int al = 0; al <= MaxLogAl; al++) begin
    for (int a = MinA; a <= MaxA; a++) begin
      cal_polar_ref_pkg::ref_code_t code = cal_polar_ref_pkg::ref_code(a, al);
      int k = a + CrcW;
      int n = al == 0 ? 128 : al == 1 ? 256 : 512;
      rate_mode_e mode = al >= 3 ? ModeRepetition :
          (al == 0 && k >= 48) || (al == 1 && k > 94) ? ModeShortening : ModePuncturing;
      if (al == 0 && k > 108) check(!code.valid, $sformatf("model decodes AL 1 at A %0d", a));
      else
        check(code.valid && code.n == n && code.mode == int'(mode), $sformatf(
              "model code of AL %0d, A %0d: N %0d mode %0d, spec N %0d mode %0d",
              1 << al,
              a,
              code.n,
              code.mode,
              n,
              mode
              ));
    end
  end

  // The specification's CRC examples, against the model
  check(cal_polar_ref_pkg::ref_crc_col(0) == 24'hE88D4D, "model col(0) differs from the spec");
  check(cal_polar_ref_pkg::ref_crc_col(1) == 24'h9CCBEB, "model col(1) differs from the spec");
  check(cal_polar_ref_pkg::ref_crc_start(40) == 24'hBF88F4, "model S0(40) differs from the spec");
  foreach (cases[i]) begin
    tb_job job = clean_job(cases[i][0], cases[i][1], $sformatf("A %0d", cases[i][1]));
    send(job);
  end
  wait_idle();
  check_counters();
endtask

// Each request error, with its packet consumed
task automatic test_req_errors();
  bit error;
  bit [31:0] data;
  start_test(300000);
  for (int unsigned kind = 0; kind < 10; kind++) begin
    tb_job job = new();
    job.req = base_request($urandom % 5, 40);
    case (kind)
      0: job.req.size_a[0] = 11;
      1: job.req.size_a[0] = 141;
      2, 3, 4: job.req.al_log2 = LogAlW'(kind + 3);
      5: job.req.num_sizes = 0;
      6, 7, 8: job.req.num_sizes = NumSizesW'(kind - 1);
      default: begin
        job.req.num_sizes = 3;
        job.req.size_a[1] = 60;
        job.req.size_a[2] = 30;
        job.req.rnti_mask[1] = '0;
      end
    endcase
    fill_llrs(job, -1, 0, 0.0, 20.0);
    finish_job(job, $sformatf("request error %0d", kind));
    check(job.expected.status == StatusReqError, "request error case is not one");
    send(job);
    // A good job behind every error
    send(clean_job($urandom % 5, 12 + $urandom % 60, "job after a request error"));
  end

  // An empty mask past num_sizes is no error
  begin
    tb_job job = new();
    job.req = base_request(2, 50);
    job.req.size_a[3] = 200;
    job.req.rnti_mask[3] = 0;
    fill_llrs(job, 0, 0);
    finish_job(job, "empty mask past num_sizes");
    send(job);
  end
  wait_idle();
  check_counters();
  apb_read(RegIrqStatus, data, error);
  check(data[1:0] == 2'b01, $sformatf("IRQ_STATUS 0x%08h after request errors", data));
endtask

// Search order, RNTI masks and equal RNTIs
task automatic test_search();
  tb_job job;

  start_test(300000);

  // DCI at the first of two sizes, the second never decoded
  job = new();
  job.req = base_request(3, 60);
  job.req.num_sizes = 2;
  job.req.size_a[1] = 90;
  job.req.rnti_mask[1] = 8'h01;
  fill_llrs(job, 0, 0);
  finish_job(job, "DCI at the first of two sizes");
  check(job.expected.sizes_decoded == 4'b0001, "first-size case decodes more than one size");
  send(job);

  // DCI at the second size
  job = new();
  job.req = base_request(2, 44);
  job.req.num_sizes = 2;
  job.req.size_a[1] = 57;
  job.req.rnti_mask[1] = 8'h01;
  fill_llrs(job, 1, 0);
  finish_job(job, "DCI at the second of two sizes");
  check(job.expected.size_index == 1, "second-size case not found at size 1");
  send(job);

  // A skipped size ahead of the DCI
  job = new();
  job.req = base_request(0, 100);
  job.req.num_sizes = 3;
  job.req.size_a[1] = 33;
  job.req.size_a[2] = 70;
  job.req.rnti_mask = {8'h00, 8'h01, 8'h01, 8'h01};
  fill_llrs(job, 2, 0);
  finish_job(job, "skipped size, then the DCI at the third");
  check(
      job.expected.status == StatusFound && job.expected.size_index == 2 &&
          job.expected.sizes_skipped == 4'b0001,
      "skipped-size case not found at size 2");
  send(job);

  // RNTI index 5, without and with bit 5 in the mask
  for (int with_bit = 0; with_bit < 2; with_bit++) begin
    job = new();
    job.req = base_request(1, 39, with_bit ? 8'hA1 : 8'h81);
    fill_llrs(job, 0, 5);
    finish_job(job, $sformatf("RNTI 5 %s its mask bit", with_bit ? "with" : "without"));
    check(
        (job.expected.status == StatusFound) == (with_bit == 1) &&
          (with_bit == 0 || job.expected.rnti_index == 5),
        "RNTI 5 case has another outcome");
    send(job);
  end

  // Two equal RNTIs, the lower index answers
  job = new();
  job.req = base_request(4, 120, 8'h48);
  job.req.rnti[6] = job.req.rnti[3];
  fill_llrs(job, 0, 6);
  finish_job(job, "equal RNTIs 3 and 6");
  check(job.expected.rnti_index == 3, "equal-RNTI case does not answer with index 3");
  send(job);

  // Every size skipped
  job = new();
  job.req = base_request(0, 90);
  job.req.num_sizes = 4;
  job.req.size_a = {8'd140, 8'd120, 8'd100, 8'd85};
  job.req.rnti_mask = {8'h01, 8'h02, 8'h04, 8'h08};
  fill_llrs(job, -1, 0, 0.0, 20.0);
  finish_job(job, "every size skipped");
  send(job);

  wait_idle();
  check_counters();
endtask

// LLR errors, each followed by a good job
task automatic test_llr_errors();
  bit error;
  bit [31:0] data;
  packet_kind_e kinds[6] = '{
      PacketShort,
      PacketLong,
      PacketKeepMid,
      PacketKeepLast,
      PacketShort,
      PacketKeepLast
  };
  start_test(300000);
  expect_write_ok(RegIrqEnable, 32'h2, "IRQ_ENABLE");
  foreach (kinds[i]) begin
    tb_job job = new();
    job.req = base_request(i >= 4 ? 0 : 1 + $urandom % 4, 40);
    job.packet_kind = kinds[i];
    fill_llrs(job, 0, 0);
    finish_job(job, $sformatf("LLR error %s", kinds[i].name()));
    send(job);
    send(clean_job($urandom % 5, 12 + $urandom % 60, "job after an LLR error"));
  end
  wait_idle();
  check_counters();
  apb_read(RegIrqStatus, data, error);
  check(data[1:0] == 2'b10, $sformatf("IRQ_STATUS 0x%08h after LLR errors", data));
  check(irq === 1'b1, "irq low with IRQ_STATUS bit 1 and its enable set");
  expect_write_ok(RegIrqStatus, 32'h2, "IRQ_STATUS");
  @(posedge clk);
  check(irq === 1'b0, "irq high after IRQ_STATUS cleared");
endtask

// Packets discarded by id, and a packet ahead of its request
task automatic test_pairing();
  tb_job job;
  tb_job stray;
  start_test(300000);

  // A foreign packet ahead of the waiting request's own
  job = clean_job(2, 50, "after a foreign packet");
  stray = clean_job(1, 30, "foreign packet");
  stray.has_request = 1'b0;
  send(stray);
  u_sb.add_discards(1);
  send(job);
  wait_idle();

  // Two foreign packets of another length, then the request's own
  job = clean_job(4, 140, "after two foreign packets");
  u_req.push(job.req);
  u_sb.push(job);
  for (int i = 0; i < 2; i++) begin
    stray = clean_job(i, 20, "foreign packet");
    stray.has_request = 1'b0;
    send(stray);
    u_sb.add_discards(1);
  end
  u_llr.push_packet(job.packet_id, job.beat_data, job.beat_keep);
  wait_idle();

  // A packet that arrives before its request
  job = clean_job(3, 77, "packet before its request");
  u_llr.push_packet(job.packet_id, job.beat_data, job.beat_keep);
  repeat (600) @(posedge clk);
  check(u_llr.waiting() != 0, "packet taken with no request waiting");
  u_sb.push(job);
  u_req.push(job.req);
  wait_idle();

  // Random gaps on both streams
  u_req.gap_percent = 30;
  u_llr.gap_percent = 30;
  repeat (6) send(clean_job($urandom % 5, 12 + $urandom % 60, "gapped job"));
  wait_idle();
  check_counters();
endtask

// A decoding job, two request errors and a job with every size skipped, answered in order
task automatic test_order();
  start_test(300000);
  for (int pass = 0; pass < 2; pass++) begin
    tb_job job;
    u_rsp.ready_percent = pass == 0 ? 100 : 30;
    send(clean_job(4, 140, "decoding job ahead of errors"));
    for (int i = 0; i < 2; i++) begin
      job = new();
      job.req = base_request(4, 40);
      job.req.num_sizes = 0;
      fill_llrs(job, -1, 0, 0.0, 20.0);
      finish_job(job, "request error behind a decoding job");
      send(job);
    end
    job = new();
    job.req = base_request(0, 100);
    job.req.num_sizes = 2;
    job.req.size_a[1] = 130;
    job.req.rnti_mask[1] = 8'h01;
    fill_llrs(job, -1, 0, 0.0, 20.0);
    finish_job(job, "every size skipped behind a decoding job");
    send(job);
    wait_idle();
  end
  check_counters();
endtask

// Ten clean jobs that must all decode after a reset
task automatic ten_jobs(input string label);
  for (int i = 0; i < 10; i++) begin
    tb_job job = clean_job($urandom % 5, 12 + $urandom % 72, label);
    check(job.expected.status == StatusFound, "a job after reset is not found by the model");
    send(job);
  end
  wait_idle();
  check_counters();
endtask

// Reset with a packet at beat 100 of 216, whose remaining beats come after the reset
task automatic test_reset_packet();
  tb_job job;
  start_test(300000);
  job = clean_job(4, 140, "cut by reset");
  send(job);
  wait (u_llr.beats_sent == 100);
  @(posedge clk);
  cut_ids.push_back(job.req.job_id);
  reset_dut(3, 1'b0);
  u_sb.add_discards(1);
  u_req.flush();
  ten_jobs("after a reset in mid-packet");
endtask

// Reset with a request accepted and its packet not started
task automatic test_reset_request();
  tb_job job;
  start_test(300000);
  job = clean_job(3, 90, "request cut by reset");
  u_llr.paused = 1'b1;
  send(job);
  wait (u_req.accepted == 1);
  repeat (20) @(posedge clk);
  cut_ids.push_back(job.req.job_id);
  reset_dut(5, 1'b0);
  u_sb.add_discards(1);
  u_llr.paused = 1'b0;
  ten_jobs("after a reset with a request waiting");
endtask

// Reset while the core decodes
task automatic test_reset_decode();
  tb_job job;
  int unsigned received;
  start_test(300000);
  job = clean_job(4, 140, "decode cut by reset");
  send(job);
  wait (u_llr.packets_sent == 1);
  wait (unit_clk_en[UnitCore] === 1'b1);
  repeat (200) @(posedge clk);
  check(u_rsp.received == 0, "response before the reset point");
  received = u_rsp.received;
  reset_dut(2, 1'b1);
  repeat (3000) @(posedge clk);
  check(u_rsp.received == received, "response of a job dropped by reset");
  ten_jobs("after a reset in mid-decode");
endtask

// A request, a packet beat and an APB access in the first cycle after reset
task automatic test_reset_first_cycle();
  tb_job job;
  bit [31:0] data;
  bit error;
  bit done;
  start_test(200000);
  for (int round = 0; round < 3; round++) begin
    job = clean_job(round, 40, "request in the first cycle after reset");
    u_req.paused = 1'b1;
    u_llr.paused = 1'b1;
    #(real'($urandom % 2000) / 1000.0 + 0.1);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    u_sb.flush();
    send(job);

    // Offered during the last cycles of reset, so the first cycle after it can take them.
    // llr_tready may stay low in that cycle, because no request has been accepted yet.
    u_req.paused = 1'b0;
    u_llr.paused = 1'b0;
    repeat (2) @(posedge clk);
    #0.1;
    check(req_valid === 1'b1 && req_ready === 1'b1, "req_ready low in the first cycle after reset");
    fork
      u_apb.access(1'b0, RegId, 32'd0, data, error, done);
    join_none
    @(posedge clk);
    #0.1;
    check(u_req.accepted == 1, "request not taken in the first cycle after reset");
    @(posedge clk);
    #0.1;
    check(done && !error && data == IdValue, $sformatf(
          "ID read set up in the first cycle after reset: 0x%08h, done %0d, pslverr %0d",
          data,
          done,
          error
          ));
    u_req.accepted = 0;
    wait_idle();
    check_counters();
  end

  // A read of IRQ_ENABLE kept through a reset, set up in reset or cut by it in its access phase.
  // The first cycle after reset is a wait state, and the read completes in the second with the
  // reset value.
  for (int round = 0; round < 2; round++) begin
    int unsigned wait_states;
    expect_write_ok(RegIrqEnable, 32'h3, "IRQ_ENABLE");
    u_apb.hold_through_reset = 1'b1;
    wait_states = u_apb.wait_states;
    done = 1'b0;
    if (round == 0) begin
      #(real'($urandom % 2000) / 1000.0 + 0.1);
      rst_n = 1'b0;
      @(posedge clk);
      fork
        u_apb.access(1'b0, RegIrqEnable, 32'd0, data, error, done);
      join_none
      repeat (2) @(posedge clk);
    end else begin
      fork
        u_apb.access(1'b0, RegIrqEnable, 32'd0, data, error, done);
      join_none
      @(posedge clk);
      #(real'($urandom % 2000) / 1000.0 + 0.1);
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
    end
    #0.2;
    rst_n = 1'b1;
    u_sb.flush();
    repeat (3) @(posedge clk);
    #0.1;
    check(!done, "read kept through reset completed in the first cycle after it");
    @(posedge clk);
    #0.1;
    check(done && !error && data == 0 && u_apb.wait_states == wait_states + 1, $sformatf(
          "IRQ_ENABLE read kept through reset: 0x%08h, done %0d, pslverr %0d, %0d wait states",
          data,
          done,
          error,
          u_apb.wait_states - wait_states
          ));
    u_apb.hold_through_reset = 1'b0;
    send(clean_job(round, 50, "job after a read kept through reset"));
    wait_idle();
    check_counters();
  end
endtask

// Register map, interrupts and counter clearing
task automatic test_registers();
  bit [31:0] data;
  bit error;
  tb_job job;
  bit [31:0] build = BuildValue;
  bit [ApbAddrW-1:0] read_only[3] = '{RegId, RegBuild, RegStatus};
  bit [ApbAddrW-1:0] unlisted[7] = '{12'h014, 12'h018, 12'h01C, 12'h044, 12'h100, 12'hFFC, 12'h002};
  start_test(300000);

  expect_read(RegId, IdValue, "ID");
  expect_read(RegBuild, build, "BUILD");
  expect_read(RegStatus, 32'h1, "STATUS at rest");
  expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS after reset");
  expect_read(RegIrqEnable, 32'h0, "IRQ_ENABLE after reset");
  for (int unsigned i = 0; i < NumCounters; i++) expect_read(counter_addr(i), 0, counter_name(i));

  // Read-only registers and unlisted addresses
  foreach (read_only[i]) begin
    bit [ApbAddrW-1:0] addr = read_only[i];
    apb_write(addr, $urandom, error);
    check(error, $sformatf("write to read-only 0x%03h without pslverr", addr));
  end
  expect_read(RegId, IdValue, "ID after a write");
  foreach (unlisted[i]) begin
    bit [ApbAddrW-1:0] addr = unlisted[i];
    apb_read(addr, data, error);
    check(error && data == 0, $sformatf(
          "read of unlisted 0x%03h: 0x%08h, pslverr %0d", addr, data, error));
    apb_write(addr, $urandom, error);
    check(error, $sformatf("write to unlisted 0x%03h without pslverr", addr));
  end

  // IRQ_ENABLE keeps its two bits
  expect_write_ok(RegIrqEnable, 32'hFFFF_FFFF, "IRQ_ENABLE");
  expect_read(RegIrqEnable, 32'h3, "IRQ_ENABLE");
  expect_write_ok(RegIrqEnable, 32'h0, "IRQ_ENABLE");

  // Both error bits, irq only with the enable
  job = new();
  job.req = base_request(2, 8);
  fill_llrs(job, -1, 0, 0.0, 20.0);
  finish_job(job, "request error for IRQ_STATUS");
  send(job);
  job = clean_job(1, 40, "LLR error for IRQ_STATUS");
  job.packet_kind = PacketShort;
  build_beats(job, job.req.al_log2);
  model_expect(job);
  send(job);
  wait_idle();
  expect_read(RegIrqStatus, 32'h3, "IRQ_STATUS after both errors");
  check(irq === 1'b0, "irq high with IRQ_ENABLE 0");
  expect_write_ok(RegIrqEnable, 32'h1, "IRQ_ENABLE");
  @(posedge clk);
  check(irq === 1'b1, "irq low with bit 0 set and enabled");
  expect_write_ok(RegIrqStatus, 32'h1, "IRQ_STATUS");
  expect_read(RegIrqStatus, 32'h2, "IRQ_STATUS after clearing bit 0");
  check(irq === 1'b0, "irq high with only bit 1 set and bit 0 enabled");
  expect_write_ok(RegIrqEnable, 32'h2, "IRQ_ENABLE");
  @(posedge clk);
  check(irq === 1'b1, "irq low with bit 1 set and enabled");
  expect_write_ok(RegIrqStatus, 32'hFFFF_FFFC, "IRQ_STATUS");
  expect_read(RegIrqStatus, 32'h2, "IRQ_STATUS after writing zeros to its bits");
  expect_write_ok(RegIrqStatus, 32'h2, "IRQ_STATUS");
  expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS cleared");
  @(posedge clk);
  check(irq === 1'b0, "irq high after IRQ_STATUS cleared");

  // Counters, then clear by write
  repeat (3) send(clean_job($urandom % 5, 12 + $urandom % 70, "counted job"));
  wait_idle();
  check_counters();
  for (int unsigned i = 0; i < NumCounters; i++) begin
    bit [31:0] old_value;
    apb_read(counter_addr(i), old_value, error);
    apb_write(counter_addr(i), $urandom, error);
    check(!error, $sformatf("write to %s gave pslverr", counter_name(i)));
    expect_read(counter_addr(i), 0, $sformatf("%s after a write", counter_name(i)));
    u_sb.counts[i] = 0;
  end
  check_counters();

  // STATUS while a job is in flight
  job = clean_job(4, 140, "job for STATUS");
  u_rsp.ready_percent = 0;
  send(job);
  wait (rsp_valid === 1'b1);
  repeat (4) @(posedge clk);
  apb_read(RegStatus, data, error);
  check(data[0] == 1'b0 && data[2] == 1'b1, $sformatf("STATUS 0x%08h with a response held", data));
  u_rsp.ready_percent = 100;
  wait_idle();
  check_counters();

  // An IRQ_STATUS write and a request error close together. Whatever the order, a write that
  // does not come after the event leaves the bit set, so the bit must read set whenever the
  // write completes before the request is accepted.
  for (int offset = -4; offset <= 4; offset++) begin
    longint unsigned write_time;
    longint unsigned accept_time;
    bit [31:0] status;
    int unsigned accepted_before;
    job = new();
    job.req = base_request(1, 9);
    fill_llrs(job, -1, 0, 0.0, 20.0);
    finish_job(job, "request error near an IRQ_STATUS write");
    u_req.paused = 1'b1;
    u_llr.paused = 1'b1;
    accepted_before = u_req.accepted;
    send(job);
    @(posedge clk);
    fork
      begin
        repeat (offset + 4) @(posedge clk);
        u_req.paused = 1'b0;
      end
      begin
        repeat (4) @(posedge clk);
        apb_write(RegIrqStatus, 32'h1, error);
        write_time = u_apb.access_time;
      end
    join
    wait (u_req.accepted > accepted_before);
    accept_time  = u_req.last_accept_time;
    u_llr.paused = 1'b0;
    wait_idle();
    apb_read(RegIrqStatus, status, error);
    note($sformatf(
         "IRQ_STATUS write at %0t, request error accepted at %0t: bit 0 reads %0d",
         write_time,
         accept_time,
         status[0]
         ));
    if (write_time <= accept_time)
      check(status[0], "IRQ_STATUS bit 0 lost to a write that came before its event");
    apb_write(RegIrqStatus, 32'h3, error);
  end

  // A JOBS write moved likewise across the acceptance of a request. The event comes no earlier
  // than the acceptance, so a write that completes before it must leave JOBS at 1.
  for (int offset = -4; offset <= 4; offset++) begin
    longint unsigned write_time;
    longint unsigned accept_time;
    bit [31:0] jobs;
    int unsigned accepted_before;
    job = new();
    job.req = base_request(1, 9);
    fill_llrs(job, -1, 0, 0.0, 20.0);
    finish_job(job, "request error near a JOBS write");
    u_req.paused = 1'b1;
    u_llr.paused = 1'b1;
    accepted_before = u_req.accepted;
    send(job);
    @(posedge clk);
    fork
      begin
        repeat (offset + 4) @(posedge clk);
        u_req.paused = 1'b0;
      end
      begin
        repeat (4) @(posedge clk);
        apb_write(RegCntJobs, 32'h0, error);
        write_time = u_apb.access_time;
      end
    join
    wait (u_req.accepted > accepted_before);
    accept_time  = u_req.last_accept_time;
    u_llr.paused = 1'b0;
    wait_idle();
    apb_read(RegCntJobs, jobs, error);
    note($sformatf(
         "JOBS write at %0t, request accepted at %0t: JOBS reads %0d", write_time, accept_time, jobs
         ));
    if (write_time < accept_time) check(jobs == 1, "JOBS lost an event after its write");
    else check(jobs <= 1, "JOBS above 1 after one request");
    apb_write(RegCntJobs, 32'h0, error);
  end
  clear_counters();
  check_counters();
  note($sformatf("registers: %0d transfers right behind another", u_apb.handovers));
  check(u_apb.handovers != 0, "no back-to-back APB transfers");
endtask

// Metric limit below and at a winner's metric, and a metric at saturation
task automatic test_metric_limit();
  tb_job job;
  int metric;
  int flip_counts[3] = '{1, 3, 8};
  int saturation_flips[4] = '{62, 64, 66, 90};
  start_test(400000);

  // A clean AL 16 codeword whose low code bits are inverted in every repetition, so that the
  // first frozen subtree costs each path the same and the winner's metric is not 0
  foreach (flip_counts[i]) begin
    int flip_count = flip_counts[i];
    job = new();
    job.req = base_request(4, 100);
    fill_llrs(job, 0, 0, 60.0, 0.0);
    invert_code_bits(job, flip_count);
    finish_job(job, "limit off");
    metric = job.expected.metric;
    note($sformatf(
         "%0d inverted code bits: status %0d, metric %0d", flip_count, job.expected.status, metric
         ));
    if (job.expected.status != StatusFound || metric < 2) continue;
    send(job);
    for (int step = 0; step < 2; step++) begin
      tb_job again = new();
      again.req = job.req;
      again.req.job_id = take_id();
      again.req.metric_limit = LimitW'(metric - 1 + step);
      again.llrs = job.llrs;
      finish_job(again, step == 0 ? "limit just below the metric" : "limit at the metric");
      check(again.expected.status == (step == 0 ? StatusNotFound : StatusFound),
            "model outcome at the limit");
      send(again);
    end
  end

  // Saturation. Inverting the low code bits of a clean AL 16 codeword costs the single path 63
  // each before the first information bit, 4,032 for 64 of them. From 66 on, every path starts
  // at 4,095 and every candidate ties, so selection falls to the candidate order alone.
  foreach (saturation_flips[i]) begin
    for (int with_limit = 0; with_limit < 2; with_limit++) begin
      job = new();
      job.req = base_request(4, 40 + 20 * i);
      if (with_limit) job.req.metric_limit = 2047;
      fill_llrs(job, 0, 0, 60.0, 0.0);
      invert_code_bits(job, saturation_flips[i]);
      finish_job(job, $sformatf(
                 "%0d inverted code bits, limit %0d", saturation_flips[i], job.req.metric_limit));
      note($sformatf(
           "%s: status %0d, metric %0d", job.label, job.expected.status, job.expected.metric));
      send(job);
    end
  end
  wait_idle();
  check_counters();
endtask

// Inverts every soft bit of code bits 0 to count - 1 of an AL 16 job
function automatic void invert_code_bits(tb_job job, int count);
  foreach (job.llrs[k]) if (sub_block(k % MaxN, MaxN) < count) job.llrs[k] = -job.llrs[k];
endfunction

// No request for 10,000 cycles, APB reads only, and every clock enable low
task automatic test_idle_clock();
  int unsigned enabled;
  bit [31:0] data;
  bit error;
  start_test(40000);
  repeat (2) @(posedge clk);
  fork
    begin
      repeat (10000) begin
        @(posedge clk);
        if (unit_clk_en !== '0) enabled++;
      end
    end
    begin
      repeat (40) begin
        repeat ($urandom % 200) @(posedge clk);
        apb_read(ApbAddrW'(4 * ($urandom % 17)), data, error);
      end
    end
  join
  note($sformatf("idle: unit_clk_en high in %0d of 10,000 cycles", enabled));
  check(enabled == 0, $sformatf("unit_clk_en high in %0d idle cycles", enabled));
endtask

// Throughput and latency of worst-case jobs
task automatic test_target1();
  tb_job jobs[$];
  longint unsigned core_on = 0;
  longint unsigned first_accept;
  longint unsigned span;
  real per_job;
  longint unsigned latency;
  start_test(300000);

  for (int i = 0; i < 50; i++) jobs.push_back(clean_job(4, 140, "worst-case job"));
  foreach (jobs[i]) send(jobs[i]);
  wait (u_req.accepted >= 1);
  first_accept = u_req.accept_cycles[0];
  fork
    begin : count_core
      forever begin
        @(posedge clk);
        if (unit_clk_en[UnitCore]) core_on++;
      end
    end
  join_none
  wait_idle();
  disable count_core;
  span = u_rsp.last_cycle - first_accept;
  per_job = real'(span) / 50.0;

  // Set-up and rate recovery of the next job hide behind the current decode, so the core is
  // clocked in nearly every cycle of the run
  note($sformatf(
       "target 1 throughput: core clocked in %0d of %0d cycles (%0.1f%%)",
       core_on,
       span,
       100.0 * real'(core_on) / real'(span)
       ));
  check(real'(core_on) >= 0.95 * real'(span), "core idle in more than 5% of the back-to-back run");
  note($sformatf(
       "target 1 throughput: 50 jobs AL 16 A 140, first request accepted at %0d, 50th response at %0d",
       first_accept,
       u_rsp.last_cycle
       ));
  note($sformatf(
       "target 1 throughput: %0.1f cycles per job (limit 1,328), %0.2f per information bit, %0.1f per decode",
       per_job,
       per_job / 164.0,
       per_job
       ));
  check(per_job <= 1328.0, $sformatf("%0.1f cycles per job, above 1,328", per_job));

  // One job on an idle decoder, its request accepted before its first beat
  begin
    tb_job job = clean_job(4, 140, "single worst-case job");
    u_llr.paused = 1'b1;
    send(job);
    wait (u_req.accepted == 51);
    @(posedge clk);
    u_llr.paused = 1'b0;
    wait_idle();
    note($sformatf(
         "target 1 latency: last beat at %0d, response valid at %0d, taken at %0d",
         u_llr.last_beat_cycle,
         u_rsp.first_valid_cycle,
         job.response_cycle
         ));
    latency = u_rsp.first_valid_cycle - u_llr.last_beat_cycle;
    note($sformatf(
         "target 1 latency: %0d cycles from the last beat to rsp_valid (limit 1,600), %0.2f per information bit, %0d core cycles",
         latency,
         real'(latency) / 164.0,
         job.core_cycles
         ));
    check(latency <= 1600, $sformatf("latency %0d cycles, above 1,600", latency));
  end
  check_counters();
endtask

// Random jobs against the model. +JOBS= sets the count.
int unsigned stat_status[4];
int unsigned stat_skipped;
int unsigned stat_decodes;
int unsigned stat_jobs;

function automatic tb_job random_job();
  tb_job job = new();
  int unsigned al = $urandom % 5;
  int unsigned sizes = 1 + $urandom % MaxSizes;
  int unsigned roll = $urandom % 100;
  int dci_size;
  int unsigned dci_rnti;
  job.req = base_request(al, 12);
  job.req.num_sizes = NumSizesW'(sizes);
  for (int i = 0; i < MaxSizes; i++) begin
    job.req.size_a[i] = AW'(12 + $urandom % 129);
    job.req.rnti_mask[i] = NumRntis'($urandom);
    if (job.req.rnti_mask[i] == 0 || $urandom % 3 == 0)
      job.req.rnti_mask[i] = NumRntis'(1 << ($urandom % NumRntis));
  end
  // Sizes of one job are distinct so the DCI size is the one we mean
  for (int i = 1; i < sizes; i++)
  for (int j = 0; j < i; j++)
  if (job.req.size_a[i] == job.req.size_a[j]) job.req.size_a[i] = AW'(12 + ($urandom % 129));
  if ($urandom % 8 == 0) job.req.rnti[$urandom%NumRntis] = job.req.rnti[$urandom%NumRntis];
  if ($urandom % 3 == 0) job.req.metric_limit = LimitW'($urandom % 1200);

  // Clean, noisy or noise alone, the DCI at a random decodable size
  dci_size = -1;
  for (int tries = 0; tries < 8 && dci_size < 0; tries++) begin
    int i = $urandom % sizes;
    if (job.req.size_a[i] + CrcW <= llrs_of(al)) dci_size = i;
  end
  dci_rnti = $urandom % NumRntis;
  if (dci_size >= 0 && $urandom % 4 != 0) job.req.rnti_mask[dci_size][dci_rnti] = 1'b1;
  case ($urandom % 4)
    0: fill_llrs(job, dci_size, dci_rnti, 10.0 + $urandom % 60, 0.0);
    1: fill_llrs(job, dci_size, dci_rnti, 8.0 + $urandom % 20, 4.0 + $urandom % 20);
    2:
    fill_channel(job, dci_size, dci_rnti, -4.0 + real'($urandom % 80) / 10.0,
                 real'(1 << ($urandom % 4)));
    default:
    fill_channel(job, -1, 0, -4.0 + real'($urandom % 80) / 10.0, real'(1 << ($urandom % 4)));
  endcase

  // Errors at a few percent
  if (roll < 3) begin
    case ($urandom % 4)
      0: job.req.al_log2 = LogAlW'(5 + $urandom % 3);
      1: job.req.num_sizes = ($urandom % 2) ? 0 : NumSizesW'(MaxSizes + 1 + $urandom % (7 - MaxSizes));
      2:
      job.req.size_a[$urandom % sizes] = ($urandom % 2) ? AW'($urandom % 12) : AW'(141 + $urandom % 115);
      default: job.req.rnti_mask[$urandom%sizes] = '0;
    endcase
  end else if (roll < 6) begin
    job.packet_kind = packet_kind_e'(1 + $urandom % 4);
  end
  finish_job(job, "random job");
  return job;
endfunction

// IRQ_ENABLE writes, IRQ_STATUS clears and STATUS reads under traffic, which the port monitor
// checks against irq and the jobs in flight
bit register_traffic_on;

task automatic random_register_traffic();
  bit [31:0] data;
  bit error;
  register_traffic_on = 1'b1;
  while (register_traffic_on) begin
    repeat (200 + $urandom % 2000) @(posedge clk);
    if (!register_traffic_on) break;
    case ($urandom % 3)
      0: apb_write(RegIrqEnable, $urandom, error);
      1: apb_write(RegIrqStatus, $urandom, error);
      default: apb_read(RegStatus, data, error);
    endcase
  end
endtask

task automatic test_random();
  int unsigned jobs = 200;
  int unsigned discards;
  void'($value$plusargs("JOBS=%d", jobs));
  start_test(longint'(jobs) * 3000 + 100000);
  u_req.gap_percent   = 10;
  u_llr.gap_percent   = 10;
  u_rsp.ready_percent = 70;
  fork
    random_register_traffic();
  join_none
  for (int unsigned n = 0; n < jobs; n++) begin
    tb_job job = random_job();
    // A foreign packet now and then, which the id rule discards
    if ($urandom % 100 < 2) begin
      tb_job stray = clean_job($urandom % 5, 30, "foreign packet");
      stray.has_request = 1'b0;
      stray.packet_id   = stray.req.job_id;
      send(stray);
      u_sb.add_discards(1);
      discards++;
    end
    send(job);
    stat_jobs++;
    stat_status[job.expected.status]++;
    stat_skipped += job.events[EvSizesSkipped];
    stat_decodes += job.events[EvDecodes];
    // Keep a few jobs ahead of the decoder, and change the pace now and then
    while (u_sb.expected.size() > 6) @(posedge clk);
    if (n % 500 == 499) begin
      u_rsp.ready_percent = ($urandom % 2) ? 100 : 20 + $urandom % 80;
      u_req.gap_percent   = $urandom % 40;
      u_llr.gap_percent   = $urandom % 40;
    end
  end
  register_traffic_on = 1'b0;
  wait_idle(longint'(jobs) * 3000 + 100000);
  check_counters();
  note($sformatf(
       "random: %0d STATUS reads with idle set, irq checked in every cycle", status_idle_reads));
  note($sformatf(
       "random: %0d jobs, %0d found, %0d not found, %0d request errors, %0d LLR errors, %0d id discards, %0d sizes skipped, %0d decodes",
       stat_jobs,
       stat_status[StatusFound],
       stat_status[StatusNotFound],
       stat_status[StatusReqError],
       stat_status[StatusLlrError],
       discards,
       stat_skipped,
       stat_decodes
       ));
  note($sformatf("random: counters %s", counts_text(u_sb.counts)));
endtask

// Noise-only single-RNTI decodes, none of which may find a DCI. +JOBS= sets the count, +LIMIT=
// a metric limit, +ESN0= the Es/N0 in dB of the model's channel and +GAIN= its quantizer gain.
// +AL= and +A= fix the code. Jobs run one at a time so the core cycles of each are its own.
task automatic test_noise_only();
  int unsigned jobs = 200;
  int unsigned limit = 0;
  real esn0_db = 0.0;
  real gain = 4.0;
  int fixed_al = -1;
  int fixed_a = -1;
  longint unsigned core_total;
  longint unsigned core_by_al[5];
  int unsigned jobs_by_al[5];
  void'($value$plusargs("JOBS=%d", jobs));
  void'($value$plusargs("LIMIT=%d", limit));
  void'($value$plusargs("ESN0=%f", esn0_db));
  void'($value$plusargs("GAIN=%f", gain));
  void'($value$plusargs("AL=%d", fixed_al));
  void'($value$plusargs("A=%d", fixed_a));
  start_test(longint'(jobs) * 2500 + 100000);
  for (int unsigned n = 0; n < jobs; n++) begin
    tb_job job = new();
    int unsigned al = fixed_al >= 0 ? fixed_al : $urandom % 5;
    int unsigned a = fixed_a >= 0 ? fixed_a : 12 + $urandom % ((al == 0 ? 84 : 140) - 11);
    job.req = base_request(al, a);
    job.req.metric_limit = LimitW'(limit);
    fill_channel(job, -1, 0, esn0_db, gain);
    finish_job(job, "noise-only job");
    check(job.expected.status == StatusNotFound, "model finds a DCI in noise");
    send(job);
    wait (u_sb.expected.size() == 0);
    core_total += job.core_cycles;
    core_by_al[al] += job.core_cycles;
    jobs_by_al[al]++;
  end
  wait_idle();
  check_counters();
  note($sformatf(
       "noise_only: %0d decodes, limit %0d, Es/N0 %0.2f dB, gain %0.1f: %0d found, %0d CRC stops, %0d metric stops",
       jobs,
       limit,
       esn0_db,
       gain,
       u_sb.counts[EvFound],
       u_sb.counts[EvCrcStops],
       u_sb.counts[EvMetricStops]
       ));
  check(u_sb.counts[EvFound] == 0, "a DCI found in noise");
  note($sformatf("noise_only: %0.1f core cycles per decode", real'(core_total) / real'(jobs)));
  for (int al = 0; al < 5; al++)
    if (jobs_by_al[al] != 0)
      note($sformatf(
           "noise_only: AL %0d, %0d decodes, %0.1f core cycles per decode",
           1 << al,
           jobs_by_al[al],
           real'(core_by_al[al]) / real'(jobs_by_al[al])
           ));
endtask

// The chosen limit and Es/N0 of a sweep code (+CODE=0 for A 40 at AL 2, 1 for A 140 at AL 8), from
// the sweep's chosen lines
task automatic read_chosen(input int code_id, output int a, output int al, output int limit,
                           output real esn0_db, output bit chosen);
  string results = "dv/polar/tests/cases/early_stop_chosen.txt";
  string line;
  int file;
  chosen = 1'b0;
  void'($value$plusargs("RESULTS=%s", results));
  file = $fopen(results, "r");
  check(file != 0, $sformatf("cannot read %s", results));
  while (file != 0 && !$feof(
      file
  )) begin
    int  got_a;
    int  got_al;
    int  got_limit;
    real got_esn0;
    line = "";
    void'($fgets(line, file));
    if ($sscanf(
            line, "chosen A %d AL %d limit %d esn0_db %f", got_a, got_al, got_limit, got_esn0
        ) == 4 && got_a == (code_id == 0 ? 40 : 140)) begin
      a = got_a;
      al = got_al;
      limit = got_limit;
      esn0_db = got_esn0;
      chosen = 1'b1;
    end
  end
  if (file != 0) $fclose(file);
  check(chosen, $sformatf("no chosen limit for code %0d in %s", code_id, results));
endtask

// Signal frames of a sweep code at its BLER-1% Es/N0, decoded on the RTL with the limit off and
// with the chosen limit, every response compared with the model. The RTL runs this subset of the
// sweep's frames.
task automatic test_sweep_frames();
  int code_id = 0;
  int unsigned jobs = 100;
  int a;
  int al;
  int limit;
  real esn0_db;
  bit chosen;
  int unsigned found[2];
  void'($value$plusargs("CODE=%d", code_id));
  void'($value$plusargs("JOBS=%d", jobs));
  start_test(longint'(jobs) * 2 * 3000 + 100000);
  read_chosen(code_id, a, al, limit, esn0_db, chosen);
  if (!chosen) return;
  for (int pass = 0; pass < 2; pass++) begin
    for (int unsigned frame = 0; frame < jobs; frame++) begin
      tb_job job = new();
      bit [MaxA-1:0] payload;
      real llr[];
      job.req = base_request(code_id == 0 ? 1 : 3, a);
      job.req.rnti[0] = cal_polar_ref_pkg::RefSweepRnti;
      job.req.metric_limit = pass == 0 ? 0 : LimitW'(limit);
      cal_polar_ref_pkg::ref_sweep_frame(code_id, frame, 1'b0, esn0_db, payload, job.llrs, llr);
      finish_job(job, $sformatf("sweep frame %0d", frame));
      send(job);
      wait (u_sb.expected.size() == 0);
      found[pass] += job.events[EvFound];
    end
  end
  wait_idle();
  check_counters();
  note($sformatf(
       "sweep_frames: A %0d AL %0d, Es/N0 %0.3f dB, %0d frames: %0d found with the limit off, %0d with limit %0d",
       a,
       al,
       esn0_db,
       jobs,
       found[0],
       found[1],
       limit
       ));
endtask

// Early stop on the RTL: the first +JOBS= noise-only frames of a sweep code, rebuilt from the
// sweep's own generator, each decoded with the limit off and then with the limit and Es/N0 of the
// code's chosen line. Core cycles are the cycles with unit_clk_en bit 2 high.
task automatic test_early_stop();
  int code_id = 0;
  int unsigned jobs = 200;
  int a;
  int al;
  int limit;
  real esn0_db;
  bit chosen;
  longint unsigned cycles[2];
  int unsigned stops[2][3];
  void'($value$plusargs("CODE=%d", code_id));
  void'($value$plusargs("JOBS=%d", jobs));
  start_test(longint'(jobs) * 2 * 3000 + 100000);
  read_chosen(code_id, a, al, limit, esn0_db, chosen);
  if (!chosen) return;
  note($sformatf(
       "early_stop: A %0d AL %0d, limit %0d, Es/N0 %0.3f dB, %0d noise-only frames",
       a,
       al,
       limit,
       esn0_db,
       jobs
       ));

  for (int pass = 0; pass < 2; pass++) begin
    for (int unsigned frame = 0; frame < jobs; frame++) begin
      tb_job job = new();
      bit [MaxA-1:0] payload;
      real llr[];
      job.req = base_request(code_id == 0 ? 1 : 3, a);
      job.req.rnti[0] = cal_polar_ref_pkg::RefSweepRnti;
      job.req.metric_limit = pass == 0 ? 0 : LimitW'(limit);
      cal_polar_ref_pkg::ref_sweep_frame(code_id, frame, 1'b1, esn0_db, payload, job.llrs, llr);
      finish_job(job, $sformatf("noise-only sweep frame %0d", frame));
      send(job);
      wait (u_sb.expected.size() == 0);
      cycles[pass] += job.core_cycles;
      stops[pass][0] += job.events[EvFound];
      stops[pass][1] += job.events[EvCrcStops];
      stops[pass][2] += job.events[EvMetricStops];
    end
    note($sformatf(
         "early_stop: limit %0d: %0d core cycles, %0.1f per decode, %0d found, %0d CRC stops, %0d metric stops",
         pass == 0 ? 0 : limit,
         cycles[pass],
         real'(cycles[pass]) / real'(jobs),
         stops[pass][0],
         stops[pass][1],
         stops[pass][2]
         ));
  end
  wait_idle();
  check_counters();
  note($sformatf(
       "early_stop: core cycles with the limit are %0.1f%% of those without (target 4: at most 60%%)",
       100.0 * real'(cycles[1]) / real'(cycles[0])
       ));
  check(cycles[0] != 0 && real'(cycles[1]) <= 0.6 * real'(cycles[0]),
        "core cycles with the limit above 60% of those without");
endtask

// Random jobs with resets in mid-traffic. Every reset also resets the sources, so no cut packet
// goes on after it, and ten clean jobs after the last reset must all decode.
task automatic test_reset_random();
  int unsigned jobs = 300;
  int unsigned resets;
  void'($value$plusargs("JOBS=%d", jobs));
  start_test(longint'(jobs) * 3000 + 100000);
  u_req.gap_percent   = 10;
  u_llr.gap_percent   = 10;
  u_rsp.ready_percent = 60;
  for (int unsigned n = 0; n < jobs; n++) begin
    send(random_job());
    while (u_sb.expected.size() > 6) @(posedge clk);
    if ($urandom % 25 == 0) begin
      repeat ($urandom % 1500) @(posedge clk);
      reset_dut(1 + $urandom % 6, 1'b1);
      expect_read(RegCntJobs, 0, "JOBS read in the first cycle after a reset");
      resets++;
    end
  end
  wait_idle(longint'(jobs) * 3000 + 100000);
  check_counters();
  note($sformatf(
       "reset_random: %0d jobs, %0d resets, %0d responses matched", jobs, resets, u_sb.matched));
  ten_jobs("after random resets");
endtask

// Test mode opens every clock gate and takes the reset from the pin
task automatic test_test_mode();
  int unsigned closed;
  test_mode = 1'b1;
  start_test(300000);
  fork
    begin
      while (!finished) begin
        @(posedge clk);
        if (rst_n && unit_clk_en !== '1) closed++;
      end
    end
  join_none
  for (int i = 0; i < 8; i++) send(clean_job($urandom % 5, 12 + $urandom % 72, "test mode job"));
  wait_idle();
  check_counters();
  reset_dut(3);
  ten_jobs("test mode after a second reset");
  check(closed == 0, $sformatf("a clock enable low in %0d test-mode cycles", closed));
endtask

// The clean codewords of two independent implementations of the chain, each sent at full
// amplitude under a random RNTI slot among random others. The response must be the model's and
// carry the file's payload and that slot. +CASES= names one other file instead.
task automatic send_clean_file(string cases, ref int unsigned sent);
  string header;
  int file;
  int count;
  int unsigned lines;
  int unsigned al_log2;
  int unsigned a;
  bit [RntiW-1:0] rnti_value;
  bit [MaxA-1:0] payload;
  bit [LlrsPerE*16-1:0] coded;
  file = $fopen(cases, "r");
  check(file != 0, $sformatf("cannot read %s", cases));
  if (file == 0) return;
  void'($fgets(header, file));
  while (!$feof(
      file
  )) begin
    tb_job job;
    int unsigned slot = $urandom % NumRntis;
    count = $fscanf(file, "%d %d %h %h %h\n", al_log2, a, rnti_value, payload, coded);
    if (count <= 0) break;
    check(count == 5, $sformatf("line %0d of %s has %0d fields", lines + 2, cases, count));
    if (count != 5) break;
    job = new();
    job.req = base_request(al_log2, a, 8'(1 << slot) | 8'($urandom));
    for (int r = 0; r < NumRntis; r++)
    if (job.req.rnti[r] == rnti_value && r != slot) job.req.rnti[r] = ~rnti_value;
    job.req.rnti[slot] = rnti_value;
    job.llrs = new[llrs_of(al_log2)];
    foreach (job.llrs[k]) job.llrs[k] = coded[k] ? -40 : 40;
    finish_job(job, $sformatf("clean codeword A %0d RNTI %04h", a, rnti_value));
    check(
        job.expected.status == StatusFound && job.expected.payload == payload &&
          job.expected.rnti_index == slot,
        $sformatf("model does not decode the independent codeword of AL %0d, A %0d", 1 << al_log2, a
        ));
    send(job);
    lines++;
    while (u_sb.expected.size() > 6) @(posedge clk);
  end
  $fclose(file);
  note($sformatf("clean_set: %0d codewords of %s sent", lines, cases));
  check(lines > 0, $sformatf("no codeword read from %s", cases));
  sent += lines;
endtask

task automatic test_clean_set();
  string cases;
  int unsigned sent;
  start_test(2000000);
  u_rsp.ready_percent = 80;
  if ($value$plusargs("CASES=%s", cases)) begin
    send_clean_file(cases, sent);
  end else begin
    send_clean_file("dv/polar/tests/cases/clean_codewords.txt", sent);
    send_clean_file("dv/polar/tests/cases/sionna_codewords.txt", sent);
  end
  wait_idle();
  check_counters();
  note($sformatf("clean_set: %0d independent codewords sent", sent));
  check(sent > 0, "no codeword read");
endtask

// A job of several sizes with the DCI at one of them, or noise when dci_size is negative
function automatic tb_job sizes_job(input int unsigned al_log2, input int unsigned sizes[$],
                                    input int dci_size, input string label);
  tb_job job = new();
  job.req = base_request(al_log2, sizes[0]);
  job.req.num_sizes = NumSizesW'(sizes.size());
  foreach (sizes[i]) begin
    job.req.size_a[i] = AW'(sizes[i]);
    job.req.rnti_mask[i] = 8'h01;
  end
  if (dci_size >= 0) fill_llrs(job, dci_size, 0, 40.0, 4.0);
  else fill_llrs(job, -1, 0, 0.0, 20.0);
  finish_job(job, label);
  if (dci_size >= 0)
    check(job.expected.status == StatusFound && job.expected.size_index == dci_size, $sformatf(
          "model does not find %s at size %0d", job.label, dci_size));
  return job;
endfunction

// DCI sizes of one job: found at the second and at the last of four, with rate recovery shared
// by sizes of one N and mode, and redone where they differ
task automatic test_four_sizes();
  start_test(300000);

  // One N and mode for every size
  send(sizes_job(0, '{12, 20, 15, 22}, 3, "AL 1 puncturing, DCI at the last of four"));
  send(sizes_job(1, '{80, 100, 120, 140}, 1, "AL 2 shortening, DCI at the second of four"));
  send(sizes_job(3, '{30, 55, 80, 120}, 3, "AL 8, DCI at the last of four"));
  send(sizes_job(4, '{140, 12, 70, 99}, 1, "AL 16, DCI at the second of four"));
  send(sizes_job(2, '{25, 50, 75, 100}, -1, "AL 4, noise at four sizes"));

  // Modes that change from size to size, and a skipped size
  send(sizes_job(0, '{20, 60, 90, 30}, 3, "AL 1 mixed modes and a skipped size, DCI at the last"));
  send(sizes_job(1, '{40, 100, 50, 80}, 3, "AL 2 mixed modes, DCI at the last of four"));
  send(sizes_job(1, '{60, 120, 45, 130}, 1, "AL 2 mixed modes, DCI at the second of four"));
  wait_idle();
  check_counters();
endtask

// Ties at the eighth place of the selection. With every soft bit 0 every LLR of the tree is 0
// and every candidate keeps its parent's metric of 0, so from information bit 3 on all 16
// candidates tie and the tie rule alone picks the eight kept. AL 1 and 2 use sizes with
// puncturing, because shortened bits enter with an LLR of 63.
task automatic test_select_tie();
  int unsigned sizes[5] = '{20, 40, 60, 90, 140};
  start_test(300000);
  for (int unsigned al = 0; al <= MaxLogAl; al++) begin
    tb_job job = new();
    cal_polar_ref_pkg::ref_outcome_t outcome;
    int k;
    job.req  = base_request(al, sizes[al], 8'hFF);
    job.llrs = new[llrs_of(al)];
    foreach (job.llrs[i]) job.llrs[i] = 0;
    finish_job(job, "zero soft bits");
    outcome = model_decode(job, 0, 0, k);
    note($sformatf(
         "%s: end %0d after information bit %0d of %0d, metric %0d",
         job.label,
         outcome.end_kind,
         outcome.stop_bit,
         k,
         outcome.metric
         ));
    check(outcome.stop_bit >= 3 && outcome.metric == 0, $sformatf(
          "model decode of %s ends before a full selection", job.label));
    send(job);
  end

  // Small equal magnitudes, where metrics meet often
  for (int unsigned al = 1; al <= MaxLogAl; al += 2) begin
    tb_job job = new();
    job.req = base_request(al, 40, 8'hFF);
    fill_llrs(job, 0, 0, 1.0, 0.0);
    finish_job(job, "clean codeword at amplitude 1");
    send(job);
  end
  wait_idle();
  check_counters();
endtask

// A signal frame of the sweep as a single-size job, with RNTI 0 the sweep's
function automatic tb_job sweep_job(input int code_id, input int frame, input real esn0_db,
                                    input int limit, input string label);
  tb_job job = new();
  bit [MaxA-1:0] payload;
  real llr[];
  job.req = base_request(code_id == 0 ? 1 : 3, code_id == 0 ? 40 : 140);
  job.req.rnti[0] = cal_polar_ref_pkg::RefSweepRnti;
  job.req.metric_limit = LimitW'(limit);
  cal_polar_ref_pkg::ref_sweep_frame(code_id, frame, 1'b0, esn0_db, payload, job.llrs, llr);
  finish_job(job, label);
  return job;
endfunction

// Metric stops at the winner and during the decode. A noisy frame is picked whose last list
// holds a failed path below the winner. Then a limit from that path's metric up to one below the
// winner's lets the decode reach the last bit and refuses the winner, while a limit below the
// list's lowest metric at the middle bit stops the decode there.
task automatic test_metric_stops();
  real esn0_db[2] = '{-1.5, -3.2};
  start_test(300000);
  for (int code_id = 0; code_id < 2; code_id++) begin
    bit picked = 1'b0;
    for (int frame = 0; frame < 200 && !picked; frame++) begin
      tb_job job = sweep_job(code_id, frame, esn0_db[code_id], 0, "sweep frame, limit off");
      cal_polar_ref_pkg::ref_outcome_t outcome;
      int k;
      int metric;
      int last_min;
      int middle_min;
      int limits[3];
      outcome = model_decode(job, 0, 0, k);
      if (outcome.end_kind != EndFound) continue;
      metric = outcome.metric;
      last_min = int'(cal_polar_ref_pkg::ref_trace_min_metric[k-1]);
      middle_min = int'(cal_polar_ref_pkg::ref_trace_min_metric[k/2]);
      if (last_min >= metric || middle_min < 2) continue;
      picked = 1'b1;
      note($sformatf(
           "code %0d frame %0d: winner's metric %0d, lowest metric %0d at the middle bit and %0d at the last",
           code_id,
           frame,
           metric,
           middle_min,
           last_min
           ));
      send(job);
      limits = '{metric - 1, last_min, middle_min - 1};
      foreach (limits[i]) begin
        tb_job limited = sweep_job(
            code_id,
            frame,
            esn0_db[code_id],
            limits[i],
            $sformatf(
                "sweep frame %0d, limit %0d", frame, limits[i])
        );
        outcome = model_decode(limited, 0, limits[i], k);
        if (i < 2)
          check(outcome.end_kind == EndMetricStop && outcome.stop_bit == k, $sformatf(
                "%s: model end %0d at bit %0d, expected a metric stop at the winner",
                limited.label,
                outcome.end_kind,
                outcome.stop_bit
                ));
        else
          check(outcome.end_kind == EndMetricStop && outcome.stop_bit <= k / 2, $sformatf(
                "%s: model end %0d at bit %0d, expected a metric stop by bit %0d",
                limited.label,
                outcome.end_kind,
                outcome.stop_bit,
                k / 2
                ));
        send(limited);
      end
    end
    check(picked, $sformatf("no frame of code %0d with a failed path below the winner", code_id));
  end
  wait_idle();
  check_counters();
endtask

// Both job buffers taken while a packet is offered. Six worst-case jobs are queued at once, so
// two packets wait in the job buffers behind the decode and the next is held with its request
// accepted. A packet once started is read at one beat a cycle.
task automatic test_job_buffers();
  int unsigned held;
  int unsigned longest_hold;
  int unsigned stalled_in_packet;
  int unsigned accepted;
  int unsigned started;
  bit in_packet;
  start_test(200000);
  fork
    begin : watch
      forever begin
        @(posedge clk);
        if (!rst_n) continue;
        if (llr_tvalid && !llr_tready && in_packet) stalled_in_packet++;
        held = (llr_tvalid && !llr_tready && !in_packet && accepted > started) ? held + 1 : 0;
        if (held > longest_hold) longest_hold = held;
        if (req_valid && req_ready) accepted++;
        if (llr_tvalid && llr_tready) begin
          if (!in_packet) started++;
          in_packet = !llr_tlast;
        end
      end
    end
  join_none
  repeat (6) send(clean_job(4, 140, "queued worst-case job"));
  wait_idle();
  disable watch;
  note($sformatf(
       "job_buffers: a packet held for up to %0d cycles with its request waiting", longest_hold));
  check(longest_hold >= 100,
        "no packet held long with its request waiting, so both job buffers were never taken");
  check(stalled_in_packet == 0, $sformatf(
        "llr_tready low in %0d cycles inside a packet", stalled_in_packet));
  check_counters();
endtask

// Both response entries held by a sink that takes nothing. Decoding goes on until every buffer
// is full, then req_ready falls and stays low. Taking the responses releases them in order.
task automatic test_entries_full();
  tb_job job;
  int unsigned refused;
  bit [31:0] status;
  bit error;
  start_test(300000);
  u_rsp.ready_percent = 0;
  for (int i = 0; i < 12; i++) begin
    if (i == 3) begin
      job = new();
      job.req = base_request(1, 5);
      fill_llrs(job, -1, 0, 0.0, 20.0);
      finish_job(job, "request error under backpressure");
    end else if (i == 6) begin
      job = sizes_job(0, '{100, 120}, -1, "every size skipped under backpressure");
    end else begin
      job = clean_job($urandom % 2, 12 + $urandom % 60, "job under backpressure");
    end
    send(job);
  end
  wait (rsp_valid === 1'b1);
  while (refused < 1000 && cycle - test_start_cycle < 100000) begin
    @(posedge clk);
    refused = (req_valid && !req_ready) ? refused + 1 : 0;
  end
  check(refused >= 1000, "req_ready does not stay low with every response held");
  check(u_rsp.received == 0, "a response taken with rsp_ready low");
  note($sformatf(
       "entries_full: %0d requests accepted and %0d packets read when the intake stopped",
       u_req.accepted,
       u_llr.packets_sent
       ));
  apb_read(RegStatus, status, error);
  check(!error && status[0] == 1'b0 && status[2] == 1'b1, $sformatf(
        "STATUS 0x%08h with every response held", status));
  u_rsp.ready_percent = 100;
  wait_idle();
  check_counters();
endtask

// A DCI at the smallest N and K (AL 1, A = 12) while the walker prepares the next size with a
// set-up that reads the whole reliability sequence (A = 84, where K = E) and a new rate recovery,
// because the mode changes from puncturing to shortening. The found outcome must drop that size.
// Even here the preparation ends long before the outcome, so it is dropped ready, not in
// preparation.
task automatic test_found_next_prepared();
  start_test(300000);
  send(sizes_job(0, '{12, 84}, 0, "AL 1 DCI at A 12, next size A 84"));
  send(sizes_job(0, '{12, 90, 100, 84}, 0, "AL 1 DCI at A 12, two skipped sizes, then A 84"));
  send(sizes_job(0, '{30, 12, 84}, 1, "AL 1 DCI at A 12 behind A 30, next size A 84"));
  send(sizes_job(1, '{12, 140}, 0, "AL 2 DCI at A 12, next size A 140"));
  send(sizes_job(0, '{12, 84}, 0, "AL 1 DCI at A 12, next size A 84, behind an AL 2 job"));
  wait_idle();
  check_counters();
endtask

// One process per test. Verilator builds each process as a function of its own, and a single
// process that called every test made one function too large to compile with optimization.
`define CAL_POLAR_TEST(name, call) \
  initial begin \
    wait (test_started); \
    if (test_name == name) begin \
      test_claimed = 1'b1; \
      call; \
      close_test(""); \
    end \
  end

`CAL_POLAR_TEST("al_sizes", test_al_sizes())
`CAL_POLAR_TEST("req_errors", test_req_errors())
`CAL_POLAR_TEST("search", test_search())
`CAL_POLAR_TEST("llr_errors", test_llr_errors())
`CAL_POLAR_TEST("pairing", test_pairing())
`CAL_POLAR_TEST("order", test_order())
`CAL_POLAR_TEST("reset_packet", test_reset_packet())
`CAL_POLAR_TEST("reset_request", test_reset_request())
`CAL_POLAR_TEST("reset_decode", test_reset_decode())
`CAL_POLAR_TEST("reset_first_cycle", test_reset_first_cycle())
`CAL_POLAR_TEST("registers", test_registers())
`CAL_POLAR_TEST("metric_limit", test_metric_limit())
`CAL_POLAR_TEST("idle_clock", test_idle_clock())
`CAL_POLAR_TEST("target1", test_target1())
`CAL_POLAR_TEST("random", test_random())
`CAL_POLAR_TEST("noise_only", test_noise_only())
`CAL_POLAR_TEST("early_stop", test_early_stop())
`CAL_POLAR_TEST("sweep_frames", test_sweep_frames())
`CAL_POLAR_TEST("reset_random", test_reset_random())
`CAL_POLAR_TEST("test_mode", test_test_mode())
`CAL_POLAR_TEST("clean_set", test_clean_set())
`CAL_POLAR_TEST("four_sizes", test_four_sizes())
`CAL_POLAR_TEST("select_tie", test_select_tie())
`CAL_POLAR_TEST("metric_stops", test_metric_stops())
`CAL_POLAR_TEST("job_buffers", test_job_buffers())
`CAL_POLAR_TEST("entries_full", test_entries_full())
`CAL_POLAR_TEST("found_next_prepared", test_found_next_prepared())
`undef CAL_POLAR_TEST
