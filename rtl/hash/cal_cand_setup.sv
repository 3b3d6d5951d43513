// Descriptor set-up: the constants of all five levels, worked out in parallel
//
// We take the descriptor at the head of the queue once its Y is valid, add n_ci to Y and start
// one lane per level. A lane reduces (Y + n_ci) mod K and divides K by Mmax with one
// compare-subtract a cycle, so a user-specific descriptor takes 20 cycles and a common one 11,
// and one whose operands match the lane's last ones takes a single cycle. This runs while the
// previous descriptor streams, and the result waits here until the stream takes it.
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

  typedef enum logic {
    SetupIdle,
    SetupRun
  } setup_state_e;

  setup_state_e                 state_q;
  logic                         y_ready;
  logic                         free;
  logic                         load;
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
  assign free = (state_q == SetupIdle) || (setup_valid && setup_ready);
  assign load = head_valid && y_ready && free;
  assign head_pop = load;
  assign offset = head.common ? '0 : OffsetW'(y) + OffsetW'(head.n_ci);

  // One lane per level
  for (genvar level = 0; level < NumLevels; level++) begin : g_lane
    cal_level_setup #(
        .Level(level)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (load),
        .n_cce      (head.n_cce),
        .m          (head.m[level]),
        .m_max      (head.m_max[level]),
        .common     (head.common),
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
      if (load) begin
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
    if (load) begin
      setup_cand.set_end  <= 1'b0;
      setup_cand.tag      <= head.tag;
      setup_cand.carrier  <= head.carrier;
      setup_cand.set      <= head.set;
      setup_cand.common   <= head.common;
      setup_cand.occasion <= head.occasion;
      setup_cand.level    <= '0;
      setup_cand.start    <= '0;
      setup_cand.vids     <= head.vids;
      setup_set_last      <= head.set_last;
      setup_n_cce         <= head.n_cce;
      setup_levels        <= lane_active;
      cell_q              <= head.cell_index;
    end
  end

  // One level-empty pulse per empty level, sent while the lanes run
  assign level_empty_valid = (state_q == SetupRun) && (empty_q != '0);
  assign level_empty_cell = cell_q;

  assign setup_valid = (state_q == SetupRun) && !lanes_busy && (empty_q == '0);
  assign idle = (state_q == SetupIdle);

`ifndef SYNTHESIS
  // Y is never used while invalid
  assert property (@(posedge clk) disable iff (!rst_n) load && !head.common |-> y_valid);
  assert property (@(posedge clk) disable iff (!rst_n) load && head.common |-> head.n_ci == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   load |-> head.n_cce != '0 && head.n_cce <= NCceW'(256));
  assert property (@(posedge clk) disable iff (!rst_n)
                   load |-> head.coreset < CoresetW'(NumCoresets));
  assert property (@(posedge clk) disable iff (!rst_n)
                   setup_valid && !setup_ready |=> setup_valid && $stable(
      setup_cand
  ));
`endif

endmodule
