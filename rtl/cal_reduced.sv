// Reduced-capability build: one cell, one decode lane, 64-bit jobs
module cal_reduced (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          test_mode,
    input  logic [15:0]   paddr,
    input  logic          psel,
    input  logic          penable,
    input  logic          pwrite,
    input  logic [31:0]   pwdata,
    input  logic [3:0]    pstrb,
    input  logic [2:0]    pprot,
    output logic [31:0]   prdata,
    output logic          pready,
    output logic          pslverr,
    input  logic          tick_valid,
    input  logic [2:0]    tick_cell,
    input  logic [9:0]    tick_frame,
    input  logic [6:0]    tick_slot,
    input  logic [2:0]    tick_numerology,
    output logic [0:0]    job_tvalid,
    input  logic [0:0]    job_tready,
    output logic [0:0][63:0] job_tdata,
    output logic [0:0]    job_tlast,
    output logic          ce_tvalid,
    input  logic          ce_tready,
    output logic [31:0]   ce_tdata,
    output logic [3:0]    ce_tkeep,
    output logic [15:0]   ce_tuser,
    output logic          ce_tlast,
    input  logic          res_tvalid,
    output logic          res_tready,
    input  logic [63:0]   res_tdata,
    output logic          irq,
    output logic [5:0]    unit_clk_en
);

  cal_top #(
      .Cfg(cal_pkg::CfgReduced)
  ) u_top (
      .*
  );

endmodule
