// Polar decoder list selection: 8 paths to 16 candidates, the best 8 kept
module cal_polar_select (
    input  logic                                                      clk,
    input  logic                                                      rst_n,

    // One decision step, at most one every three cycles
    input  logic                                                      in_valid,
    input  logic [cal_polar_pkg::NumPaths-1:0]                        in_live,
    input  logic [cal_polar_pkg::NumPaths-1:0][cal_polar_pkg::MetricW-1:0] in_metric,
    input  logic [cal_polar_pkg::NumPaths-1:0][cal_polar_pkg::IntW-1:0]    in_llr,

    // New list, two cycles after in_valid, by new slot
    output logic                                                      out_valid,
    output logic [cal_polar_pkg::NumPaths-1:0]                        out_live,
    output logic [cal_polar_pkg::NumPaths-1:0][cal_polar_pkg::PathW-1:0]   out_parent,
    output logic [cal_polar_pkg::NumPaths-1:0]                        out_bit,
    output logic [cal_polar_pkg::NumPaths-1:0][cal_polar_pkg::MetricW-1:0] out_metric
);

endmodule
