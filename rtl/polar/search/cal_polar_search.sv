// Polar decoder search control and code set-up
module cal_polar_search #(
    parameter type req_t = cal_polar_pkg::req_t,
    parameter type rsp_t = cal_polar_pkg::rsp_t
) (
    input  logic                                clk,
    input  logic                                rst_n,

    // Jobs from the intake
    input  logic                                job_valid,
    output logic                                job_ready,
    input  req_t                                job_req,
    input  cal_polar_pkg::status_e              job_status,
    input  logic                                job_buffer,
    output logic                                release_valid,
    output logic                                release_buffer,

    // Rate recovery
    output logic                                rate_valid,
    input  logic                                rate_ready,
    output cal_polar_pkg::rate_req_t            rate_req,
    input  logic                                rate_done,

    // Decodes
    output logic                                dec_valid,
    input  logic                                dec_ready,
    output cal_polar_pkg::decode_req_t          dec_req,
    output cal_polar_pkg::code_table_t [cal_polar_pkg::NumTableSets-1:0] tables,
    input  logic                                out_valid,
    output logic                                out_ready,
    input  cal_polar_pkg::decode_rsp_t          out_rsp,

    // Response entries
    output logic                                alloc_valid,
    input  logic                                alloc_ready,
    input  logic                                alloc_entry,
    output logic                                fill_valid,
    output logic                                fill_entry,
    output rsp_t                                fill_rsp,

    // Events and state
    output logic                                ev_decode,
    output logic                                ev_found,
    output logic                                ev_crc_stop,
    output logic                                ev_metric_stop,
    output logic [cal_polar_pkg::SizeIdxW:0]    ev_sizes_skipped,
    output logic                                idle
);

endmodule
