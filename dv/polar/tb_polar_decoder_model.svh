// Calls into the reference model, included in tb_polar_decoder

function automatic void model_encode(input bit [MaxA-1:0] payload, input int unsigned a,
                                     input int unsigned al_log2, input bit [RntiW-1:0] rnti,
                                     output bit coded[]);
  cal_polar_ref_pkg::ref_encode(payload, a, al_log2, rnti, coded);
endfunction

// The search rules of the specification applied on the model's decode of each size. It checks
// the model's own job function, which gives the expected response.
function automatic void search_expect(tb_job job, output rsp_t expected, output counts_t events);
  req_t value = job.req;
  bit packet_ok = (job.packet_kind == PacketGood);
  bit [RntiW-1:0] rnti[cal_polar_ref_pkg::RefMaxRntis];
  expected = '0;
  foreach (events[i]) events[i] = 0;
  expected.job_id = value.job_id;
  events[EvJobs]  = 1;
  foreach (rnti[r]) rnti[r] = r < NumRntis ? value.rnti[r] : '0;
  if (request_error(value)) begin
    expected.status = StatusReqError;
    events[EvReqErrors] = 1;
  end else if (!packet_ok) begin
    expected.status = StatusLlrError;
    events[EvLlrErrors] = 1;
  end else begin
    expected.status = StatusNotFound;
    for (int unsigned i = 0; i < value.num_sizes; i++) begin
      int unsigned a = value.size_a[i];
      if (a + CrcW > llrs_of(value.al_log2)) begin
        expected.sizes_skipped[i] = 1'b1;
        events[EvSizesSkipped]++;
      end else begin
        cal_polar_ref_pkg::ref_code_t code;
        cal_polar_ref_pkg::ref_outcome_t outcome;
        int chan[MaxN];
        code = cal_polar_ref_pkg::ref_code(a, value.al_log2);
        cal_polar_ref_pkg::ref_rate_recover(code, job.llrs, chan, Cfg);
        outcome = cal_polar_ref_pkg::ref_decode(code, chan, rnti, 8'(value.rnti_mask[i]),
                                                value.metric_limit, Cfg);
        expected.sizes_decoded[i] = 1'b1;
        events[EvDecodes]++;
        if (outcome.end_kind == EndFound) begin
          expected.status = StatusFound;
          expected.size_index = SizeIdxW'(i);
          expected.rnti_index = RntiIdxW'(outcome.rnti_index);
          expected.a = AW'(a);
          expected.payload = outcome.payload;
          expected.metric = MetricW'(outcome.metric);
          events[EvFound]++;
          break;
        end else if (outcome.end_kind == EndCrcStop) begin
          events[EvCrcStops]++;
        end else begin
          events[EvMetricStops]++;
        end
      end
    end
  end
endfunction

// Expected response and counter increments of one job
bit cross_check = 1'b1;

function automatic void model_expect(tb_job job);
  cal_polar_ref_pkg::ref_events_t increments;
  rsp_t expected;
  rsp_t searched;
  counts_t events;
  job_model_t::run(job.req, job.llrs, job.packet_kind == PacketGood, expected, increments);
  job.expected = expected;
  job.events[EvJobs] = increments.jobs;
  job.events[EvDecodes] = increments.decodes;
  job.events[EvFound] = increments.found;
  job.events[EvCrcStops] = increments.crc_stops;
  job.events[EvMetricStops] = increments.metric_stops;
  job.events[EvSizesSkipped] = increments.sizes_skipped;
  job.events[EvReqErrors] = increments.req_errors;
  job.events[EvLlrErrors] = increments.llr_errors;
  job.events[EvIdDiscards] = 0;
  if (!cross_check) return;
  search_expect(job, searched, events);
  if (searched !== expected || events != job.events) begin
    model_disagreements++;
    $display("MODEL: ref_job and the search rules disagree on %s\n    ref_job %s\n    search  %s",
             job.label, rsp_text(expected), rsp_text(searched));
  end
endfunction

// The model's decode of one size of a job on its own, for tests that build a case from the
// decode's trace (cal_polar_ref_pkg::ref_trace_min_metric). k returns K of the size.
function automatic cal_polar_ref_pkg::ref_outcome_t model_decode(tb_job job, int unsigned size,
                                                                 int limit, output int k);
  cal_polar_ref_pkg::ref_code_t code;
  bit [RntiW-1:0] rnti[cal_polar_ref_pkg::RefMaxRntis];
  int chan[MaxN];
  code = cal_polar_ref_pkg::ref_code(job.req.size_a[size], job.req.al_log2);
  k = code.k;
  foreach (rnti[r]) rnti[r] = r < NumRntis ? job.req.rnti[r] : '0;
  cal_polar_ref_pkg::ref_rate_recover(code, job.llrs, chan, Cfg);
  return cal_polar_ref_pkg::ref_decode(code, chan, rnti, 8'(job.req.rnti_mask[size]), limit, Cfg);
endfunction
