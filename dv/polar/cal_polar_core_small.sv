// List decoder core at a small size, for lint and the proofs
`include "cal_polar_typedef.svh"

// The ports are declared in the body, after the records that the configuration builds. ListSize
// and PePerPath are powers of two from 2, and a code of 2^LogMaxN holds at least two rows of
// PePerPath LLRs.

module cal_polar_core_small #(
    parameter int unsigned LogMaxN = 4,
    parameter int unsigned ListSize = 4,
    parameter int unsigned PePerPath = 8,
    parameter int unsigned Rntis = 2,
    parameter int unsigned ChanBits = 5,
    parameter int unsigned IntBits = 6,
    parameter int unsigned MetricBits = 8,
    parameter int unsigned LimitBits = 7
) (
    clk,
    rst_n,
    dec_valid,
    dec_ready,
    dec_req,
    tables,
    chan_buffer,
    chan_row_a,
    chan_row_b,
    chan_llr_a,
    chan_llr_b,
    out_valid,
    out_ready,
    out_rsp,
    idle
);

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
  localparam int unsigned ChanRowW = LogMaxN - $clog2(PePerPath);

  `CAL_POLAR_TYPEDEF_INTERNAL(Cfg, LogMaxN)

  input logic clk;
  input logic rst_n;

  input logic dec_valid;
  output logic dec_ready;
  input decode_req_t dec_req;
  input code_table_t [cal_polar_pkg::NumTableSets-1:0] tables;

  output logic chan_buffer;
  output logic [ChanRowW-1:0] chan_row_a;
  output logic [ChanRowW-1:0] chan_row_b;
  input logic [PePerPath-1:0][ChanBits-1:0] chan_llr_a;
  input logic [PePerPath-1:0][ChanBits-1:0] chan_llr_b;

  output logic out_valid;
  input logic out_ready;
  output decode_rsp_t out_rsp;

  output logic idle;

  cal_polar_core #(
      .Cfg         (Cfg),
      .LogMaxN     (LogMaxN),
      .decode_req_t(decode_req_t),
      .decode_rsp_t(decode_rsp_t),
      .code_table_t(code_table_t)
  ) u_core (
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

endmodule
