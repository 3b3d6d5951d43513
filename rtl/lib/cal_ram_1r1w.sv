// Two-port RAM wrapper, one read and one write port, one cycle read latency
module cal_ram_1r1w #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             read_enable,
    input  logic [AddrW-1:0] read_addr,
    output logic [Width-1:0] rdata,
    input  logic             write_enable,
    input  logic [AddrW-1:0] write_addr,
    input  logic [Width-1:0] wdata
);

`ifdef CAL_ASAP7_MACROS
  // Arrays up to this size stay as flops
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacro = Depth * Width > MacroMinBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flops
    // A read of the address being written returns the old word, so callers forward.
    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk) begin
      if (read_enable) begin
        rdata <= memory[read_addr];
      end
      if (write_enable) begin
        memory[write_addr] <= wdata;
      end
    end
  end

`ifdef CAL_ASAP7_MACROS
  if (UseMacro) begin : g_macro
    // Tiles of fakeregfile_128x64, rows by the upper address bits
    localparam int unsigned TileDepth = 128;
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileAddrW = 7;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;

    logic [   RowW+TileAddrW-1:0]                        wide_read_addr;
    logic [   RowW+TileAddrW-1:0]                        wide_write_addr;
    logic [             RowW-1:0]                        read_row;
    logic [             RowW-1:0]                        write_row;
    logic [             Rows-1:0]                        tile_read;
    logic [             Rows-1:0]                        tile_write;
    logic [Columns*TileWidth-1:0]                        tile_wdata;
    logic [             Rows-1:0][Columns*TileWidth-1:0] tile_rdata;
    logic                                                read_done;
    logic [             RowW-1:0]                        done_row;
    logic [            Width-1:0]                        read_word;
    logic [            Width-1:0]                        held_word;

    assign wide_read_addr = (RowW + TileAddrW)'(read_addr);
    assign wide_write_addr = (RowW + TileAddrW)'(write_addr);
    assign read_row = wide_read_addr[RowW+TileAddrW-1:TileAddrW];
    assign write_row = wide_write_addr[RowW+TileAddrW-1:TileAddrW];
    assign tile_wdata = (Columns * TileWidth)'(wdata);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      assign tile_read[r]  = read_enable && read_row == RowW'(r);
      assign tile_write[r] = write_enable && write_row == RowW'(r);

      for (genvar c = 0; c < Columns; c++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (tile_read[r]),
            .raddr_in (wide_read_addr[TileAddrW-1:0]),
            .rdata_out(tile_rdata[r][c*TileWidth+:TileWidth]),
            .wclk     (clk),
            .wen_in   (tile_write[r]),
            .waddr_in (wide_write_addr[TileAddrW-1:0]),
            .wdata_in (tile_wdata[c*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end
    end

    // The macro output is only good in the cycle after a read, while the model above holds its
    // word until the next read. We keep that word in flops so callers see the same behaviour.
    always_ff @(posedge clk) begin
      read_done <= read_enable;
      if (read_enable) begin
        done_row <= read_row;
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
  assert property (@(posedge clk) read_enable |-> !$isunknown(
      read_addr
  ) && int'(read_addr) < Depth);
  assert property (@(posedge clk) write_enable |-> !$isunknown(
      write_addr
  ) && int'(write_addr) < Depth);
`endif

endmodule
