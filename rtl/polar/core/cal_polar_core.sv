// Polar decoder list decoder core (SCL, L = 8)
module cal_polar_core (
    input  logic                                clk,
    input  logic                                rst_n,

    // Decodes from the search
    input  logic                                dec_valid,
    output logic                                dec_ready,
    input  cal_polar_pkg::decode_req_t          dec_req,
    input  cal_polar_pkg::code_table_t [cal_polar_pkg::NumTableSets-1:0] tables,

    // Channel reads, registered here, data combinational from the channel buffers
    output logic                                chan_buffer,
    output logic [cal_polar_pkg::ChanRowW-1:0]  chan_row_a,
    output logic [cal_polar_pkg::ChanRowW-1:0]  chan_row_b,
    input  logic [cal_polar_pkg::ChanRowLlrs-1:0][cal_polar_pkg::ChanW-1:0] chan_llr_a,
    input  logic [cal_polar_pkg::ChanRowLlrs-1:0][cal_polar_pkg::ChanW-1:0] chan_llr_b,

    // Outcome, held until taken
    output logic                                out_valid,
    input  logic                                out_ready,
    output cal_polar_pkg::decode_rsp_t          out_rsp,

    output logic                                idle
);

endmodule
