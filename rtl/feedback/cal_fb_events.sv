// Event inputs, per-cell and global counters, interrupt causes and cell events of the feedback unit
//
// Every event input from the other units is registered once and counted a cycle later. Pipeline
// events (ticks, results, switches, skips, fallbacks, late plans) already come from flops and are
// counted as they arrive.
module cal_fb_events #(
    parameter  int unsigned NumCells          = 8,
    parameter  int unsigned NumLanes          = 2,
    localparam int unsigned NumIrqCauses      = cal_regs_pkg::NumIrqCauses,
    localparam int unsigned NumCellEvents     = cal_regs_pkg::EventLatePlan + 1,
    localparam int unsigned NumCellCounters   = cal_regs_pkg::NumCellCounters,
    localparam int unsigned NumGlobalCounters = 3,
    localparam int unsigned CellW             = cal_pkg::CellW
) (
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
    input  logic                                                                  tick_error,
    input  logic                                                                  plan,
    input  logic               [            CellW-1:0]                            plan_cell,
    input  logic               [         NumLanes-1:0]                            job,
    input  logic               [         NumLanes-1:0][          CellW-1:0]       job_cell,
    input  logic                                                                  ce,
    input  logic               [            CellW-1:0]                            ce_cell,
    input  logic               [                  2:0]                            ce_count,
    input  logic                                                                  plan_sum_valid,
    input  cal_pkg::plan_sum_t                                                    plan_sum,
    input  logic                                                                  level_empty_valid,
    input  logic               [            CellW-1:0]                            level_empty_cell,
    input  logic                                                                  commit_refused,
    input  logic               [         NumCells-1:0]                            tick_hit,
    input  logic               [         NumCells-1:0]                            found_hit,
    input  logic                                                                  stale,
    input  logic                                                                  bad,
    input  logic               [         NumCells-1:0]                            switch_taken,
    input  logic               [         NumCells-1:0]                            skip_taken,
    input  logic               [         NumCells-1:0]                            fallback_taken,
    input  logic               [         NumCells-1:0]                            late_hit,
    output logic               [         NumCells-1:0][NumCellCounters-1:0][31:0] cell_count,
    output logic               [NumGlobalCounters-1:0][               31:0]       global_count,
    output logic               [     NumIrqCauses-1:0]                            irq_set,
    output logic               [         NumCells-1:0][  NumCellEvents-1:0]       event_set,
    output logic               [         NumCells-1:0]                            last_plan_load,
    output logic               [                 31:0]                            last_plan_word,
    output logic               [                 31:0]                            last_plan_slot,
    output logic                                                                  idle
);

  import cal_pkg::*;
  import cal_regs_pkg::*;
  import cal_fb_pkg::cell_onehot;

  localparam int unsigned AmountW = CandCntW;

  // Counter kinds, in the order of the cell counter block
  localparam int unsigned KindTicks = int'(CntTicks) >> 2;
  localparam int unsigned KindPlannedSlots = int'(CntPlannedSlots) >> 2;
  localparam int unsigned KindKeptCandidates = int'(CntKeptCandidates) >> 2;
  localparam int unsigned KindJobs = int'(CntJobs) >> 2;
  localparam int unsigned KindCeRequests = int'(CntCeRequests) >> 2;
  localparam int unsigned KindDroppedSets = int'(CntDroppedSets) >> 2;
  localparam int unsigned KindCommonOverflows = int'(CntCommonOverflows) >> 2;
  localparam int unsigned KindResultsFound = int'(CntResultsFound) >> 2;
  localparam int unsigned KindSwitches = int'(CntSwitches) >> 2;
  localparam int unsigned KindSkips = int'(CntSkips) >> 2;
  localparam int unsigned KindFallbacks = int'(CntFallbacks) >> 2;
  localparam int unsigned KindLatePlans = int'(CntLatePlans) >> 2;

  localparam int unsigned GlobalTickErrors = (int'(RegTickErrors) - int'(RegTickErrors)) >> 2;
  localparam int unsigned GlobalStaleResults = (int'(RegStaleResults) - int'(RegTickErrors)) >> 2;
  localparam int unsigned GlobalBadResults = (int'(RegBadResults) - int'(RegTickErrors)) >> 2;

  // Event inputs
  logic                              tick_error_q;
  logic [NumCells-1:0]               plan_hit_q;
  logic [NumLanes-1:0][NumCells-1:0] job_hit_q;
  logic [NumCells-1:0]               ce_hit_q;
  logic [         2:0]               ce_count_q;
  logic [NumCells-1:0]               sum_hit_q;
  logic [NumCells-1:0]               kept_count_hit_q;
  logic [NumCells-1:0]               dropped_count_hit_q;
  logic [NumCells-1:0]               overflow_hit_q;
  logic [CandCntW-1:0]               kept_cands_q;
  logic [ CceCntW-1:0]               kept_cces_q;
  logic [    SetW-1:0]               dropped_sets_q;
  logic [   CellW-1:0]               sum_cell_q;
  logic [  FrameW-1:0]               sum_frame_q;
  logic [   SlotW-1:0]               sum_slot_q;
  logic [NumCells-1:0]               level_empty_hit_q;
  logic                              commit_refused_q;
  logic [NumCells-1:0]               switch_q;
  logic [NumCells-1:0]               skip_q;
  logic [NumCells-1:0]               fallback_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_error_q        <= 1'b0;
      plan_hit_q          <= '0;
      job_hit_q           <= '0;
      ce_hit_q            <= '0;
      sum_hit_q           <= '0;
      kept_count_hit_q    <= '0;
      dropped_count_hit_q <= '0;
      overflow_hit_q      <= '0;
      level_empty_hit_q   <= '0;
      commit_refused_q    <= 1'b0;
      switch_q            <= '0;
      skip_q              <= '0;
      fallback_q          <= '0;
    end else begin
      tick_error_q <= tick_error;
      plan_hit_q   <= NumCells'(cell_onehot(plan, plan_cell));
      for (int lane = 0; lane < NumLanes; lane++) begin
        job_hit_q[lane] <= NumCells'(cell_onehot(job[lane], job_cell[lane]));
      end
      ce_hit_q <= NumCells'(cell_onehot(ce, ce_cell));
      // The summary bumps two counter kinds of every cell, 512 count flops in all. Each kind
      // takes its own copy of the hit so that no one select fans out to both.
      sum_hit_q <= NumCells'(cell_onehot(plan_sum_valid, plan_sum.carrier));
      kept_count_hit_q <= NumCells'(cell_onehot(plan_sum_valid, plan_sum.carrier));
      dropped_count_hit_q <= NumCells'(cell_onehot(plan_sum_valid, plan_sum.carrier));
      overflow_hit_q <= NumCells'(cell_onehot(
          plan_sum_valid && plan_sum.common_overflow, plan_sum.cell_index
      ));
      level_empty_hit_q <= NumCells'(cell_onehot(level_empty_valid, level_empty_cell));
      commit_refused_q <= commit_refused;
      switch_q <= switch_taken;
      skip_q <= skip_taken;
      fallback_q <= fallback_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (ce) begin
      ce_count_q <= ce_count;
    end
    if (plan_sum_valid) begin
      kept_cands_q   <= plan_sum.kept_cands;
      kept_cces_q    <= plan_sum.kept_cces;
      dropped_sets_q <= plan_sum.dropped_sets;
      sum_cell_q     <= plan_sum.cell_index;
      sum_frame_q    <= plan_sum.frame;
      sum_slot_q     <= plan_sum.slot;
    end
  end

  // Cell counters
  logic [NumCellCounters-1:0][NumCells-1:0]       bump_hit;
  logic [NumCellCounters-1:0][ AmountW-1:0]       bump_amount;
  logic [NumCellCounters-1:0][NumCells-1:0][31:0] kind_count;

  always_comb begin
    bump_hit                         = '0;
    bump_amount                      = '0;

    bump_hit[KindTicks]              = tick_hit;
    bump_amount[KindTicks]           = AmountW'(1);
    bump_hit[KindPlannedSlots]       = plan_hit_q;
    bump_amount[KindPlannedSlots]    = AmountW'(1);
    bump_hit[KindKeptCandidates]     = kept_count_hit_q;
    bump_amount[KindKeptCandidates]  = AmountW'(kept_cands_q);
    bump_hit[KindJobs]               = job_hit_q[0];
    bump_amount[KindJobs]            = AmountW'(1);
    bump_hit[KindCeRequests]         = ce_hit_q;
    bump_amount[KindCeRequests]      = AmountW'(ce_count_q);
    bump_hit[KindDroppedSets]        = dropped_count_hit_q;
    bump_amount[KindDroppedSets]     = AmountW'(dropped_sets_q);
    bump_hit[KindCommonOverflows]    = overflow_hit_q;
    bump_amount[KindCommonOverflows] = AmountW'(1);
    bump_hit[KindResultsFound]       = found_hit;
    bump_amount[KindResultsFound]    = AmountW'(1);
    bump_hit[KindSwitches]           = switch_q;
    bump_amount[KindSwitches]        = AmountW'(1);
    bump_hit[KindSkips]              = skip_q;
    bump_amount[KindSkips]           = AmountW'(1);
    bump_hit[KindFallbacks]          = fallback_q;
    bump_amount[KindFallbacks]       = AmountW'(1);
    bump_hit[KindLatePlans]          = late_hit;
    bump_amount[KindLatePlans]       = AmountW'(1);
  end

  for (genvar kind = 0; kind < NumCellCounters; kind++) begin : g_kind
    if (kind == KindJobs && NumLanes > 1) begin : g_lanes
      logic [NumLanes-2:0][AmountW-1:0] lane_amount;

      always_comb begin
        for (int lane = 0; lane < NumLanes - 1; lane++) begin
          lane_amount[lane] = AmountW'(1);
        end
      end

      cal_fb_counter #(
          .NumCells(NumCells),
          .NumPorts(NumLanes),
          .AmountW (AmountW)
      ) u_counter (
          .clk        (clk),
          .rst_n      (rst_n),
          .bump_hit   ({job_hit_q[NumLanes-1:1], bump_hit[kind]}),
          .bump_amount({lane_amount, bump_amount[kind]}),
          .count      (kind_count[kind])
      );
    end else begin : g_single
      cal_fb_counter #(
          .NumCells(NumCells),
          .NumPorts(1),
          .AmountW (AmountW)
      ) u_counter (
          .clk        (clk),
          .rst_n      (rst_n),
          .bump_hit   (bump_hit[kind]),
          .bump_amount(bump_amount[kind]),
          .count      (kind_count[kind])
      );
    end

    for (genvar c = 0; c < NumCells; c++) begin : g_transpose
      assign cell_count[c][kind] = kind_count[kind][c];
    end
  end

  // Global counters
  logic [NumGlobalCounters-1:0] global_bump;

  always_comb begin
    global_bump                     = '0;
    global_bump[GlobalTickErrors]   = tick_error_q;
    global_bump[GlobalStaleResults] = stale;
    global_bump[GlobalBadResults]   = bad;
  end

  for (genvar index = 0; index < NumGlobalCounters; index++) begin : g_global
    cal_fb_counter #(
        .NumCells(1),
        .NumPorts(1),
        .AmountW (1)
    ) u_counter (
        .clk        (clk),
        .rst_n      (rst_n),
        .bump_hit   (global_bump[index]),
        .bump_amount(1'b1),
        .count      (global_count[index])
    );
  end

  // Interrupt causes and cell events
  logic [NumCells-1:0] overflow_hit;
  logic [NumCells-1:0] dropped_hit;

  assign overflow_hit = overflow_hit_q;
  assign dropped_hit  = sum_hit_q & {NumCells{dropped_sets_q != '0}};

  always_comb begin
    irq_set                    = '0;
    irq_set[IrqCommitRefused]  = commit_refused_q;
    irq_set[IrqTickError]      = tick_error_q;
    irq_set[IrqCommonOverflow] = |overflow_hit;
    irq_set[IrqLatePlan]       = |late_hit;
    irq_set[IrqBadResult]      = bad;

    for (int c = 0; c < NumCells; c++) begin
      event_set[c]                      = '0;
      event_set[c][EventCommonOverflow] = overflow_hit[c];
      event_set[c][EventSetDropped]     = dropped_hit[c];
      event_set[c][EventLevelEmpty]     = level_empty_hit_q[c];
      event_set[c][EventLatePlan]       = late_hit[c];
    end
  end

  // Last plan of each cell
  assign last_plan_load = sum_hit_q;
  assign last_plan_word = {dropped_sets_q, kept_cces_q, kept_cands_q};
  assign last_plan_slot = {1'b1, sum_cell_q, 2'b00, sum_frame_q, 9'b0, sum_slot_q};

  assign idle = !tick_error_q && !(|plan_hit_q) && !(|job_hit_q) && !(|ce_hit_q) && !(|sum_hit_q)
      && !(|overflow_hit_q) && !(|level_empty_hit_q) && !commit_refused_q && !(|switch_q)
      && !(|skip_q) && !(|fallback_q);

`ifndef SYNTHESIS
  // Checkers sample rst_n in delayed terms, which are not flops of the design
  /* verilator lint_off SYNCASYNCNET */

  // Summaries only name cells of the build, and a CE beat carries one to four requests
  logic [NumCells-1:0] carrier_known;
  logic [NumCells-1:0] sum_cell_known;

  assign carrier_known  = NumCells'(cell_onehot(1'b1, plan_sum.carrier));
  assign sum_cell_known = NumCells'(cell_onehot(1'b1, plan_sum.cell_index));

  assert property (@(posedge clk) disable iff (!rst_n)
                   plan_sum_valid |-> (|carrier_known) && (|sum_cell_known));
  assert property (@(posedge clk) disable iff (!rst_n) ce |-> ce_count inside {[3'd1 : 3'd4]});

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
