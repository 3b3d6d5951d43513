// Age watch of ticks and plans in flight, and the deadline check at each plan's completion
//
// Stamps wrap every 2^16 cycles, so a plan that waits longer would look young at completion. We
// follow every accepted tick to its decision, and every plan on to its completion, and mark each
// once it is 2^15 cycles old (class 0) and once it is 2^16 cycles old (class 1). The deadline check
// combines these marks with the 16-bit wait, so lateness is exact for any wait.
module cal_fb_age #(
    parameter int unsigned NumCells = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [  cal_pkg::StampW-1:0] now,
    input  logic [  cal_pkg::StampW-1:0] deadline,
    input  logic                         tick,
    input  logic                         decided,
    input  logic                         decided_plan,
    input  logic                         plan_done,
    input  logic [cal_pkg::PlanSeqW-1:0] plan_seq,
    input  logic [   cal_pkg::CellW-1:0] plan_cell,
    input  logic [  cal_pkg::StampW-1:0] plan_arrival,
    input  logic [  cal_pkg::StampW-1:0] plan_finish,
    output logic [         NumCells-1:0] late_hit,
    output logic                         idle
);

  import cal_pkg::*;
  import cal_fb_pkg::cell_onehot;

  // Marks of a class form a prefix in age order, so one watcher per class only looks at the oldest
  // entry it has not passed. Marks wait 16 cycles past each boundary, so that none lands after a
  // completion that is still on its way from the emitter.
  //
  // The watchers take the stamp at each push and every 2048 cycles after that, and the unit wakes
  // for them only then. A mark can therefore come up to 2048 cycles late, which the windows of
  // 2^14 cycles and more easily absorb.
  localparam int unsigned WaitDepth = 2 * TickQueueDepth;
  localparam int unsigned WaitIdxW = $clog2(WaitDepth);
  localparam int unsigned PlanDepth = 2 ** PlanSeqW;
  localparam int unsigned NumClasses = 2;

  typedef struct packed {
    logic [StampW-1:0]     stamp;
    logic [NumClasses-1:0] old;
  } aged_t;

  aged_t [ WaitDepth-1:0]               wait_q;
  logic  [  WaitIdxW-1:0]               wait_head;
  logic  [    WaitIdxW:0]               wait_count;
  aged_t [ PlanDepth-1:0]               plan_q;
  logic  [ PlanDepth-1:0]               plan_complete;
  logic  [  PlanSeqW-1:0]               plan_head;
  logic  [    PlanSeqW:0]               plan_count;
  logic                                 wait_push;
  logic                                 wait_pop;
  logic                                 plan_push;
  logic                                 plan_pop;
  logic                                 moved;
  logic  [NumClasses-1:0][  WaitIdxW:0] wait_pass;
  logic  [NumClasses-1:0][  PlanSeqW:0] plan_pass;
  logic  [NumClasses-1:0]               target_valid_q;
  logic  [NumClasses-1:0]               target_in_plan_q;
  logic  [NumClasses-1:0][WaitIdxW-1:0] target_index_q;
  aged_t [NumClasses-1:0]               target_q;
  logic  [NumClasses-1:0]               target_complete_q;
  logic  [NumClasses-1:0]               target_fresh_q;
  logic  [NumClasses-1:0][  StampW-1:0] target_age;
  logic  [NumClasses-1:0]               target_due;
  logic  [NumClasses-1:0]               can_advance;
  logic  [NumClasses-1:0]               advance;
  logic  [NumClasses-1:0]               mark;
  logic                                 watch_any;
  logic                                 watch_strobe;
  logic                                 watch_seen;
  logic  [    StampW-1:0]               watch_now;

  assign wait_push = tick;
  assign wait_pop = decided;
  assign plan_push = decided_plan;
  assign plan_pop = (plan_count != '0) && plan_complete[plan_head];
  assign moved = wait_push || wait_pop || plan_pop;
  assign watch_any = (wait_count != '0) || (plan_count != '0);
  assign watch_strobe = watch_any && (now[11] != watch_seen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_seen <= 1'b0;
    end else if (watch_strobe || wait_push) begin
      watch_seen <= now[11];
    end
  end

  always_ff @(posedge clk) begin
    if (watch_strobe || wait_push) begin
      watch_now <= now;
    end
  end

  // Each watcher registers its target and acts on it a cycle later. A target that an entry
  // movement or the watcher's own step may have changed is taken again before it is acted on.
  for (genvar k = 0; k < NumClasses; k++) begin : g_watch
    logic                in_plan;
    logic                in_wait;
    logic [PlanSeqW-1:0] plan_index;
    logic [WaitIdxW-1:0] wait_index;
    logic [  PlanSeqW:0] plan_pass_next;
    logic [  WaitIdxW:0] wait_pass_next;

    assign in_plan = (plan_pass[k] < plan_count);
    assign in_wait = (wait_pass[k] < wait_count);

    always_comb begin
      plan_pass_next = plan_pass[k];
      wait_pass_next = wait_pass[k];
      if (advance[k]) begin
        if (target_in_plan_q[k]) begin
          plan_pass_next = plan_pass[k] + 1'b1;
        end else begin
          wait_pass_next = wait_pass[k] + 1'b1;
        end
      end else begin
        // A marked tick that leaves with a plan stays passed, at the new end of the plans
        if (wait_pop && wait_pass[k] != '0) begin
          wait_pass_next = wait_pass[k] - 1'b1;
        end
        if (wait_pop && wait_pass[k] != '0 && plan_push) begin
          plan_pass_next = plan_pass[k] + 1'b1 - (PlanSeqW + 1)'(plan_pop);
        end else if (plan_pop && plan_pass[k] != '0) begin
          plan_pass_next = plan_pass[k] - 1'b1;
        end
      end
    end

    // The target's place in each list is kept in flops, so the target mux has a flop select
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_pass[k]      <= '0;
        plan_pass[k]      <= '0;
        wait_index        <= '0;
        plan_index        <= '0;
        target_valid_q[k] <= 1'b0;
        target_fresh_q[k] <= 1'b0;
      end else begin
        wait_pass[k]      <= wait_pass_next;
        plan_pass[k]      <= plan_pass_next;
        wait_index        <= wait_head + WaitIdxW'(wait_pop) + wait_pass_next[WaitIdxW-1:0];
        plan_index        <= plan_head + PlanSeqW'(plan_pop) + plan_pass_next[PlanSeqW-1:0];
        target_valid_q[k] <= in_plan || in_wait;
        target_fresh_q[k] <= !moved && !advance[k];
      end
    end

    always_ff @(posedge clk) begin
      target_in_plan_q[k]  <= in_plan;
      target_index_q[k]    <= in_plan ? WaitIdxW'(plan_index) : wait_index;
      target_q[k]          <= in_plan ? plan_q[plan_index] : wait_q[wait_index];
      target_complete_q[k] <= in_plan && plan_complete[plan_index];
    end

    assign target_age[k] = watch_now - target_q[k].stamp;

    if (k == 0) begin : g_class0
      assign target_due[k] = target_age[k][15] && (target_age[k][14:4] != '0);
    end else begin : g_class1
      assign target_due[k] = target_q[k].old[0] && (target_age[k][15:14] == 2'b00)
          && (target_age[k][13:4] != '0);
    end

    assign can_advance[k] = target_valid_q[k] && (target_complete_q[k] || target_due[k]);
    // A watcher also pauses while an entry moves, which keeps its counts simple
    assign advance[k] = can_advance[k] && target_fresh_q[k] && !moved;
    assign mark[k] = advance[k] && !target_complete_q[k];

`ifndef SYNTHESIS
    /* verilator lint_off SYNCASYNCNET */
    assert property (@(posedge clk) disable iff (!rst_n)
                     wait_index == WaitIdxW'(wait_head + wait_pass[k][WaitIdxW-1:0])
                     && plan_index == PlanSeqW'(plan_head + plan_pass[k][PlanSeqW-1:0]));
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_head     <= '0;
      wait_count    <= '0;
      plan_head     <= '0;
      plan_count    <= '0;
      plan_complete <= '0;
    end else begin
      wait_head  <= wait_head + WaitIdxW'(wait_pop);
      wait_count <= wait_count + (WaitIdxW + 1)'(wait_push) - (WaitIdxW + 1)'(wait_pop);
      plan_head  <= plan_head + PlanSeqW'(plan_pop);
      plan_count <= plan_count + (PlanSeqW + 1)'(plan_push) - (PlanSeqW + 1)'(plan_pop);
      if (plan_push) begin
        plan_complete[plan_head+plan_count[PlanSeqW-1:0]] <= 1'b0;
      end
      if (plan_done) begin
        plan_complete[plan_seq] <= 1'b1;
      end
    end
  end

  // The stamp is taken in the acceptance cycle, one after the port cycle, within the margins
  always_ff @(posedge clk) begin
    if (wait_push) begin
      wait_q[wait_head+wait_count[WaitIdxW-1:0]] <= '{stamp: now, old: '0};
    end
    if (plan_push) begin
      plan_q[plan_head+plan_count[PlanSeqW-1:0]] <= wait_q[wait_head];
    end
    for (int k = 0; k < NumClasses; k++) begin
      if (mark[k] && target_in_plan_q[k]) begin
        plan_q[target_index_q[k][PlanSeqW-1:0]].old[k] <= 1'b1;
      end
      if (mark[k] && !target_in_plan_q[k]) begin
        wait_q[target_index_q[k]].old[k] <= 1'b1;
      end
    end
  end

  // Deadline check at completion
  //
  // The emitter stamps a completion one cycle after the handshake of the last beat, so the wait is
  // finish - arrival - 1, which is finish + ~arrival. The age classes say how often it wrapped.
  logic                  done_q;
  logic [     CellW-1:0] done_cell_q;
  logic [NumClasses-1:0] done_old_q;
  logic [    StampW-1:0] elapsed_q;
  logic                  late;

  assign late = done_old_q[1] || (done_old_q[0] && elapsed_q[15:14] == 2'b00)
      || (elapsed_q > deadline);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= 1'b0;
      late_hit <= '0;
    end else begin
      done_q   <= plan_done;
      late_hit <= NumCells'(cell_onehot(done_q && late, done_cell_q));
    end
  end

  always_ff @(posedge clk) begin
    if (plan_done) begin
      done_cell_q <= plan_cell;
      done_old_q  <= plan_q[plan_seq].old;
      elapsed_q   <= plan_finish + ~plan_arrival;
    end
  end

  assign idle = !done_q && !(|late_hit) && !watch_strobe && !(|can_advance) && (&target_fresh_q);

`ifndef SYNTHESIS
  // Checkers sample rst_n in delayed terms, which are not flops of the design
  /* verilator lint_off SYNCASYNCNET */

  // Ticks in flight stay within the queue and the evaluator, and plans within the contexts
  assert property (@(posedge clk) disable iff (!rst_n)
                   wait_count <= (WaitIdxW + 1)'(TickQueueDepth + 2));
  assert property (@(posedge clk) disable iff (!rst_n) plan_count < (PlanSeqW + 1)'(PlanDepth));
  assert property (@(posedge clk) disable iff (!rst_n) decided |-> wait_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n) decided_plan |-> decided);

  // A completion names a plan in flight that has not completed
  assert property (@(posedge clk) disable iff (!rst_n)
                   plan_done
                   |-> (PlanSeqW + 1)'(PlanSeqW'(plan_seq - plan_head)) < plan_count
                   && !plan_complete[plan_seq]);

  // Watchers never pass the end of their lists
  for (genvar k = 0; k < NumClasses; k++) begin : g_watch_check
    assert property (@(posedge clk) disable iff (!rst_n) plan_pass[k] <= plan_count);
    assert property (@(posedge clk) disable iff (!rst_n) wait_pass[k] <= wait_count);
    assert property (@(posedge clk) disable iff (!rst_n)
                     wait_pass[k] != '0 |-> plan_pass[k] == plan_count);
  end

  cov_late_after_wrap: cover property (@(posedge clk) disable iff (!rst_n)
                                       done_q && done_old_q[1] && !(elapsed_q > deadline));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
