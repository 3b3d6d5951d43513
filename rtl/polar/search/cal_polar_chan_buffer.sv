// One channel LLR buffer of the polar decoder: 512 LLRs in flops, written in groups of four
module cal_polar_chan_buffer #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    localparam int unsigned ChanBits = Cfg.ChanBits,
    localparam int unsigned RowLlrs = Cfg.PePerPath,
    localparam int unsigned RowW = cal_polar_pkg::MaxLogN - $clog2(Cfg.PePerPath),
    localparam int unsigned GroupLlrs = 4,
    localparam int unsigned GroupW = $clog2(cal_polar_pkg::MaxN / GroupLlrs)
) (
    input logic clk,
    input logic rst_n,

    // Whole-buffer fill with one value
    input logic                clear,
    input logic [ChanBits-1:0] clear_value,

    // Two groups of four LLRs a cycle
    input logic [1:0]                              write,
    input logic [1:0][   GroupW-1:0]               write_group,
    input logic [1:0][GroupLlrs-1:0][ChanBits-1:0] write_llr,

    // Two rows of one LLR per element, combinational
    input  logic [   RowW-1:0]               row_a,
    input  logic [   RowW-1:0]               row_b,
    output logic [RowLlrs-1:0][ChanBits-1:0] llr_a,
    output logic [RowLlrs-1:0][ChanBits-1:0] llr_b
);

  import cal_polar_pkg::*;

  localparam int unsigned Groups = MaxN / GroupLlrs;
  localparam int unsigned Rows = MaxN / RowLlrs;
  localparam int unsigned GroupsPerRow = RowLlrs / GroupLlrs;

  logic [Rows-1:0][RowLlrs-1:0][ChanBits-1:0] rows;

  // Group writes; the two groups of one cycle never meet
  for (genvar group = 0; group < Groups; group++) begin : g_group
    localparam int unsigned Row = group / GroupsPerRow;
    localparam int unsigned Base = (group % GroupsPerRow) * GroupLlrs;

    logic                               hit_low;
    logic                               hit_high;
    logic [GroupLlrs-1:0][ChanBits-1:0] cells;

    assign hit_low  = write[0] && write_group[0] == GroupW'(group);
    assign hit_high = write[1] && write_group[1] == GroupW'(group);

    always_ff @(posedge clk) begin
      if (clear) begin
        cells <= {GroupLlrs{clear_value}};
      end else if (hit_low) begin
        cells <= write_llr[0];
      end else if (hit_high) begin
        cells <= write_llr[1];
      end
    end

    assign rows[Row][Base+:GroupLlrs] = cells;
  end

  assign llr_a = rows[row_a];
  assign llr_b = rows[row_b];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(write[0] && write[1] && write_group[0] == write_group[1]));
  assert property (@(posedge clk) disable iff (!rst_n) !(clear && |write));
`endif

endmodule
