// Polar decoder builds that elaboration must refuse. make lint elaborates each top named on a
// "refuse" line and passes it only when the build fails with the message given there.
`include "cal_polar_typedef.svh"

package cal_polar_refusal_pkg;

  import cal_polar_pkg::PolarCfg;
  import cal_polar_pkg::cal_polar_cfg_t;

  // The shipped configuration with three sizes
  function automatic cal_polar_cfg_t three_sizes();
    cal_polar_cfg_t cfg = PolarCfg;
    cfg.Sizes = 3;
    return cfg;
  endfunction

  // The shipped configuration with a limit as wide as the metric, so the metric's largest value
  // is no longer above every limit
  function automatic cal_polar_cfg_t wide_limit();
    cal_polar_cfg_t cfg = PolarCfg;
    cfg.LimitBits = cfg.MetricBits;
    return cfg;
  endfunction

  localparam cal_polar_cfg_t ThreeSizes = three_sizes();
  localparam cal_polar_cfg_t WideLimit = wide_limit();

  // The shipped response with two bits of sizes_decoded and two more payload bits, so only that
  // field tells it from the shipped record
  typedef struct packed {
    logic [cal_polar_pkg::JobIdW-1:0]   job_id;
    cal_polar_pkg::status_e             status;
    logic [1:0]                         size_index;
    logic [2:0]                         rnti_index;
    logic [cal_polar_pkg::AW-1:0]       a;
    logic [cal_polar_pkg::MaxA+1:0]     payload;
    logic [cal_polar_pkg::MetricW-1:0]  metric;
    logic [3:0]                         sizes_skipped;
    logic [1:0]                         sizes_decoded;
  } short_decoded_rsp_t;

endpackage

// refuse cal_polar_refuse_sizes: cal_polar_decoder: configuration out of range
module cal_polar_refuse_sizes;
  `CAL_POLAR_TYPEDEF_PORTS(cal_polar_refusal_pkg::ThreeSizes)

  cal_polar_decoder #(
      .Cfg  (cal_polar_refusal_pkg::ThreeSizes),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_decoder ();
endmodule

// refuse cal_polar_refuse_limit: cal_polar_core: unsupported widths
module cal_polar_refuse_limit;
  `CAL_POLAR_TYPEDEF_PORTS(cal_polar_refusal_pkg::WideLimit)

  cal_polar_decoder #(
      .Cfg  (cal_polar_refusal_pkg::WideLimit),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_decoder ();
endmodule

// refuse cal_polar_refuse_records: cal_polar_decoder: req_t or rsp_t differs
module cal_polar_refuse_records;
  cal_polar_decoder #(
      .Cfg  (cal_polar_pkg::PolarCfg),
      .req_t(cal_polar_l4_pkg::req_t),
      .rsp_t(cal_polar_l4_pkg::rsp_t)
  ) u_decoder ();
endmodule

// refuse cal_polar_refuse_decoded: cal_polar_decoder: req_t or rsp_t differs
module cal_polar_refuse_decoded;
  cal_polar_decoder #(
      .Cfg  (cal_polar_pkg::PolarCfg),
      .req_t(cal_polar_pkg::req_t),
      .rsp_t(cal_polar_refusal_pkg::short_decoded_rsp_t)
  ) u_decoder ();
endmodule

// refuse cal_polar_refuse_core_records: cal_polar_core: records differ
module cal_polar_refuse_core_records;
  cal_polar_core #(
      .Cfg    (cal_polar_l4_pkg::Cfg),
      .LogMaxN(5)
  ) u_core ();
endmodule

// refuse cal_polar_refuse_sched_record: cal_polar_sched: sched_op_t does not hold
module cal_polar_refuse_sched_record;
  cal_polar_sched #(
      .Cfg    (cal_polar_l4_pkg::Cfg),
      .LogMaxN(5)
  ) u_sched ();
endmodule
