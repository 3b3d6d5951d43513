// Firmware layer, included in tb_top

cell_cfg_t fw_cfg[8];
cell_cfg_t fw_shadow[8];
bit [7:0] fw_active;
int unsigned fw_epoch;
bit fw_configured[8];

// Register access. The source tells the APB manager which process asked, so that it can count
// transfers of one process that follow another's with no idle cycle.

localparam int unsigned SourceFirmware = 0;
localparam int unsigned SourceOutcomes = 1;

task automatic apb_access(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit error,
                          input int unsigned source = SourceFirmware);
  bit done;
  u_apb.access(write, addr, wdata, strb, rdata, error, done, source);
  if (!done && rst_n) abort_test = 1'b1;
endtask

task automatic wr(input bit [15:0] addr, input bit [31:0] data);
  bit [31:0] unused;
  bit error;
  apb_access(1'b1, addr, data, 4'hF, unused, error);
endtask

task automatic wr_strobe(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb);
  bit [31:0] unused;
  bit error;
  apb_access(1'b1, addr, data, strb, unused, error);
endtask

task automatic rd(input bit [15:0] addr, output bit [31:0] data,
                  input int unsigned source = SourceFirmware);
  bit error;
  apb_access(1'b0, addr, 32'd0, 4'd0, data, error, source);
endtask

// A write whose pslverr the test states on top of the model's own check
task automatic wr_expect(input bit [15:0] addr, input bit [31:0] data, input bit expect_error,
                         input string what);
  bit [31:0] unused;
  bit error;
  apb_access(1'b1, addr, data, 4'hF, unused, error);
  check(error == expect_error, $sformatf("%s: pslverr %0d, expected %0d", what, error,
                                         expect_error));
endtask

task automatic rd_expect(input bit [15:0] addr, input bit [31:0] expected, input bit [31:0] mask,
                         input string what);
  bit [31:0] data;
  rd(addr, data);
  check((data & mask) == (expected & mask), $sformatf("%s: read 0x%08h, expected 0x%08h/%08h",
                                                      what, data, expected, mask));
endtask

// Cell settings and rows

task automatic fw_write_cell(input int unsigned cell_index, input cell_cfg_t cfg);
  reg_word_list_t words = cell_words(cell_index, cfg);
  for (int i = 0; i < words.size(); i++) wr(words[i][47:32], words[i][31:0]);
  fw_shadow[cell_index] = cfg;
endtask

// Writes only the words that differ from the shadow, some of them with byte strobes
task automatic fw_update_cell(input int unsigned cell_index, input cell_cfg_t cfg);
  reg_word_list_t old_words = cell_words(cell_index, fw_shadow[cell_index]);
  reg_word_list_t new_words = cell_words(cell_index, cfg);
  for (int i = 0; i < new_words.size(); i++)
    if (new_words[i] != old_words[i])
      fw_write_word(new_words[i][47:32], old_words[i][31:0], new_words[i][31:0]);
  fw_shadow[cell_index] = cfg;
endtask

// Either one full write or one write per changed byte
task automatic fw_write_word(input bit [15:0] addr, input bit [31:0] old_value,
                             input bit [31:0] new_value);
  bit [3:0] changed;
  if ($urandom % 3 != 0) begin
    wr(addr, new_value);
    return;
  end
  for (int b = 0; b < 4; b++) changed[b] = old_value[8*b+:8] != new_value[8*b+:8];
  while (changed != 0) begin
    int unsigned b = $clog2(changed & -changed);
    bit [31:0] data = $urandom;
    data[8*b+:8] = new_value[8*b+:8];
    wr_strobe(addr, data, 4'(1 << b));
    changed[b] = 1'b0;
  end
endtask

task automatic fw_cell_status(input int unsigned cell_index, output bit [31:0] status);
  rd(cell_reg(cell_index, OffCellStatus), status);
endtask

// Writes the commit bit and returns CELL_STATUS right after
task automatic fw_request_commit(input int unsigned cell_index, output bit [31:0] status);
  wr(cell_reg(cell_index, OffCommit), 32'd1);
  fw_cell_status(cell_index, status);
endtask

// Polls until the cell has no pending commit. Someone else must tick the cell meanwhile.
task automatic fw_wait_commit(input int unsigned cell_index, input int unsigned max_polls,
                              output bit [31:0] status);
  for (int i = 0; i < max_polls; i++) begin
    fw_cell_status(cell_index, status);
    if (!status[0]) return;
    repeat (20 + $urandom % 40) @(posedge clk);
  end
  check(1'b0, $sformatf("cell %0d commit still pending after %0d polls", cell_index, max_polls));
endtask

// Writes a cell, commits, ticks it once and returns whether the new tables became active
task automatic fw_configure(input int unsigned cell_index, input cell_cfg_t cfg, output bit accepted);
  bit [31:0] status;
  fw_write_cell(cell_index, cfg);
  fw_cfg[cell_index] = cfg;
  fw_request_commit(cell_index, status);
  accepted = 1'b0;
  if (!status[0]) return;
  u_timing.tick_cell_now(cell_index);
  fw_wait_commit(cell_index, 50, status);
  accepted = status[1] && !status[2];
  if (accepted) fw_configured[cell_index] = 1'b1;
endtask

task automatic fw_set_active(input bit [7:0] mask);
  fw_active = mask;
  wr(RegCellActive, {24'd0, mask});
endtask

task automatic fw_set_epoch(input int unsigned epoch);
  fw_epoch = epoch % 4;
  u_lanes.current_epoch = fw_epoch;
  wr(RegEpoch, fw_epoch);
endtask

// Start-up: waits for the clear, then epoch, interrupt enables and deadline
task automatic fw_start(input int unsigned epoch, input bit [31:0] deadline = 32'd8000);
  bit [31:0] status;
  rd(RegStatus, status);
  check(status[0], "STATUS.init_done after the first access");
  fw_set_epoch(epoch);
  wr(RegIrqEnable, 32'h1F);
  if (deadline != 8000) wr(RegDeadline, deadline);
  for (int c = 0; c < 8; c++) fw_configured[c] = 1'b0;
  fw_active = '0;
endtask

// Configures a list of cells in one round: shadows, commit requests, one tick each, then polls.
// Scheduling cells must come before the cells they schedule.
task automatic fw_configure_cells(input bit [7:0] mask, input bit check_accepted = 1'b1);
  bit [31:0] status;
  for (int c = 0; c < Cells; c++) begin
    if (!mask[c]) continue;
    fw_write_cell(c, fw_cfg[c]);
    fw_request_commit(c, status);
    check(!check_accepted || status[0], $sformatf("cell %0d commit request accepted", c));
  end
  for (int c = 0; c < Cells; c++) if (mask[c]) u_timing.tick_cell_now(c);
  for (int c = 0; c < Cells; c++) begin
    if (!mask[c]) continue;
    fw_wait_commit(c, 50, status);
    if (status[1] && !status[2]) fw_configured[c] = 1'b1;
    check(!check_accepted || (status[1] && !status[2]),
          $sformatf("cell %0d configured, CELL_STATUS 0x%08h", c, status));
  end
endtask

// Clears every interrupt and event bit
task automatic fw_clear_irq();
  wr(RegIrqStatus, 32'h1F);
  for (int c = 0; c < Cells; c++) wr(counter_reg(c, OffCellEvents), 32'hF);
endtask

// Reads them all, each compared with the model
task automatic fw_read_all();
  reg_word_list_t addresses = visible_registers(Cells);
  bit [31:0] data;
  for (int i = 0; i < addresses.size(); i++) rd(addresses[i][47:32], data);
endtask

// Cell configuration for tick generation
function automatic void fw_follow_cell(int unsigned cell_index, int unsigned first_slot = 0);
  u_timing.set_cell(cell_index, fw_cfg[cell_index].numerology, $urandom % 1024,
                    first_slot % slots_per_frame(fw_cfg[cell_index].numerology));
endfunction
