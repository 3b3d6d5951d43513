// Candidate stream: one start CCE a cycle, in level and m order
//
// The stream holds the constants of one descriptor and walks its levels in ascending order,
// m ascending. The floor term advances as a running quotient and remainder, and the start
// is reduced mod K in two registered compare-subtract steps, each select taken from the
// borrow registered by the step before. A credit count keeps the output queue from
// overflowing, so the pipeline itself never stalls.
module cal_cand_stream #(
    parameter type cand_t = cal_pkg::cand_t
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                setup_valid,
    output logic                                                setup_ready,
    input  cand_t                                               setup_cand,
    input  logic                                                setup_set_last,
    input  logic                       [    cal_pkg::NCceW-1:0] setup_n_cce,
    input  logic                       [cal_pkg::NumLevels-1:0] setup_levels,
    input  cal_hash_pkg::level_const_t [cal_pkg::NumLevels-1:0] setup_const,
    output logic                                                cand_valid,
    input  logic                                                cand_ready,
    output cand_t                                               cand,
    output logic                                                idle
);

  import cal_pkg::*;
  import cal_hash_pkg::*;

  // Two pipeline registers and the queue write, so four credits keep one candidate a cycle
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OccupancyW = $clog2(OutDepth + 1);

  typedef enum logic [1:0] {
    StreamIdle,
    StreamLevels,
    StreamEnd
  } stream_state_e;

  stream_state_e                  state_q;
  cand_t                          bank_cand_q;
  logic                           bank_set_last_q;
  logic          [     NCceW-1:0] bank_n_cce_q;
  level_const_t  [ NumLevels-1:0] bank_const_q;
  logic          [    LevelW-1:0] level_q;
  logic          [ NumLevels-1:0] levels_left_q;
  logic          [        MW-1:0] m_index_q;
  logic                           last_m_q;
  logic          [OccupancyW-1:0] occupancy_q;

  // Running floor term
  logic          [     SpanW-1:0] step_sum_q;
  logic          [     SpanW-1:0] step_diff_q;
  logic                           step_below_q;
  logic          [     CandW-1:0] floor_base_q;

  level_const_t                   level_const;
  logic          [     SpanW-1:0] step_remainder;
  logic          [ SpanDiffW-1:0] step_diff;
  logic                           carry;
  logic                           can_issue;
  logic                           last_level;
  logic                           issue_cand;
  logic                           issue_end;
  logic                           issue;
  logic                           finishing;
  logic                           take;
  logic          [ NumLevels-1:0] first_level;
  logic          [ NumLevels-1:0] next_level;
  logic                           pop;

  always_comb begin
    level_const = '0;
    for (int level = 0; level < NumLevels; level++) begin
      if (level_q == LevelW'(level)) begin
        level_const = bank_const_q[level];
      end
    end
  end

  assign step_remainder = step_below_q ? step_sum_q : step_diff_q;
  assign carry = !step_below_q;
  assign step_diff = {1'b0, step_remainder} + level_const.remainder_minus_span;

  // Issue control
  assign can_issue = (occupancy_q < OccupancyW'(OutDepth));
  assign last_level = (levels_left_q == '0);
  assign issue_cand = (state_q == StreamLevels) && can_issue;
  assign issue_end = (state_q == StreamEnd) && can_issue;
  assign issue = issue_cand || issue_end;
  assign finishing = issue_end || (issue_cand && last_m_q && last_level && !bank_set_last_q);
  assign setup_ready = (state_q == StreamIdle) || finishing;
  assign take = setup_valid && setup_ready;
  assign first_level = lowest_level(setup_levels);
  assign next_level = lowest_level(levels_left_q);

  // The last-m flag is worked out a candidate ahead, because the set-up launch hangs on it
  // through setup_ready
  logic [MW-1:0] first_last_m;
  logic [MW-1:0] next_last_m;

  always_comb begin
    first_last_m = '0;
    next_last_m  = '0;
    for (int level = 0; level < NumLevels; level++) begin
      if (first_level[level]) begin
        first_last_m = setup_const[level].last_m;
      end
      if (next_level[level]) begin
        next_last_m = bank_const_q[level].last_m;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= StreamIdle;
      level_q       <= '0;
      levels_left_q <= '0;
      m_index_q     <= '0;
      last_m_q      <= 1'b0;
    end else if (take) begin
      state_q       <= (setup_levels != '0) ? StreamLevels : StreamEnd;
      level_q       <= level_index(first_level);
      levels_left_q <= setup_levels & ~first_level;
      m_index_q     <= '0;
      last_m_q      <= (first_last_m == '0);
    end else if (issue_cand) begin
      if (!last_m_q) begin
        m_index_q <= m_index_q + 1'b1;
        last_m_q  <= (m_index_q + 1'b1 == level_const.last_m);
      end else if (!last_level) begin
        level_q       <= level_index(next_level);
        levels_left_q <= levels_left_q & ~next_level;
        m_index_q     <= '0;
        last_m_q      <= (next_last_m == '0);
      end else begin
        state_q <= bank_set_last_q ? StreamEnd : StreamIdle;
      end
    end else if (issue_end) begin
      state_q <= StreamIdle;
    end
  end

  // Descriptor bank
  always_ff @(posedge clk) begin
    if (take) begin
      bank_cand_q     <= setup_cand;
      bank_set_last_q <= setup_set_last;
      bank_n_cce_q    <= setup_n_cce;
      bank_const_q    <= setup_const;
    end
  end

  // Floor term, F(m+1) = F(m) + q0 + carry with carry from R + r0 >= L * Mmax
  always_ff @(posedge clk) begin
    if (take || (issue_cand && last_m_q)) begin
      step_sum_q   <= '0;
      step_below_q <= 1'b1;
      floor_base_q <= '0;
    end else if (issue_cand) begin
      step_sum_q   <= step_remainder + level_const.remainder;
      step_diff_q  <= step_diff[SpanW-1:0];
      step_below_q <= step_diff[SpanDiffW-1];
      floor_base_q <= floor_base_q + CandW'(level_const.quotient) + CandW'(carry);
    end
  end

  // Stage 0: F and F - K
  logic              p0_valid_q;
  cand_t             p0_cand_q;
  logic  [NCceW-1:0] p0_n_cce_q;
  logic  [CandW-1:0] p0_floor_q;
  logic  [CandW-1:0] p0_floor_minus_k_q;
  logic  [NCceW-1:0] p0_offset_mod_q;
  logic  [CandW-1:0] p0_offset_mod_minus_k_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid_q <= 1'b0;
    end else begin
      p0_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      p0_cand_q         <= bank_cand_q;
      p0_cand_q.set_end <= issue_end;
      p0_cand_q.level   <= issue_end ? '0 : level_q;
      if (issue_end) begin
        p0_cand_q.vids <= '0;
      end
      p0_n_cce_q <= bank_n_cce_q;
    end
    if (issue_cand) begin
      p0_floor_q              <= floor_base_q + CandW'(carry);
      p0_floor_minus_k_q      <= floor_base_q + level_const.minus_k + CandW'(carry);
      p0_offset_mod_q         <= level_const.offset_mod;
      p0_offset_mod_minus_k_q <= level_const.offset_mod_minus_k;
    end
  end

  // Stage 1: F mod K + (Y + n_ci) mod K, and the same less K
  logic              p1_valid_q;
  cand_t             p1_cand_q;
  logic  [NCceW-1:0] p1_n_cce_q;
  logic  [ CceW-1:0] p1_sum_q;
  logic  [ CceW-1:0] p1_sum_minus_k_q;
  logic              p1_below_q;
  logic  [CandW-1:0] sum_minus_k;
  logic  [CandW-1:0] floor_mod;

  assign floor_mod   = p0_floor_minus_k_q[CandW-1] ? p0_floor_q : p0_floor_minus_k_q;
  assign sum_minus_k = floor_mod + p0_offset_mod_minus_k_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= p0_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_valid_q) begin
      p1_cand_q  <= p0_cand_q;
      p1_n_cce_q <= p0_n_cce_q;
    end
    if (p0_valid_q && !p0_cand_q.set_end) begin
      p1_sum_q         <= CceW'(floor_mod + CandW'(p0_offset_mod_q));
      p1_sum_minus_k_q <= sum_minus_k[CceW-1:0];
      p1_below_q       <= sum_minus_k[CandW-1];
    end
  end

  // Stage 2: pick the reduced sum and scale by L on the way into the output queue
  logic  [CceW-1:0] start_index;
  cand_t            push_cand;
  logic             push_ready;
  logic             out_empty;

  assign start_index = p1_below_q ? p1_sum_q : p1_sum_minus_k_q;

  always_comb begin
    push_cand = p1_cand_q;
    push_cand.start = p1_cand_q.set_end ? '0 : start_index << p1_cand_q.level;
  end

  cal_fifo #(
      .data_t(cand_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p1_valid_q),
      .in_ready (push_ready),
      .in_data  (push_cand),
      .out_valid(cand_valid),
      .out_ready(cand_ready),
      .out_data (cand),
      .empty    (out_empty)
  );

  // Credits
  assign pop = cand_valid && cand_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else if (issue && !pop) begin
      occupancy_q <= occupancy_q + 1'b1;
    end else if (pop && !issue) begin
      occupancy_q <= occupancy_q - 1'b1;
    end
  end

  assign idle = (state_q == StreamIdle) && (occupancy_q == '0);

`ifndef SYNTHESIS
  logic [  CceW:0] push_span;
  logic [CceW-1:0] push_level_mask;

  assign push_span = {1'b0, push_cand.start} + (CceW + 1)'(level_size(push_cand.level));
  assign push_level_mask = CceW'(level_size(push_cand.level)) - 1'b1;

  assert property (@(posedge clk) disable iff (!rst_n) take |-> setup_levels != '0 || setup_set_last);
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_q <= OccupancyW'(OutDepth));
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_q == '0 |-> out_empty);
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid_q |-> push_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
                   p1_valid_q && !push_cand.set_end |-> push_span <= (CceW + 1)'(p1_n_cce_q));
  assert property (@(posedge clk) disable iff (!rst_n)
                   p1_valid_q && !push_cand.set_end |->
                   (push_cand.start & push_level_mask) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   p1_valid_q && push_cand.set_end |->
                   push_cand.level == '0 && push_cand.start == '0 && push_cand.vids == '0);
  assert property (@(posedge clk) disable iff (!rst_n) issue_cand |-> level_const.last_m < MW'(8));
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == StreamLevels |-> last_m_q == (m_index_q == level_const.last_m));
`endif

endmodule
