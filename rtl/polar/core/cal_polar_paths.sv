// Polar decoder path state: pass flag, RNTI mask, syndrome and payload bits of each path
module cal_polar_paths (
    input  logic                                                      clk,
    input  logic                                                      rst_n,

    // Start of a decode: slot 0 takes the start state
    input  logic                                                      init,
    input  logic [cal_polar_pkg::AW-1:0]                              a,
    input  logic [cal_polar_pkg::CrcW-1:0]                            crc_start,
    input  logic [cal_polar_pkg::NumRntis-1:0][cal_polar_pkg::RntiW-1:0]   rnti,
    input  logic [cal_polar_pkg::NumRntis-1:0]                        rnti_mask,

    // Decision step: new slot j copies slot parent[j] and takes bit[j] in the given role
    input  logic                                                      update,
    input  logic [cal_polar_pkg::NumPaths-1:0]                        upd_live,
    input  logic [cal_polar_pkg::NumPaths-1:0][cal_polar_pkg::PathW-1:0]   upd_parent,
    input  logic [cal_polar_pkg::NumPaths-1:0]                        upd_bit,
    input  cal_polar_pkg::role_t                                      upd_role,

    // State after the last update, from flops
    output logic [cal_polar_pkg::NumPaths-1:0]                        pass,
    output logic [cal_polar_pkg::NumPaths-1:0][cal_polar_pkg::NumRntis-1:0] mask,

    // Winner read-out
    input  logic [cal_polar_pkg::PathW-1:0]                           winner,
    output logic [cal_polar_pkg::MaxA-1:0]                            winner_payload,
    output logic [cal_polar_pkg::RntiIdxW-1:0]                        winner_rnti
);

endmodule
