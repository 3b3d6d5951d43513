// Tests at the edges that the configuration sets, included in tb_polar_decoder

// A clean AL 16 codeword of A = 40 under RNTI index rnti_index, with the soft bits of code bits
// 0 to flips - 1 inverted. Those bits are frozen, so every path pays one clamped channel LLR for
// each of them before the first information bit.
function automatic tb_job flipped_job(input int unsigned flips, input int unsigned rnti_index,
                                      input int limit, input string label);
  tb_job job = new();
  job.req = base_request(4, 40, NumRntis'(1) << rnti_index);
  job.req.metric_limit = LimitW'(limit);
  fill_llrs(job, 0, rnti_index, 60.0, 0.0);
  invert_code_bits(job, flips);
  finish_job(job, $sformatf("%s, %0d inverted code bits, limit %0d", label, flips, limit));
  return job;
endfunction

// Whether the model's decode of a single-size job changes at another list size
function automatic bit list_size_matters(tb_job job, int unsigned list_size);
  cal_polar_cfg_t other = Cfg;
  cal_polar_ref_pkg::ref_code_t code;
  cal_polar_ref_pkg::ref_outcome_t outcome[2];
  bit [RntiW-1:0] rnti[cal_polar_ref_pkg::RefMaxRntis];
  int chan[MaxN];
  other.ListSize = list_size;
  code = cal_polar_ref_pkg::ref_code(job.req.size_a[0], job.req.al_log2);
  foreach (rnti[r]) rnti[r] = r < NumRntis ? job.req.rnti[r] : '0;
  cal_polar_ref_pkg::ref_rate_recover(code, job.llrs, chan, Cfg);
  outcome[0] = cal_polar_ref_pkg::ref_decode(code, chan, rnti, 8'(job.req.rnti_mask[0]), 0, Cfg);
  outcome[1] = cal_polar_ref_pkg::ref_decode(code, chan, rnti, 8'(job.req.rnti_mask[0]), 0, other);
  return outcome[0].end_kind != outcome[1].end_kind || outcome[0].metric != outcome[1].metric ||
      outcome[0].payload != outcome[1].payload;
endfunction

task automatic test_config_edges();
  tb_job job;
  int unsigned limit_max = (1 << LimitW) - 1;
  int unsigned limit_flips = limit_max / ChanMax;
  int unsigned metric_flips = (MetricMax - 1) / ChanMax;
  int unsigned other_sizes[2] = '{NumPaths / 2, 2 * NumPaths};
  start_test(400000);
  expect_read(RegBuild, BuildValue, "BUILD");

  // Every size of the build, with the DCI at the last under the last RNTI
  job = new();
  job.req = base_request(2, 30, NumRntis'(1) << (NumRntis - 1));
  job.req.num_sizes = NumSizesW'(MaxSizes);
  for (int i = 0; i < MaxSizes; i++) begin
    job.req.size_a[i] = AW'(30 + 11 * i);
    job.req.rnti_mask[i] = NumRntis'(1) << (NumRntis - 1);
  end
  fill_llrs(job, MaxSizes - 1, NumRntis - 1, 40.0, 2.0);
  finish_job(job, "DCI at the last size and the last RNTI");
  check(
      job.expected.status == StatusFound && job.expected.size_index == MaxSizes - 1 &&
        job.expected.rnti_index == NumRntis - 1 && job.expected.sizes_decoded == '1,
      $sformatf("model outcome of %s: %s", job.label, rsp_text(job.expected)));
  send(job);

  // One size more than the build holds
  if (MaxSizes < 7) begin
    job = new();
    job.req = base_request(1, 40);
    job.req.num_sizes = NumSizesW'(MaxSizes + 1);
    for (int i = 0; i < MaxSizes; i++) begin
      job.req.size_a[i] = AW'(40 + i);
      job.req.rnti_mask[i] = 1;
    end
    fill_llrs(job, 0, 0);
    finish_job(job, "one size more than the build holds");
    check(job.expected.status == StatusReqError, "model takes a size more than the build holds");
    send(job);
  end

  // Equal values at the first and the last RNTI, both in the mask
  job = new();
  job.req = base_request(3, 70, '0);
  job.req.rnti_mask[0][0] = 1'b1;
  job.req.rnti_mask[0][NumRntis-1] = 1'b1;
  job.req.rnti[0] = job.req.rnti[NumRntis-1];
  fill_llrs(job, 0, NumRntis - 1);
  finish_job(job, "equal first and last RNTIs");
  check(job.expected.status == StatusFound && job.expected.rnti_index == 0, $sformatf(
        "model outcome of %s: %s", job.label, rsp_text(job.expected)));
  send(job);

  // The largest limit, just at and just above the winner's metric
  for (int step = 0; step < 2; step++) begin
    job = flipped_job(limit_flips + step, NumRntis - 1, limit_max, "largest limit");
    check(
        job.expected.status == (step == 0 ? StatusFound : StatusNotFound) &&
          (step == 1 || job.expected.metric == limit_flips * ChanMax),
        $sformatf("model outcome of %s: %s", job.label, rsp_text(job.expected)));
    send(job);
  end

  // The metric just below its clamp, and at or past it, where every path sits at the clamp
  for (int step = 0; step < 3; step++) begin
    job = flipped_job(metric_flips + step, 0, 0, "metric near its clamp");
    if (step == 0)
      check(
          job.expected.status == StatusFound && job.expected.metric == metric_flips * ChanMax,
          $sformatf("model outcome of %s: %s", job.label, rsp_text(job.expected)));
    else
      check(job.expected.status != StatusFound || job.expected.metric == MetricMax, $sformatf(
            "model outcome of %s: %s", job.label, rsp_text(job.expected)));
    note($sformatf("%s: %s", job.label, rsp_text(job.expected)));
    send(job);
  end

  // Noisy sweep frames whose outcome at this list size differs from that at half and at twice
  // the size, two of each where the model finds them among the first 300 frames
  foreach (other_sizes[i]) begin
    int unsigned other = other_sizes[i];
    int unsigned picked = 0;
    if (other < 1 || other > cal_polar_ref_pkg::RefMaxPaths) continue;
    for (int frame = 0; frame < 300 && picked < 2; frame++) begin
      job = sweep_job(0, frame, -1.5, 0, $sformatf("sweep frame %0d", frame));
      if (!list_size_matters(job, other)) continue;
      picked++;
      note($sformatf("%s: list size %0d decodes it otherwise than %0d", job.label, NumPaths, other));
      send(job);
    end
    check(picked == 2, $sformatf("%0d frames found where list size %0d differs from %0d", picked,
                                 NumPaths, other));
  end
  wait_idle();
  check_counters();
endtask

initial begin
  wait (test_started);
  if (test_name == "config_edges") begin
    test_claimed = 1'b1;
    test_config_edges();
    close_test("");
  end
end
