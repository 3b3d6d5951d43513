// Polar decoder response entries, sent in request order
module cal_polar_output #(
    parameter type rsp_t = cal_polar_pkg::rsp_t
) (
    input  logic clk,
    input  logic rst_n,

    // Allocation in request order, entry index valid with alloc_ready
    input  logic alloc_valid,
    output logic alloc_ready,
    output logic alloc_entry,

    // Fill of an allocated entry
    input  logic fill_valid,
    input  logic fill_entry,
    input  rsp_t fill_rsp,

    // Responses
    output logic rsp_valid,
    input  logic rsp_ready,
    output rsp_t rsp,

    output logic idle
);

endmodule
