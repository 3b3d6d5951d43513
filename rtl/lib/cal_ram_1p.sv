// One-port RAM wrapper, one cycle read latency, no write mask
module cal_ram_1p #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 128,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             enable,
    input  logic             write,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

`ifdef CAL_ASAP7_MACROS
  // Arrays up to this size stay as flops
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacro = Depth * Width > MacroMinBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          memory[addr] <= wdata;
        end else begin
          rdata <= memory[addr];
        end
      end
    end
  end

`ifdef CAL_ASAP7_MACROS
  if (UseMacro) begin : g_macro
    // Tiles of fakeram_256x64 for words of up to 64 bits and of fakeram_256x128 above, rows by
    // the upper address bits
    localparam int unsigned TileDepth = 256;
    localparam int unsigned TileWidth = Width <= 64 ? 64 : 128;
    localparam int unsigned TileAddrW = 8;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;

    logic [   RowW+TileAddrW-1:0]                        wide_addr;
    logic [        TileAddrW-1:0]                        tile_addr;
    logic [             RowW-1:0]                        row;
    logic [             Rows-1:0]                        tile_enable;
    logic [Columns*TileWidth-1:0]                        tile_wdata;
    logic [             Rows-1:0][Columns*TileWidth-1:0] tile_rdata;
    logic                                                read;
    logic                                                read_done;
    logic [             RowW-1:0]                        done_row;
    logic [            Width-1:0]                        read_word;
    logic [            Width-1:0]                        held_word;

    assign wide_addr = (RowW + TileAddrW)'(addr);
    assign tile_addr = wide_addr[TileAddrW-1:0];
    assign row = wide_addr[RowW+TileAddrW-1:TileAddrW];
    assign tile_wdata = (Columns * TileWidth)'(wdata);
    assign read = enable && !write;

    for (genvar r = 0; r < Rows; r++) begin : g_row
      assign tile_enable[r] = enable && row == RowW'(r);

      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (TileWidth == 64) begin : g_narrow
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable[r]),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
              .rd_out (tile_rdata[r][c*TileWidth+:TileWidth])
          );
        end else begin : g_wide
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable[r]),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
              .rd_out (tile_rdata[r][c*TileWidth+:TileWidth])
          );
        end
      end
    end

    // The macro output is only good in the cycle after a read, while the model above holds its
    // word until the next read. We keep that word in flops so callers see the same behaviour.
    always_ff @(posedge clk) begin
      read_done <= read;
      if (read) begin
        done_row <= row;
      end
      if (read_done) begin
        held_word <= read_word;
      end
    end

    if (Rows > 1) begin : g_rows
      assign read_word = tile_rdata[done_row][Width-1:0];
    end else begin : g_single
      assign read_word = tile_rdata[0][Width-1:0];
    end
    assign rdata = read_done ? read_word : held_word;
  end
`endif

`ifndef SYNTHESIS
  assert property (@(posedge clk) enable |-> !$isunknown({write, addr}));
  assert property (@(posedge clk) enable |-> int'(addr) < Depth);
`endif

endmodule
