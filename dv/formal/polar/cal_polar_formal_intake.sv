// Intake for the proofs of the search and output: free jobs under the intake's handshake
//
// A job is offered when the free choice `offer` is high and held until taken. A good job names a
// job buffer that the search does not hold and passes the request checks, and any job may be an
// error. Requests and packets are refused, because jobs are the entry here.
module cal_polar_intake #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    parameter type req_t = cal_polar_pkg::req_t,
    localparam int unsigned BufferWidth = cal_polar_pkg::LlrsPerBeat * Cfg.LlrBits
) (
    input logic clk,
    input logic rst_n,

    input  logic        req_valid,
    output logic        req_ready,
    input  req_t        req,
    input  logic        llr_tvalid,
    output logic        llr_tready,
    input  logic [63:0] llr_tdata,
    input  logic [ 7:0] llr_tkeep,
    input  logic        llr_tlast,
    input  logic [15:0] llr_tuser,

    output logic                   job_valid,
    input  logic                   job_ready,
    output req_t                   job_req,
    output cal_polar_pkg::status_e job_status,
    output logic                   job_buffer,

    input logic release_valid,
    input logic release_buffer,

    input  logic                            jb_read,
    input  logic                            jb_buffer,
    input  logic [cal_polar_pkg::BeatW-1:0] jb_addr,
    output logic [         BufferWidth-1:0] jb_rdata,

    output logic ev_job,
    output logic ev_req_error,
    output logic ev_llr_error,
    output logic ev_id_discard,
    output logic idle
);

  import cal_polar_pkg::*;

  // Free choices
  logic                        offer;
  req_t                        offer_req;
  status_e                     offer_status;
  logic                        offer_buffer;

  logic    [NumJobBuffers-1:0] taken;
  logic                        good;
  logic                        offer_error;

  cal_polar_req_check #(
      .Cfg(Cfg)
  ) u_req_check (
      .al_log2  (offer_req.al_log2),
      .num_sizes(offer_req.num_sizes),
      .size_a   (offer_req.size_a),
      .rnti_mask(offer_req.rnti_mask),
      .error    (offer_error)
  );
  logic unused;

  assign req_ready = 1'b0;
  assign llr_tready = 1'b0;
  assign ev_job = 1'b0;
  assign ev_req_error = 1'b0;
  assign ev_llr_error = 1'b0;
  assign ev_id_discard = 1'b0;
  assign idle = !job_valid;
  assign unused = ^{req_valid, req, llr_tvalid, llr_tdata, llr_tkeep, llr_tlast, llr_tuser, jb_read,
                    jb_buffer, jb_addr};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid  <= 1'b0;
      job_req    <= '0;
      job_status <= StatusNotFound;
      job_buffer <= 1'b0;
      taken      <= '0;
    end else begin
      if (!job_valid || job_ready) begin
        job_valid  <= offer;
        job_req    <= offer_req;
        job_status <= offer_status;
        job_buffer <= offer_buffer;
      end
      if (job_valid && job_ready && job_status == StatusNotFound) begin
        taken[job_buffer] <= 1'b1;
      end
      if (release_valid) begin
        taken[release_buffer] <= 1'b0;
      end
    end
  end

  // The contract of the real intake on every job it offers
  assign good = offer_status == StatusNotFound;

`ifdef FORMAL
  always_comb begin
    if (rst_n && (!job_valid || job_ready) && offer) begin
      assume (offer_status != StatusFound);
      assume (!good || !taken[offer_buffer]);
      assume (!good || !job_valid || job_status != StatusNotFound || job_buffer != offer_buffer);
      assume (!good || !offer_error);
    end
  end
`endif

endmodule
