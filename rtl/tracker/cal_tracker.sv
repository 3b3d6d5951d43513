module cal_tracker #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                cand_valid,
    output logic                cand_ready,
    input  cal_pkg::cand_t      cand,
    input  logic                plan_start,
    input  cal_pkg::limits_t    limits,
    input  logic                undo_valid,
    output logic                undo_ready,
    input  cal_pkg::undo_t      undo,
    input  logic                room,
    output logic                entry_valid,
    output cal_pkg::entry_t     entry,
    output logic                set_end_valid,
    output cal_pkg::set_end_t   set_end,
    output logic                idle
);
endmodule
