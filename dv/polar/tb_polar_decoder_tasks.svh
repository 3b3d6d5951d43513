// Shared tasks of the polar decoder testbench, included in tb_polar_decoder

bit [JobIdW-1:0] next_id;
bit [JobIdW-1:0] cut_ids[$];

// Reset, asserted at a random point of a cycle and released just after a rising edge. The
// synchronized reset rises two edges later, so the task returns at the start of the first cycle
// that takes transfers. The sources keep their beats unless flushed, to model a packet cut by
// our reset that goes on afterwards.
task automatic reset_dut(input int unsigned hold_cycles = 4, input bit flush_sources = 1'b1);
  // The power-on reset falls before the first rising edge, since the start state is random
  if (!reset_seen && $time == 0) #(real'($urandom % 1000) / 1000.0 + 0.1);
  else #(real'($urandom % 2000) / 1000.0 + 0.1);
  rst_n = 1'b0;
  repeat (hold_cycles) @(posedge clk);
  #0.2;
  rst_n = 1'b1;
  if (flush_sources) begin
    u_req.flush();
    u_llr.flush();
  end
  u_sb.flush();
  repeat (2) @(posedge clk);
endtask

task automatic start_test(input longint unsigned bound);
  int unsigned limit;
  watchdog_limit   = $value$plusargs("WATCHDOG=%d", limit) ? limit : bound;
  test_start_cycle = cycle;
  reset_dut(4);
  next_id = 16'($urandom);
endtask

function automatic bit [JobIdW-1:0] take_id();
  bit [JobIdW-1:0] id;
  do begin
    id = next_id;
    next_id++;
  end while (id inside {cut_ids});
  return id;
endfunction

// APB

task automatic apb_read(input bit [ApbAddrW-1:0] addr, output bit [31:0] data, output bit error);
  bit done;
  u_apb.access(1'b0, addr, 32'd0, data, error, done);
  check(done, $sformatf("read 0x%03h did not complete", addr));
endtask

task automatic apb_write(input bit [ApbAddrW-1:0] addr, input bit [31:0] data, output bit error);
  bit [31:0] rdata;
  bit done;
  u_apb.access(1'b1, addr, data, rdata, error, done);
  check(done, $sformatf("write 0x%03h did not complete", addr));
  check(rdata == 0 || !error, $sformatf("write 0x%03h with pslverr read 0x%08h", addr, rdata));
endtask

task automatic expect_read(input bit [ApbAddrW-1:0] addr, input bit [31:0] value,
                           input string name);
  bit [31:0] data;
  bit error;
  apb_read(addr, data, error);
  check(!error && data == value, $sformatf(
        "%s reads 0x%08h%s, expected 0x%08h", name, data, error ? " with pslverr" : "", value));
endtask

task automatic expect_write_ok(input bit [ApbAddrW-1:0] addr, input bit [31:0] value,
                               input string name);
  bit error;
  apb_write(addr, value, error);
  check(!error, $sformatf("write of %s gave pslverr", name));
endtask

function automatic bit [ApbAddrW-1:0] counter_addr(int unsigned index);
  return RegCntJobs + ApbAddrW'(4 * index);
endfunction

function automatic string counter_name(int unsigned index);
  case (index)
    EvJobs: return "JOBS";
    EvDecodes: return "DECODES";
    EvFound: return "FOUND";
    EvCrcStops: return "CRC_STOPS";
    EvMetricStops: return "METRIC_STOPS";
    EvSizesSkipped: return "SIZES_SKIPPED";
    EvReqErrors: return "REQ_ERRORS";
    EvLlrErrors: return "LLR_ERRORS";
    default: return "ID_DISCARDS";
  endcase
endfunction

// Counters against the sum of the model's increments, once the decoder reads idle
task automatic check_counters();
  bit [31:0] data;
  bit error;
  for (int unsigned i = 0; i < NumCounters; i++) begin
    longint unsigned want = u_sb.counts[i] > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : u_sb.counts[i];
    apb_read(counter_addr(i), data, error);
    check(!error && data == want[31:0], $sformatf(
          "%s reads %0d, expected %0d", counter_name(i), data, want));
  end
endtask

task automatic clear_counters();
  bit error;
  for (int unsigned i = 0; i < NumCounters; i++) apb_write(counter_addr(i), $urandom, error);
  u_sb.clear_counts();
endtask

// Sending and waiting

task automatic send(tb_job job);
  if (job.has_request) begin
    u_sb.push(job);
    u_req.push(job.req);
  end
  if (job.has_packet) u_llr.push_packet(job.packet_id, job.beat_data, job.beat_keep);
endtask

// Waits until every job is answered and STATUS.idle reads 1
task automatic wait_idle(input longint unsigned bound = 400000);
  bit [31:0] status;
  bit error;
  longint unsigned start = cycle;
  while ((u_sb.expected.size() != 0 || u_req.waiting() != 0 || u_llr.waiting() != 0) &&
         cycle - start < bound)
    @(posedge clk);
  check(u_sb.expected.size() == 0, $sformatf(
        "%0d responses missing after %0d cycles", u_sb.expected.size(), bound));
  repeat (8) @(posedge clk);
  do begin
    apb_read(RegStatus, status, error);
  end while (!status[0] && cycle - start < bound);
  check(status[0], "STATUS.idle stays 0");
  check(u_sb.expected.size() == 0, "jobs still waiting at idle");
endtask

task automatic expect_status_idle(input bit value);
  bit [31:0] status;
  bit error;
  apb_read(RegStatus, status, error);
  check(status[0] == value, $sformatf("STATUS 0x%08h, idle expected %0d", status, value));
endtask

// Jobs

// A request of one size with a random RNTI set and that size's mask
function automatic req_t base_request(input int unsigned al_log2, input int unsigned a,
                                      input bit [NumRntis-1:0] mask = 8'h01);
  req_t value = '0;
  value.job_id = take_id();
  value.al_log2 = LogAlW'(al_log2);
  value.num_sizes = 1;
  value.size_a[0] = AW'(a);
  value.rnti_mask[0] = mask;
  for (int r = 0; r < NumRntis; r++) value.rnti[r] = 16'($urandom);
  return value;
endfunction

// Fills the soft bits: a DCI of size index dci_size under RNTI index dci_rnti, or noise alone
// when dci_size is negative. amplitude and deviation are in LLR steps.
function automatic void fill_llrs(tb_job job, input int dci_size, input int unsigned dci_rnti,
                                  input real amplitude = 40.0, input real deviation = 0.0);
  int unsigned al_log2 = job.req.al_log2 > MaxLogAl ? 0 : job.req.al_log2;
  bit coded[];
  job.llrs = new[llrs_of(al_log2)];
  // A size with K > E has no codeword, so its job gets noise
  if (dci_size >= 0 && job.req.size_a[dci_size] + CrcW > llrs_of(al_log2)) begin
    dci_size  = -1;
    deviation = 20.0;
  end
  if (dci_size >= 0) begin
    int unsigned a = job.req.size_a[dci_size];
    bit [MaxA-1:0] payload = {$urandom, $urandom, $urandom, $urandom, $urandom};
    payload &= (MaxA'(1) << a) - 1;
    model_encode(payload, a, al_log2, job.req.rnti[dci_rnti], coded);
    job.sent_size = dci_size;
    job.sent_rnti = dci_rnti;
    job.sent_payload = payload;
    soft_from_bits(job.llrs, coded, amplitude, deviation);
  end else begin
    coded = new[0];
    soft_from_bits(job.llrs, coded, 0.0, deviation);
  end
endfunction

// Soft bits through the model's QPSK channel and quantizer at the given Es/N0, with the DCI as
// above or, for a negative dci_size, noise alone at the same level
longint unsigned channel_state;

function automatic void fill_channel(tb_job job, input int dci_size, input int unsigned dci_rnti,
                                     input real esn0_db, input real gain);
  int unsigned al_log2 = job.req.al_log2 > MaxLogAl ? 0 : job.req.al_log2;
  bit coded[];
  real llr[];
  if (channel_state == 0) channel_state = {$urandom, $urandom};
  if (dci_size >= 0 && job.req.size_a[dci_size] + CrcW > llrs_of(al_log2)) dci_size = -1;
  if (dci_size >= 0) begin
    int unsigned a = job.req.size_a[dci_size];
    bit [MaxA-1:0] payload = {$urandom, $urandom, $urandom, $urandom, $urandom};
    payload &= (MaxA'(1) << a) - 1;
    model_encode(payload, a, al_log2, job.req.rnti[dci_rnti], coded);
    job.sent_size = dci_size;
    job.sent_rnti = dci_rnti;
    job.sent_payload = payload;
    cal_polar_ref_pkg::ref_channel(coded, esn0_db, 1.0, gain, channel_state, job.llrs, llr);
  end else begin
    coded = new[llrs_of(al_log2)];
    cal_polar_ref_pkg::ref_channel(coded, esn0_db, 0.0, gain, channel_state, job.llrs, llr);
  end
endfunction

// Beats and expected response of a job whose request and soft bits are set
function automatic void finish_job(tb_job job, input string label);
  job.label = $sformatf("%s (id 0x%04h, AL %0d)", label, job.req.job_id, 1 << job.req.al_log2);
  job.packet_id = job.req.job_id;
  build_beats(job, job.req.al_log2);
  model_expect(job);
endfunction

function automatic tb_job clean_job(input int unsigned al_log2, input int unsigned a,
                                    input string label);
  tb_job job = new();
  job.req = base_request(al_log2, a);
  fill_llrs(job, 0, 0);
  finish_job(job, label);
  if (job.sent_size >= 0)
    check(job.expected.status == StatusFound && job.expected.payload == job.sent_payload, $sformatf(
          "model does not decode the clean codeword of %s", job.label));
  return job;
endfunction

function automatic string counts_text(counts_t counts);
  string text = "";
  for (int unsigned i = 0; i < NumCounters; i++)
  text = {text, $sformatf("%s%s %0d", i == 0 ? "" : ", ", counter_name(i), counts[i])};
  return text;
endfunction
