// Polar decoder intake: request checks, packet pairing and the two job buffers
module cal_polar_intake #(
    parameter type req_t = cal_polar_pkg::req_t
) (
    input  logic                                clk,
    input  logic                                rst_n,

    // Requests
    input  logic                                req_valid,
    output logic                                req_ready,
    input  req_t                                req,

    // LLR packets
    input  logic                                llr_tvalid,
    output logic                                llr_tready,
    input  logic [63:0]                         llr_tdata,
    input  logic [7:0]                          llr_tkeep,
    input  logic                                llr_tlast,
    input  logic [15:0]                         llr_tuser,

    // Jobs to the search, in request order, after their packet has ended
    output logic                                job_valid,
    input  logic                                job_ready,
    output req_t                                job_req,
    output cal_polar_pkg::status_e              job_status,
    output logic                                job_buffer,

    // Job buffer given back by the search
    input  logic                                release_valid,
    input  logic                                release_buffer,

    // Job buffer reads of rate recovery, data in the next cycle
    input  logic                                jb_read,
    input  logic                                jb_buffer,
    input  logic [cal_polar_pkg::BeatW-1:0]     jb_addr,
    output logic [cal_polar_pkg::JobBufferWidth-1:0] jb_rdata,

    // Events and state
    output logic                                ev_job,
    output logic                                ev_req_error,
    output logic                                ev_llr_error,
    output logic                                ev_id_discard,
    output logic                                idle
);

endmodule
