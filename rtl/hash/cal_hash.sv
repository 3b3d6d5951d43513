module cal_hash #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship,
    parameter type desc_t = cal_pkg::desc_t,
    parameter type cand_t = cal_pkg::cand_t
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  cal_pkg::cell_cfg_t [cal_pkg::MaxCells-1:0]  cell_cfg,
    input  logic                                        y_valid,
    output logic                                        y_ready,
    input  cal_pkg::y_req_t                             y_req,
    input  logic                                        desc_valid,
    output logic                                        desc_ready,
    input  desc_t                                       desc,
    output logic                                        cand_valid,
    input  logic                                        cand_ready,
    output cand_t                                       cand,
    output logic                                        level_empty_valid,
    output logic [cal_pkg::CellW-1:0]                   level_empty_cell,
    output logic                                        y_idle,
    output logic                                        idle
);
endmodule
