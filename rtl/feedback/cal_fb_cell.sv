// Group, skip and fallback state of one cell
//
// Switches, skips and fallbacks wait in three delay lines of 16 positions, and position p falls
// due at the (p+1)-th tick of the cell from now. A tick takes position 0 of every line, shifts
// the lines and steps the group, skip count and fallback timer. A found result in the same cycle
// counts as arriving after the tick, so we apply it to the shifted lines and the stepped timer.
module cal_fb_cell (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         tick,
    input  cal_pkg::fb_settings_t                        tick_settings,
    input  logic                                         result,
    input  cal_pkg::indication_e                         indication,
    output logic                                         group1,
    output logic                 [cal_pkg::SkipDurW-1:0] skip_count,
    output logic                 [  cal_pkg::TimerW-1:0] timer,
    output logic                                         snap_group1,
    output logic                                         snap_skipping,
    output logic                                         skipping_captured,
    output logic                                         switch_taken,
    output logic                                         skip_taken,
    output logic                                         fallback_taken
);

  import cal_pkg::*;

  localparam int unsigned Positions = MaxDelay + 1;

  // A tick brings the settings it was accepted with, and results up to the next tick use them too
  fb_settings_t held_settings;
  fb_settings_t cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_settings <= '0;
    end else if (tick) begin
      held_settings <= tick_settings;
    end
  end

  assign cfg = tick ? tick_settings : held_settings;

  typedef struct packed {
    logic valid;
    logic group1;
  } switch_slot_t;

  typedef struct packed {
    logic       valid;
    logic [1:0] duration;
  } skip_slot_t;

  switch_slot_t [Positions-1:0] switch_line;
  skip_slot_t   [Positions-1:0] skip_line;
  logic         [Positions-1:0] fallback_line;
  switch_slot_t [Positions-1:0] switch_line_next;
  skip_slot_t   [Positions-1:0] skip_line_next;
  logic         [Positions-1:0] fallback_line_next;

  // Entries due at this tick
  switch_slot_t                 switch_due;
  skip_slot_t                   skip_due;
  logic                         fallback_due;

  assign switch_due   = switch_line[0];
  assign skip_due     = skip_line[0];
  assign fallback_due = fallback_line[0];

  // Group step
  logic switch_to_group1;
  logic fallback_now;
  logic group_stepped;

  assign switch_to_group1 = switch_due.valid && switch_due.group1;
  assign fallback_now = !switch_due.valid && fallback_due && group1;

  always_comb begin
    if (switch_due.valid) begin
      group_stepped = switch_due.group1;
    end else if (fallback_now) begin
      group_stepped = 1'b0;
    end else begin
      group_stepped = group1;
    end
  end

  // Fallback timer step, with the zero and one tests of the timer kept in flops
  logic              timer_nonzero;
  logic              timer_one;
  logic [TimerW-1:0] timer_loaded;
  logic              counting;
  logic              expire;
  logic [TimerW-1:0] timer_stepped;
  logic [TimerW-1:0] timer_next;
  logic              timer_write;

  assign timer_loaded = switch_to_group1 ? cfg.fallback_timer : timer;
  assign counting = group_stepped && (switch_to_group1 ? cfg.timer_nonzero : timer_nonzero);
  assign expire = counting && (switch_to_group1 ? cfg.timer_one : timer_one);
  assign timer_stepped = counting ? timer_loaded - 1'b1 : timer_loaded;
  assign timer_next = result ? cfg.fallback_timer : timer_stepped;
  assign timer_write = tick || result;

  // Skip step
  logic [SkipDurW-1:0] skip_duration;
  logic [SkipDurW-1:0] skip_loaded;
  logic                skipping;
  logic [SkipDurW-1:0] skip_stepped;

  always_comb begin
    case (skip_due.duration)
      2'd0: skip_duration = cfg.skip_duration[0];
      2'd1: skip_duration = cfg.skip_duration[1];
      2'd2: skip_duration = cfg.skip_duration[2];
      default: skip_duration = '0;
    endcase
  end

  assign skip_loaded = skip_due.valid ? skip_duration : skip_count;
  assign skipping = (skip_loaded != '0);
  assign skip_stepped = skipping ? skip_loaded - 1'b1 : '0;

  // Delay lines
  logic write_switch;
  logic write_skip;

  assign write_switch = result && (indication == IndGroup0 || indication == IndGroup1);
  assign write_skip = result
      && (indication == IndSkip0 || indication == IndSkip1 || indication == IndSkip2);

  always_comb begin
    switch_line_next   = switch_line;
    skip_line_next     = skip_line;
    fallback_line_next = fallback_line;

    if (tick) begin
      switch_line_next   = {switch_slot_t'('0), switch_line[Positions-1:1]};
      skip_line_next     = {skip_slot_t'('0), skip_line[Positions-1:1]};
      fallback_line_next = {1'b0, fallback_line[Positions-1:1]};
      if (expire) begin
        fallback_line_next[cfg.fallback_delay] = 1'b1;
      end
    end

    // The later write to a position replaces the earlier one
    if (write_switch) begin
      switch_line_next[cfg.switch_delay].valid  = 1'b1;
      switch_line_next[cfg.switch_delay].group1 = (indication == IndGroup1);
    end
    if (write_skip) begin
      skip_line_next[cfg.skip_delay].valid    = 1'b1;
      skip_line_next[cfg.skip_delay].duration = indication[1:0];
    end
  end

  // State
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group1            <= 1'b0;
      skip_count        <= '0;
      skipping_captured <= 1'b0;
      timer             <= '0;
      timer_nonzero     <= 1'b0;
      timer_one         <= 1'b0;
      switch_line       <= '0;
      skip_line         <= '0;
      fallback_line     <= '0;
    end else begin
      if (tick) begin
        group1            <= group_stepped;
        skip_count        <= skip_stepped;
        skipping_captured <= skipping;
      end
      if (timer_write) begin
        timer         <= timer_next;
        timer_nonzero <= (timer_next != '0);
        timer_one     <= (timer_next == TimerW'(1));
      end
      if (tick || result) begin
        switch_line   <= switch_line_next;
        skip_line     <= skip_line_next;
        fallback_line <= fallback_line_next;
      end
    end
  end

  // Snapshot and taken events
  assign snap_group1    = tick ? group_stepped : group1;
  // Other cells report the skip state captured at their own latest tick
  assign snap_skipping  = tick ? skipping : skipping_captured;
  assign switch_taken   = tick && switch_due.valid;
  assign skip_taken     = tick && skip_due.valid;
  assign fallback_taken = tick && fallback_now;

`ifndef SYNTHESIS
  // Checkers sample rst_n in delayed terms, which are not flops of the design
  /* verilator lint_off SYNCASYNCNET */

  // Group and skip count move only at a tick
  assert property (@(posedge clk) disable iff (!rst_n) !tick |=> $stable(group1));
  assert property (@(posedge clk) disable iff (!rst_n) !tick |=> $stable(skip_count));
  assert property (@(posedge clk) disable iff (!rst_n) !tick && !result |=> $stable(timer));

  // A switch and a fallback never take effect together
  assert property (@(posedge clk) disable iff (!rst_n) !(switch_taken && fallback_taken));

  // A tick without a switch never enters group 1
  assert property (@(posedge clk) disable iff (!rst_n)
                   tick && !switch_to_group1 |=> !group1 || $past(
      group1
  ));

  // The timer runs down only in group 1
  assert property (@(posedge clk) disable iff (!rst_n)
                   tick && !result && !group_stepped |=> timer == $past(
      timer_loaded
  ));

  // Only the encoded skip durations are ever queued
  assert property (@(posedge clk) disable iff (!rst_n) skip_due.valid |-> skip_due.duration != 2'd3);

  // The timer flags follow the timer
  assert property (@(posedge clk) disable iff (!rst_n)
                   timer_nonzero == (timer != '0) && timer_one == (timer == TimerW'(1)));
  assert property (@(posedge clk) disable iff (!rst_n)
                   tick |-> tick_settings.timer_nonzero == (tick_settings.fallback_timer != '0)
                   && tick_settings.timer_one == (tick_settings.fallback_timer == TimerW'(1)));

  cov_skip_replaced: cover property (@(posedge clk) disable iff (!rst_n)
                                     tick && skip_due.valid && skip_count != '0);
  cov_switch_and_fallback: cover property (@(posedge clk) disable iff (!rst_n)
                                           tick && switch_due.valid && fallback_due);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
