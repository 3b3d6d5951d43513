// CRC-aided list polar decoder with DCI-size blind search
module cal_polar_decoder #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    parameter type req_t = cal_polar_pkg::req_t,
    parameter type rsp_t = cal_polar_pkg::rsp_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    test_mode,

    // APB4 completer
    input  logic [cal_polar_pkg::ApbAddrW-1:0]      paddr,
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic [31:0]                             pwdata,
    input  logic [3:0]                              pstrb,
    input  logic [2:0]                              pprot,
    output logic [31:0]                             prdata,
    output logic                                    pready,
    output logic                                    pslverr,

    // Requests
    input  logic                                    req_valid,
    output logic                                    req_ready,
    input  req_t                                    req,

    // LLR packets
    input  logic                                    llr_tvalid,
    output logic                                    llr_tready,
    input  logic [63:0]                             llr_tdata,
    input  logic [7:0]                              llr_tkeep,
    input  logic                                    llr_tlast,
    input  logic [15:0]                             llr_tuser,

    // Responses
    output logic                                    rsp_valid,
    input  logic                                    rsp_ready,
    output rsp_t                                    rsp,

    output logic                                    irq,
    output logic [cal_polar_pkg::NumGatedUnits-1:0] unit_clk_en
);

endmodule
