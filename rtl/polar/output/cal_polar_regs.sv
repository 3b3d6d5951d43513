// Polar decoder APB4 registers, counters and interrupt
module cal_polar_regs (
    input  logic                                clk,
    input  logic                                rst_n,

    input  logic [cal_polar_pkg::ApbAddrW-1:0]  paddr,
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic [31:0]                         pwdata,
    input  logic [3:0]                          pstrb,
    input  logic [2:0]                          pprot,
    output logic [31:0]                         prdata,
    output logic                                pready,
    output logic                                pslverr,

    input  cal_polar_pkg::events_t              events,
    input  logic                                status_idle,
    input  logic                                status_core_busy,
    input  logic                                status_rsp_pending,
    output logic                                irq
);

endmodule
