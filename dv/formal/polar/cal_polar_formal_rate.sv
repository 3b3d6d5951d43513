// Rate recovery for the proofs: the handshake of the real one with any length and free LLRs
//
// A request is taken when we are idle and the free choice `take` allows, we stay busy until the
// free choice `finish`, and rate_done follows for one cycle.
module cal_polar_rate #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    localparam int unsigned ChanBits = Cfg.ChanBits,
    localparam int unsigned BufferWidth = cal_polar_pkg::LlrsPerBeat * Cfg.LlrBits,
    localparam int unsigned RowLlrs = Cfg.PePerPath,
    localparam int unsigned RowW = cal_polar_pkg::MaxLogN - $clog2(Cfg.PePerPath)
) (
    input logic clk,
    input logic rst_n,

    input  logic                     rate_valid,
    output logic                     rate_ready,
    input  cal_polar_pkg::rate_req_t rate_req,
    output logic                     rate_done,

    output logic                            jb_read,
    output logic                            jb_buffer,
    output logic [cal_polar_pkg::BeatW-1:0] jb_addr,
    input  logic [         BufferWidth-1:0] jb_rdata,

    input  logic                             chan_buffer,
    input  logic [   RowW-1:0]               chan_row_a,
    input  logic [   RowW-1:0]               chan_row_b,
    output logic [RowLlrs-1:0][ChanBits-1:0] chan_llr_a,
    output logic [RowLlrs-1:0][ChanBits-1:0] chan_llr_b,

    output logic idle
);

  logic take;
  logic finish;
  logic busy;
  logic unused;

  assign rate_ready = !busy && take;
  assign idle = !busy && !rate_done;
  assign jb_read = 1'b0;
  assign jb_buffer = 1'b0;
  assign jb_addr = '0;
  assign unused = ^{rate_req, jb_rdata, chan_buffer, chan_row_a, chan_row_b};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      rate_done <= 1'b0;
    end else begin
      rate_done <= busy && finish;
      if (rate_valid && rate_ready) begin
        busy <= 1'b1;
      end else if (finish) begin
        busy <= 1'b0;
      end
    end
  end

endmodule
