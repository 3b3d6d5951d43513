module cal_emitter #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship,
    localparam int unsigned NumLanes = Cfg.NumLanes,
    localparam int unsigned JobWidth = Cfg.JobWidth
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        pend_valid,
    output logic                                        pend_ready,
    input  cal_pkg::entry_t                             pend,
    input  cal_pkg::ctx_t [cal_pkg::NumContexts-1:0]    ctx,
    input  logic [cal_pkg::EpochW-1:0]                  epoch,
    output logic [NumLanes-1:0]                         job_tvalid,
    input  logic [NumLanes-1:0]                         job_tready,
    output logic [NumLanes-1:0][JobWidth-1:0]           job_tdata,
    output logic [NumLanes-1:0]                         job_tlast,
    output logic                                        ce_tvalid,
    input  logic                                        ce_tready,
    output logic [31:0]                                 ce_tdata,
    output logic [3:0]                                  ce_tkeep,
    output logic [15:0]                                 ce_tuser,
    output logic                                        ce_tlast,
    output logic                                        ctx_free_valid,
    output logic [cal_pkg::TagW-1:0]                    ctx_free_tag,
    input  logic                                        ret_valid,
    input  cal_pkg::id_ret_t                            ret,
    output logic                                        ret_rsp_valid,
    output logic                                        ret_rsp_outstanding,
    output cal_pkg::emit_event_t                        emit_event,
    output logic                                        idle
);
endmodule
