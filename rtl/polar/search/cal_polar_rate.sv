// Polar decoder rate recovery and the two channel buffers
module cal_polar_rate (
    input  logic                                clk,
    input  logic                                rst_n,

    // Requests from the search
    input  logic                                rate_valid,
    output logic                                rate_ready,
    input  cal_polar_pkg::rate_req_t            rate_req,
    output logic                                rate_done,

    // Job buffer reads, data in the next cycle
    output logic                                jb_read,
    output logic                                jb_buffer,
    output logic [cal_polar_pkg::BeatW-1:0]     jb_addr,
    input  logic [cal_polar_pkg::JobBufferWidth-1:0] jb_rdata,

    // Channel reads of the core, two rows of 16 LLRs, combinational
    input  logic                                chan_buffer,
    input  logic [cal_polar_pkg::ChanRowW-1:0]  chan_row_a,
    input  logic [cal_polar_pkg::ChanRowW-1:0]  chan_row_b,
    output logic [cal_polar_pkg::ChanRowLlrs-1:0][cal_polar_pkg::ChanW-1:0] chan_llr_a,
    output logic [cal_polar_pkg::ChanRowLlrs-1:0][cal_polar_pkg::ChanW-1:0] chan_llr_b,

    output logic                                idle
);

endmodule
