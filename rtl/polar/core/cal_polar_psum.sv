// Polar decoder partial sums of every path
//
// Each path keeps, per stage c, the partial sum of the current node of that stage. A decided bit
// u at leaf i is added into every stage at once: bit m of stage c takes u when m has no bit
// outside i mod 2^c. The node of a stage is cleared when it is entered as a left child, so a g
// reads the finished sum of its left child. Zero nodes add nothing.
module cal_polar_psum #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    parameter int unsigned LogMaxN = cal_polar_pkg::MaxLogN,
    localparam int unsigned NumPaths = Cfg.ListSize,
    localparam int unsigned NumPe = Cfg.PePerPath,
    localparam int unsigned PathW = $clog2(NumPaths),
    localparam int unsigned StageW = cal_polar_core_pkg::stage_bits(LogMaxN),
    localparam int unsigned RowW = cal_polar_core_pkg::row_bits(Cfg.PePerPath, LogMaxN),
    localparam int unsigned LeafW = LogMaxN
) (
    input logic clk,
    input logic rst_n,

    input logic start,

    // Entry of a left child: its stage starts from zero
    input logic              clear_valid,
    input logic [StageW-1:0] clear_stage,

    // New list of a decision step at leaf leaf_index
    input logic                           copy_valid,
    input logic [NumPaths-1:0][PathW-1:0] copy_parent,
    input logic [NumPaths-1:0]            copy_bit,
    input logic [   LeafW-2:0]            leaf_index,

    // Bits of one row of a stage for g, of the new list while it arrives
    input  logic [  StageW-1:0]            rd_stage,
    input  logic [    RowW-1:0]            rd_row,
    output logic [NumPaths-1:0][NumPe-1:0] rd_bits
);

  localparam int unsigned NumStages = LogMaxN;

  // Partial sums of one path, stage s at bits 2^s - 1 and up
  localparam int unsigned PsumW = (1 << LogMaxN) - 1;

  typedef logic [NumPe-1:0] bits_t;

  logic  [ NumPaths-1:0][    PsumW-1:0] psum;
  logic  [    PsumW-1:0]                mask;
  bits_t [ NumPaths-1:0][NumStages-1:0] stage_row;
  bits_t [NumStages-1:0]                mask_row;
  bits_t [ NumPaths-1:0]                old_row;
  bits_t                                read_mask;

  // Bits that a decision at leaf_index touches
  for (genvar c = 0; c < NumStages; c++) begin : g_mask
    localparam int unsigned Base = (1 << c) - 1;
    for (genvar m = 0; m < (1 << c); m++) begin : g_bit
      if (c == 0) begin : g_leaf
        assign mask[Base+m] = 1'b1;
      end else begin : g_node
        assign mask[Base+m] = (c'(m) & ~leaf_index[c-1:0]) == '0;
      end
    end
  end

  // One row of each stage
  for (genvar c = 0; c < NumStages; c++) begin : g_row
    localparam int unsigned Base = (1 << c) - 1;
    localparam int unsigned Width = ((1 << c) > NumPe) ? NumPe : (1 << c);
    localparam int unsigned Rows = (1 << c) / Width;
    localparam int unsigned SelW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [SelW-1:0] row;
    assign row = (Rows > 1) ? SelW'(rd_row) : '0;

    assign mask_row[c] = bits_t'(mask[Base+row*Width+:Width]);
    for (genvar p = 0; p < NumPaths; p++) begin : g_path
      assign stage_row[p][c] = bits_t'(psum[p][Base+row*Width+:Width]);
    end
  end

  always_comb begin
    old_row   = '0;
    read_mask = '0;
    for (int c = 0; c < NumStages; c++) begin
      if (rd_stage == StageW'(c)) begin
        read_mask = mask_row[c];
        for (int p = 0; p < NumPaths; p++) begin
          old_row[p] = stage_row[p][c];
        end
      end
    end
  end

  for (genvar p = 0; p < NumPaths; p++) begin : g_read
    assign rd_bits[p] = copy_valid ? old_row[copy_parent[p]] ^ (read_mask & {NumPe{copy_bit[p]}})
                                   : old_row[p];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psum <= '0;
    end else if (start) begin
      psum <= '0;
    end else if (copy_valid) begin
      for (int p = 0; p < NumPaths; p++) begin
        psum[p] <= psum[copy_parent[p]] ^ (mask & {PsumW{copy_bit[p]}});
      end
    end else if (clear_valid) begin
      for (int p = 0; p < NumPaths; p++) begin
        for (int c = 0; c < NumStages; c++) begin
          if (clear_stage == StageW'(c)) begin
            for (int m = 0; m < (1 << c); m++) begin
              psum[p][(1<<c)-1+m] <= 1'b0;
            end
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_valid && clear_valid));
`endif

endmodule
