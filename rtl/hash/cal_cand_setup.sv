// Descriptor set-up: the constants of all five levels, one descriptor a cycle
//
// We capture the head of the queue with the remainders Y mod K kept for its tag and CORESET once
// they are valid. Each level lane adds n_ci, folds the sum below K with three conditional
// subtractions and divides K by Mmax one bit of K a stage. A stage moves on whenever a later
// one is free, so gaps close up while the stream is busy. The port checks tell the port register
// which descriptors have no items, and make the level-empty pulse.
module cal_cand_setup #(
    parameter type desc_t = cal_pkg::desc_t,
    parameter type cand_t = cal_pkg::cand_t
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                desc_taken,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the shape fields and the cell are read at the port
    input  desc_t                                               desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                desc_has_items,
    input  logic                                                head_valid,
    output logic                                                head_pop,
    input  desc_t                                               head,
    input  cal_hash_pkg::y_mod_table_t                          y_mod,
    input  cal_hash_pkg::y_flags_t                              y_value_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read by the checks only
    input  cal_hash_pkg::y_n_cce_t                              y_n_cce,
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int unsigned Steps = SetupSteps;

  // Port checks
  logic [NumLevels-1:0] port_active;
  logic [NumLevels-1:0] port_empty;
  logic                 empty_pulse_q;
  logic [    CellW-1:0] empty_cell_q;

  for (genvar level = 0; level < NumLevels; level++) begin : g_port
    logic positions;

    assign positions = (desc.n_cce >> level) != '0;
    assign port_active[level] = (desc.m[level] != '0) && positions;
    assign port_empty[level] = (desc.m[level] != '0) && !positions;
  end

  assign desc_has_items = desc.set_last || (port_active != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_pulse_q <= 1'b0;
    end else begin
      empty_pulse_q <= desc_taken && (port_empty != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (desc_taken) begin
      empty_cell_q <= desc.cell_index;
    end
  end

  assign level_empty_valid = empty_pulse_q;
  assign level_empty_cell  = empty_cell_q;

  // Head of the queue
  y_mod_t             y;
  logic               y_valid;
  logic               y_ready;
  logic   [NCceW-1:0] y_n;

  always_comb begin
    y = '0;
    y_valid = 1'b0;
    y_n = '0;
    for (int coreset = 0; coreset < NumCoresets; coreset++) begin
      if (head.coreset == CoresetW'(coreset)) begin
        y = y_mod[head.tag][coreset];
        y_valid = y_value_valid[head.tag][coreset];
        y_n = y_n_cce[head.tag][coreset];
      end
    end
  end

  assign y_ready = head.common || y_valid;

  // Stage moves. A stage takes the descriptor of the stage before it whenever some stage at or
  // after it is empty or the stream takes the last one, so gaps close up while the stream is
  // busy. A stage loads only when the one before it holds a descriptor, so the subtractors of
  // idle stages see no new operands.
  localparam int unsigned Stages = Steps + 2;

  logic              cap_valid_q;
  logic [   Steps:0] info_valid_q;
  logic [Stages-1:0] stage_valid;
  logic [Stages-1:0] stage_free;
  logic              capture;
  logic              prep_load;
  logic [ Steps-1:0] step_load;

  assign stage_valid = {info_valid_q, cap_valid_q};

  // One reduction per stage, not a chain through the stages, to keep the enables shallow
  for (genvar i = 0; i < Stages; i++) begin : g_free
    assign stage_free[i] = setup_ready || !(&stage_valid[Stages-1:i]);
  end

  assign capture   = stage_free[0] && head_valid && y_ready;
  assign head_pop  = capture;
  assign prep_load = stage_free[1] && cap_valid_q;

  for (genvar s = 0; s < Steps; s++) begin : g_load
    assign step_load[s] = stage_free[s+2] && info_valid_q[s];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid_q  <= 1'b0;
      info_valid_q <= '0;
    end else begin
      if (stage_free[0]) begin
        cap_valid_q <= head_valid && y_ready;
      end
      if (stage_free[1]) begin
        info_valid_q[0] <= cap_valid_q;
      end
      for (int s = 0; s < Steps; s++) begin
        if (stage_free[s+2]) begin
          info_valid_q[s+1] <= info_valid_q[s];
        end
      end
    end
  end

  // Capture
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t  cap_q;  // the CORESET and cell are read only at the head and the port
  /* verilator lint_on UNUSEDSIGNAL */
  y_mod_t cap_y_q;

  always_ff @(posedge clk) begin
    if (capture) begin
      cap_q   <= head;
      cap_y_q <= head.common ? '0 : y;
    end
  end

  // Level shapes
  setup_info_t prep_info;

  always_comb begin
    prep_info.tag = cap_q.tag;
    prep_info.carrier = cap_q.carrier;
    prep_info.set = cap_q.set;
    prep_info.common = cap_q.common;
    prep_info.occasion = cap_q.occasion;
    prep_info.vids = cap_q.vids;
    prep_info.set_last = cap_q.set_last;
    prep_info.n_cce = cap_q.n_cce;
    prep_info.m_max = cap_q.m_max;
    for (int level = 0; level < NumLevels; level++) begin
      prep_info.active[level] = (cap_q.m[level] != '0) && ((cap_q.n_cce >> level) != '0);
      prep_info.last_m[level] = cap_q.m[level] - 1'b1;
    end
  end

  setup_info_t [Steps:0] info_q;

  always_ff @(posedge clk) begin
    if (prep_load) begin
      info_q[0] <= prep_info;
    end
  end

  for (genvar s = 0; s < Steps; s++) begin : g_step
    always_ff @(posedge clk) begin
      if (step_load[s]) begin
        info_q[s+1] <= info_q[s];
      end
    end
  end

  // Level lanes
  logic [Steps:0][NumLevels-1:0][MW-1:0] stage_m_max;
  logic [Steps:0][    NCceW-1:0]         stage_n_cce;

  for (genvar s = 0; s <= Steps; s++) begin : g_fields
    assign stage_m_max[s] = info_q[s].m_max;
    assign stage_n_cce[s] = info_q[s].n_cce;
  end

  for (genvar level = 0; level < NumLevels; level++) begin : g_lane
    logic [Steps:0][MW-1:0] lane_m_max;

    for (genvar s = 0; s <= Steps; s++) begin : g_m_max
      assign lane_m_max[s] = stage_m_max[s][level];
    end

    cal_level_setup #(
        .Level(level)
    ) u_lane (
        .clk        (clk),
        .prep_load  (prep_load),
        .load       (step_load),
        .kept_mod   (cap_y_q[level][NCceW-level-2:0]),
        .n_ci       (cap_q.n_ci),
        .n_cce      (stage_n_cce),
        .m_max      (lane_m_max),
        .last_m     (info_q[Steps].last_m[level]),
        .level_const(setup_const[level])
    );
  end

  // Result of the last stage
  always_comb begin
    setup_cand = '0;
    setup_cand.tag = info_q[Steps].tag;
    setup_cand.carrier = info_q[Steps].carrier;
    setup_cand.set = info_q[Steps].set;
    setup_cand.common = info_q[Steps].common;
    setup_cand.occasion = info_q[Steps].occasion;
    setup_cand.vids = info_q[Steps].vids;
  end

  assign setup_valid = info_valid_q[Steps];
  assign setup_set_last = info_q[Steps].set_last;
  assign setup_n_cce = info_q[Steps].n_cce;
  assign setup_levels = info_q[Steps].active;
  assign idle = !cap_valid_q && (info_valid_q == '0) && !empty_pulse_q;

`ifndef SYNTHESIS
  // Y is never used while invalid
  assert property (@(posedge clk) disable iff (!rst_n) capture && !head.common |-> y_valid);
  assert property (@(posedge clk) disable iff (!rst_n) capture && head.common |-> head.n_ci == '0);

  // The remainders were worked out with the descriptor's own N
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture && !head.common |-> head.n_cce == y_n);
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture |-> head.n_cce != '0 && head.n_cce <= NCceW'(256));
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture |-> head.coreset < CoresetW'(NumCoresets));
  assert property (@(posedge clk) disable iff (!rst_n)
                   prep_load |-> prep_info.set_last || prep_info.active != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   setup_valid && !setup_ready |=> setup_valid && $stable(
      setup_cand
  ) && $stable(
      setup_const
  ));

  // Every active level leaves with offset_mod < K and its floor step below L * Mmax
  for (genvar level = 0; level < NumLevels; level++) begin : g_check
    logic [NCceW-1:0] k;
    logic [  SpanW:0] span;

    assign k = info_q[Steps].n_cce >> level;
    assign span = (SpanW + 1)'(info_q[Steps].m_max[level]) << level;

    assert property (@(posedge clk) disable iff (!rst_n)
                     setup_valid && setup_levels[level] |->
                     info_q[Steps].last_m[level] < info_q[Steps].m_max[level]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     setup_valid && setup_levels[level] |-> setup_const[level].offset_mod < k);
    assert property (@(posedge clk) disable iff (!rst_n)
                     setup_valid && setup_levels[level] |->
                     (SpanW + 1)'(setup_const[level].remainder) < span);
  end

  // Test plan cover points
  logic [NumLevels-1:0] wrapped;

  for (genvar level = 0; level < NumLevels; level++) begin : g_wrapped
    assign wrapped[level] = prep_info.active[level]
        && (NCceW'(cap_q.m[level]) > (cap_q.n_cce >> level));
  end

  cov_wrapped_level :
  cover property (@(posedge clk) disable iff (!rst_n) prep_load && (wrapped != '0));
  cov_level_empty :
  cover property (@(posedge clk) disable iff (!rst_n) level_empty_valid);
`endif

endmodule
