// Descriptor set-up: the constants of all five levels, worked out in parallel
//
// We take the descriptor at the head of the queue into a capture register once its Y is valid,
// so the queue and Y table reads end in flops. The lanes check its shape and operands in the
// next cycle. When the stream takes the previous result we launch it, and one cycle later the
// five lanes, one per level, start from the capture register. A lane reduces (Y + n_ci) mod K in
// 9 steps and divides K by Mmax in 5, both two bits a cycle, and skips a division whose operands
// match its last ones. The result waits in the lanes until the stream takes it, while the next
// descriptor waits in the capture register.
module cal_cand_setup #(
    parameter type desc_t = cal_pkg::desc_t,
    parameter type cand_t = cal_pkg::cand_t
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                head_valid,
    output logic                                                head_pop,
    input  desc_t                                               head,
    input  cal_hash_pkg::y_table_t                              y_value,
    input  cal_hash_pkg::y_flags_t                              y_value_valid,
    output logic                                                setup_valid,
    input  logic                                                setup_ready,
    output cand_t                                               setup_cand,
    output logic                                                setup_set_last,
    output logic                       [    cal_pkg::NCceW-1:0] setup_n_cce,
    output logic                       [cal_pkg::NumLevels-1:0] setup_levels,
    output cal_hash_pkg::level_const_t [cal_pkg::NumLevels-1:0] setup_const,
    output logic                                                level_empty_valid,
    output logic                       [    cal_pkg::CellW-1:0] level_empty_cell,
    output logic                                                idle
);

  import cal_pkg::*;
  import cal_hash_pkg::*;

  // The start has a cycle of its own, so the stream's take reaches only a few flops and the
  // wide lane loads hang on a state flop
  typedef enum logic [1:0] {
    SetupIdle,
    SetupStart,
    SetupRun
  } setup_state_e;

  setup_state_e                 state_q;
  logic                         y_ready;
  logic                         free;
  logic                         capture;
  logic                         check;
  logic                         launch;
  logic                         start;
  logic         [    HashW-1:0] y;
  logic         [  OffsetW-1:0] offset;
  logic         [NumLevels-1:0] lane_active;
  logic         [NumLevels-1:0] lane_empty;
  logic         [NumLevels-1:0] lane_busy;
  logic         [NumLevels-1:0] empty_q;
  logic                         lanes_busy;

  // Head of the queue
  logic                         y_valid;

  always_comb begin
    y = '0;
    y_valid = 1'b0;
    for (int coreset = 0; coreset < NumCoresets; coreset++) begin
      if (head.coreset == CoresetW'(coreset)) begin
        y = y_value[head.tag][coreset];
        y_valid = y_value_valid[head.tag][coreset];
      end
    end
  end

  assign y_ready = head.common || y_valid;

  // Capture register
  logic             cap_valid_q;
  logic             cap_checked_q;
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t            cap_q;  // the CORESET is read only at the head
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HashW-1:0] cap_y_q;

  assign free = (state_q == SetupIdle) || (setup_valid && setup_ready);
  assign start = (state_q == SetupStart);
  assign check = cap_valid_q && !cap_checked_q;
  assign launch = cap_valid_q && cap_checked_q && free;
  assign capture = head_valid && y_ready && (!cap_valid_q || start);
  assign head_pop = capture;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid_q   <= 1'b0;
      cap_checked_q <= 1'b0;
    end else if (capture) begin
      cap_valid_q   <= 1'b1;
      cap_checked_q <= 1'b0;
    end else if (start) begin
      cap_valid_q   <= 1'b0;
      cap_checked_q <= 1'b0;
    end else if (check) begin
      cap_checked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      cap_q   <= head;
      cap_y_q <= head.common ? '0 : y;
    end
  end

  assign offset = OffsetW'(cap_y_q) + OffsetW'(cap_q.n_ci);

  // One lane per level
  for (genvar level = 0; level < NumLevels; level++) begin : g_lane
    cal_level_setup #(
        .Level(level)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .check      (check),
        .start      (start),
        .n_cce      (cap_q.n_cce),
        .m          (cap_q.m[level]),
        .m_max      (cap_q.m_max[level]),
        .common     (cap_q.common),
        .offset     (offset),
        .active     (lane_active[level]),
        .empty      (lane_empty[level]),
        .busy       (lane_busy[level]),
        .level_const(setup_const[level])
    );
  end

  assign lanes_busy = |lane_busy;

  // Set-up state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SetupIdle;
      empty_q <= '0;
    end else begin
      if (launch) begin
        state_q <= SetupStart;
      end else if (start) begin
        state_q <= SetupRun;
        empty_q <= lane_empty;
      end else begin
        if (setup_valid && setup_ready) begin
          state_q <= SetupIdle;
        end
        if (level_empty_valid) begin
          empty_q <= empty_q & ~lowest_level(empty_q);
        end
      end
    end
  end

  // Descriptor fields that the stream and the level-empty pulses need
  logic [CellW-1:0] cell_q;

  always_ff @(posedge clk) begin
    if (start) begin
      setup_cand.set_end  <= 1'b0;
      setup_cand.tag      <= cap_q.tag;
      setup_cand.carrier  <= cap_q.carrier;
      setup_cand.set      <= cap_q.set;
      setup_cand.common   <= cap_q.common;
      setup_cand.occasion <= cap_q.occasion;
      setup_cand.level    <= '0;
      setup_cand.start    <= '0;
      setup_cand.vids     <= cap_q.vids;
      setup_set_last      <= cap_q.set_last;
      setup_n_cce         <= cap_q.n_cce;
      setup_levels        <= lane_active;
      cell_q              <= cap_q.cell_index;
    end
  end

  // One level-empty pulse per empty level, sent while the lanes run
  assign level_empty_valid = (state_q == SetupRun) && (empty_q != '0);
  assign level_empty_cell = cell_q;

  assign setup_valid = (state_q == SetupRun) && !lanes_busy && (empty_q == '0);
  assign idle = (state_q == SetupIdle) && !cap_valid_q;

`ifndef SYNTHESIS
  // Y is never used while invalid
  assert property (@(posedge clk) disable iff (!rst_n) capture && !head.common |-> y_valid);
  assert property (@(posedge clk) disable iff (!rst_n) capture && head.common |-> head.n_ci == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture |-> head.n_cce != '0 && head.n_cce <= NCceW'(256));
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture |-> head.coreset < CoresetW'(NumCoresets));
  assert property (@(posedge clk) disable iff (!rst_n)
                   setup_valid && !setup_ready |=> setup_valid && $stable(
      setup_cand
  ));

  // Test plan cover points
  logic [NumLevels-1:0] wrapped;

  for (genvar level = 0; level < NumLevels; level++) begin : g_wrapped
    assign wrapped[level] = lane_active[level]
        && (NCceW'(cap_q.m[level]) > (cap_q.n_cce >> level));
  end

  cov_wrapped_level :
  cover property (@(posedge clk) disable iff (!rst_n) start && (wrapped != '0));
  cov_level_empty :
  cover property (@(posedge clk) disable iff (!rst_n) level_empty_valid);
`endif

endmodule
