// Two-port RAM wrapper, one read and one write port, one cycle read latency.
// A read of the address being written returns the old word, and rdata holds the last word read
// until the next read. With CAL_ASAP7_MACROS an array over 4,096 bits is built from two banks of
// one-port macros and a live value table in flops that names the bank holding each word's latest
// value. Every cycle the read goes to the bank that the table names and the write to the other one.
module cal_ram_1r1w #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             rst_n,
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
    logic unused_rst_n;

    assign unused_rst_n = rst_n;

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
    // Tiles in each bank, rows by the upper address bits. Arrays of up to 128 words take
    // fakeram7_128x64, which halves their macro area. Longer arrays keep fakeram_256x64, because
    // the short macro saves them no area and its twice as many rows load the address nets until
    // they miss the clock at synthesis.
    localparam bit ShortTiles = Depth <= 128;
    localparam int unsigned TileDepth = ShortTiles ? 128 : 256;
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned WideW = RowW + TileAddrW;

    logic [            Depth-1:0]                                  live_bank;
    logic                                                          table_bank;
    logic                                                          update_valid;
    logic [            AddrW-1:0]                                  update_addr;
    logic                                                          update_bank;
    logic                                                          read_bank;
    logic                                                          write_bank;
    logic [            WideW-1:0]                                  wide_read_addr;
    logic [            WideW-1:0]                                  wide_write_addr;
    logic [Columns*TileWidth-1:0]                                  tile_wdata;
    logic [                  1:0][Rows-1:0][Columns*TileWidth-1:0] tile_rdata;
    logic                                                          read_done;
    logic                                                          done_bank;
    logic [             RowW-1:0]                                  done_row;
    logic [            Width-1:0]                                  read_word;
    logic [            Width-1:0]                                  held_word;

    assign wide_read_addr = WideW'(read_addr);
    assign wide_write_addr = WideW'(write_addr);
    assign tile_wdata = (Columns * TileWidth)'(wdata);

    // Bank choice. A write with no read in the cycle goes to bank 0.
    assign read_bank = update_valid && update_addr == read_addr ? update_bank : table_bank;
    assign write_bank = read_enable && !read_bank;

    // The table takes each write a cycle late, so that the bank choice does not have to reach the
    // data input of every table flop within the cycle. A read of the word written in the cycle
    // before takes its bank from the pending update instead.
    assign table_bank = live_bank[read_addr];

    // The table is reset although the banks are not. From unknown values the bank of a word never
    // written would be unknown, and a read of it would leave both banks' enables unknown and spoil
    // a write in the same cycle. The tracker reads such words and drops them by its valid bits.
    // A reset therefore loses the contents, and while it lasts a write is kept only without a read.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_bank <= '0;
        update_valid <= 1'b0;
        update_addr <= '0;
        update_bank <= 1'b0;
      end else begin
        update_valid <= write_enable;
        if (write_enable) begin
          update_addr <= write_addr;
          update_bank <= write_bank;
        end
        if (update_valid) begin
          live_bank[update_addr] <= update_bank;
        end
      end
    end

    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic             bank_read;
      logic             bank_write;
      logic [WideW-1:0] bank_addr;
      logic [ RowW-1:0] bank_row;

      assign bank_read  = read_enable && read_bank == 1'(b);
      assign bank_write = write_enable && write_bank == 1'(b);
      assign bank_addr  = bank_write ? wide_write_addr : wide_read_addr;
      assign bank_row   = bank_addr[WideW-1:TileAddrW];

      for (genvar r = 0; r < Rows; r++) begin : g_row
        logic tile_enable;

        assign tile_enable = (bank_read || bank_write) && bank_row == RowW'(r);

        for (genvar c = 0; c < Columns; c++) begin : g_column
          if (ShortTiles) begin : g_short
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (bank_write),
                .addr_in(bank_addr[TileAddrW-1:0]),
                .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[b][r][c*TileWidth+:TileWidth])
            );
          end else begin : g_long
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (bank_write),
                .addr_in(bank_addr[TileAddrW-1:0]),
                .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[b][r][c*TileWidth+:TileWidth])
            );
          end
        end
      end
    end

    // The macro output is only good in the cycle after a read, while the flop array holds its word
    // until the next read. We keep that word in flops so callers see the same behaviour.
    always_ff @(posedge clk) begin
      read_done <= read_enable;
      if (read_enable) begin
        done_bank <= read_bank;
        done_row  <= wide_read_addr[WideW-1:TileAddrW];
      end
      if (read_done) begin
        held_word <= read_word;
      end
    end

    if (Rows > 1) begin : g_rows
      assign read_word = tile_rdata[done_bank][done_row][Width-1:0];
    end else begin : g_single
      assign read_word = tile_rdata[done_bank][0][Width-1:0];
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
