// Channel buffer for the proofs: the write ports of the real one, read data left free
module cal_polar_chan_buffer #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    localparam int unsigned ChanBits = Cfg.ChanBits,
    localparam int unsigned RowLlrs = Cfg.PePerPath,
    localparam int unsigned RowW = cal_polar_pkg::MaxLogN - $clog2(Cfg.PePerPath),
    localparam int unsigned GroupLlrs = 4,
    localparam int unsigned GroupW = $clog2(cal_polar_pkg::MaxN / GroupLlrs)
) (
    input logic clk,
    input logic rst_n,

    input logic                clear,
    input logic [ChanBits-1:0] clear_value,

    input logic [1:0]                              write,
    input logic [1:0][   GroupW-1:0]               write_group,
    input logic [1:0][GroupLlrs-1:0][ChanBits-1:0] write_llr,

    input logic [RowW-1:0] row_a,
    input logic [RowW-1:0] row_b,
    output logic [RowLlrs-1:0][ChanBits-1:0] llr_a,
    output logic [RowLlrs-1:0][ChanBits-1:0] llr_b
);

  logic unused;

  assign unused = ^{clk, rst_n, clear, clear_value, write, write_group, write_llr, row_a, row_b};

endmodule
