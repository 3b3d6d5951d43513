// The polar decoder at list size 4, 8 elements per path, two sizes and four RNTIs, for lint,
// elaboration and the top-level bench
module cal_polar_decoder_l4 (
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    input  logic [cal_polar_pkg::ApbAddrW-1:0] paddr,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic [                       31:0] pwdata,
    input  logic [                        3:0] pstrb,
    input  logic [                        2:0] pprot,
    output logic [                       31:0] prdata,
    output logic                               pready,
    output logic                               pslverr,

    input  logic                   req_valid,
    output logic                   req_ready,
    input  cal_polar_l4_pkg::req_t req,

    input  logic        llr_tvalid,
    output logic        llr_tready,
    input  logic [63:0] llr_tdata,
    input  logic [ 7:0] llr_tkeep,
    input  logic        llr_tlast,
    input  logic [15:0] llr_tuser,

    output logic                   rsp_valid,
    input  logic                   rsp_ready,
    output cal_polar_l4_pkg::rsp_t rsp,

    output logic                                    irq,
    output logic [cal_polar_pkg::NumGatedUnits-1:0] unit_clk_en
);

  cal_polar_decoder #(
      .Cfg  (cal_polar_l4_pkg::Cfg),
      .req_t(cal_polar_l4_pkg::req_t),
      .rsp_t(cal_polar_l4_pkg::rsp_t)
  ) u_decoder (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_mode  (test_mode),
      .paddr      (paddr),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req        (req),
      .llr_tvalid (llr_tvalid),
      .llr_tready (llr_tready),
      .llr_tdata  (llr_tdata),
      .llr_tkeep  (llr_tkeep),
      .llr_tlast  (llr_tlast),
      .llr_tuser  (llr_tuser),
      .rsp_valid  (rsp_valid),
      .rsp_ready  (rsp_ready),
      .rsp        (rsp),
      .irq        (irq),
      .unit_clk_en(unit_clk_en)
  );

endmodule
