// Budget engine and tracker with models of the store, hash engine and emitter around them
//
// The pair is wired as in cal_top. Every choice of the neighbours comes in on a port, so the proof
// leaves them free and the simulation bench draws them at random. The store answers from a table
// built from the set and CORESET ports, the hash engine sends any candidates that fit the
// descriptor it holds, and the emitter takes entries and frees plan contexts when it likes.
module cal_formal_harness
  import cal_pkg::*;
#(
    parameter cal_cfg_t Cfg = '{
        NumCells: 1,
        NumLanes: 1,
        JobWidth: 64,
        CrossCarrier: 1'b0,
        IdsPerLane: 2048,
        CcesPerOccasion: 16,
        PendingDepth: 16
    },
    parameter int unsigned MaxPlanSets = 3,
    parameter int unsigned MaxSymbols = 2,
    parameter int unsigned MaxNCce = 16,
    parameter bit AllItems = 1'b0,
    parameter int unsigned ItemOccasions = MaxOccasions,
    parameter int unsigned ItemCces = 16,
    parameter int unsigned ItemVids = MaxVariants
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic     [ CandLimitW-1:0]            cand_limit,
    input logic     [    CceCntW-1:0]            cce_limit,
    input logic     [NumCoresets-1:0][NCceW-1:0] coreset_n_cce,
    input set_row_t [    NumSets-1:0]            set_rows,
    input logic                                  plan_go,
    input logic     [    NumSets-1:0]            plan_sets,
    input logic                                  row_go,
    input logic                                  desc_go,
    input logic                                  cand_go,
    input logic                                  cand_done,
    input logic     [     LevelW-1:0]            cand_level,
    input logic     [       CceW-1:0]            cand_start,
    input logic     [MaxVariants-1:0]            cand_vids,
    input logic                                  pend_go,
    input logic                                  free_go,
    input logic     [       OccW-1:0]            watch_occasion,
    input logic     [     LevelW-1:0]            watch_level,
    input logic     [       CceW-1:0]            watch_start,
    input logic     [       VidW-1:0]            watch_vid,
    input logic     [       CceW-1:0]            watch_cce
);

  localparam int unsigned Cces = Cfg.CcesPerOccasion;
  localparam int unsigned NodesPerOccasion = Cces + Cces / 2 + Cces / 4 + Cces / 8 + Cces / 16;
  localparam int unsigned WordsPerOccasion = (NodesPerOccasion + 3) / 4;

  // Configuration seen by the pair
  cell_cfg_t [MaxCells-1:0] cell_cfg;
  set_sum_t [MaxCells-1:0][NumSets-1:0] set_sum;
  logic [NumSets-1:0] enabled;
  logic [NumSets-1:0] common;

  always_comb begin
    cell_cfg = '0;
    cell_cfg[0].configured = 1'b1;
    cell_cfg[0].cand_limit = cand_limit;
    cell_cfg[0].cce_limit = cce_limit;
    set_sum = '0;
    for (int unsigned set = 0; set < NumSets; set++) begin
      set_sum[0][set].enable = set_rows[set].enable;
      set_sum[0][set].common = set_rows[set].common;
      set_sum[0][set].group_mask = set_rows[set].group_mask;
      set_sum[0][set].prio = set_rows[set].prio;
      set_sum[0][set].coreset = set_rows[set].coreset;
      set_sum[0][set].scrambling_class = set_rows[set].scrambling_class;
      enabled[set] = set_rows[set].enable;
      common[set] = set_rows[set].common;
    end
  end

  // Pair under test
  logic plan_valid;
  logic plan_ready;
  plan_req_t plan;
  logic row_req_valid;
  logic row_req_ready;
  row_req_t row_req;
  logic row_rsp_valid;
  row_rsp_t row_rsp;
  logic desc_valid;
  logic desc_ready;
  desc_t desc;
  logic cand_valid;
  logic cand_ready;
  cand_t cand;
  logic plan_start;
  limits_t limits;
  logic undo_valid;
  logic undo_ready;
  undo_t undo;
  logic room;
  logic entry_valid;
  entry_t entry;
  logic set_end_valid;
  set_end_t set_end;
  logic pend_valid;
  logic pend_ready;
  entry_t pend;
  ctx_t [NumContexts-1:0] ctx;
  logic ctx_free_valid;
  logic [TagW-1:0] ctx_free_tag;
  logic plan_sum_valid;
  plan_sum_t plan_sum;
  logic planning_idle;
  logic budget_idle;
  logic tracker_idle;

  cal_tracker #(
      .Cfg(Cfg)
  ) u_tracker (
      .clk          (clk),
      .rst_n        (rst_n),
      .cand_valid   (cand_valid),
      .cand_ready   (cand_ready),
      .cand         (cand),
      .plan_start   (plan_start),
      .limits       (limits),
      .undo_valid   (undo_valid),
      .undo_ready   (undo_ready),
      .undo         (undo),
      .room         (room),
      .entry_valid  (entry_valid),
      .entry        (entry),
      .set_end_valid(set_end_valid),
      .set_end      (set_end),
      .idle         (tracker_idle)
  );

  cal_budget #(
      .Cfg(Cfg)
  ) u_budget (
      .clk           (clk),
      .rst_n         (rst_n),
      .plan_valid    (plan_valid),
      .plan_ready    (plan_ready),
      .plan          (plan),
      .cell_cfg      (cell_cfg),
      .set_sum       (set_sum),
      .row_req_valid (row_req_valid),
      .row_req_ready (row_req_ready),
      .row_req       (row_req),
      .row_rsp_valid (row_rsp_valid),
      .row_rsp       (row_rsp),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc          (desc),
      .plan_start    (plan_start),
      .limits        (limits),
      .undo_valid    (undo_valid),
      .undo_ready    (undo_ready),
      .undo          (undo),
      .room          (room),
      .entry_valid   (entry_valid),
      .entry         (entry),
      .set_end_valid (set_end_valid),
      .set_end       (set_end),
      .pend_valid    (pend_valid),
      .pend_ready    (pend_ready),
      .pend          (pend),
      .ctx           (ctx),
      .ctx_free_valid(ctx_free_valid),
      .ctx_free_tag  (ctx_free_tag),
      .plan_sum_valid(plan_sum_valid),
      .plan_sum      (plan_sum),
      .planning_idle (planning_idle),
      .idle          (budget_idle)
  );

  // Plan source: tags in order, each held until the emitter frees it
  logic [TagW-1:0] next_tag;
  logic [TagW-1:0] free_tag;
  logic [NumContexts-1:0] tag_busy;
  logic [NumSets-1:0] plan_pick;
  logic plan_load;
  logic accept;

  assign plan_pick = plan_sets & enabled;
  assign plan_load = !plan_valid && plan_go && !tag_busy[next_tag] && plan_pick != '0
      && 32'($countones(plan_pick)) <= MaxPlanSets;
  assign accept = plan_valid && plan_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid <= 1'b0;
      next_tag   <= '0;
    end else begin
      if (plan_load) begin
        plan_valid <= 1'b1;
      end else if (plan_ready) begin
        plan_valid <= 1'b0;
      end
      if (accept) begin
        next_tag <= next_tag + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (plan_load) begin
      plan <= '0;
      plan.tag <= next_tag;
      plan.carrier_mask[0] <= plan_pick;
    end
  end

  // Store: rows exactly RowReadLatency cycles after the handshake
  logic [RowReadLatency-1:0] row_pending;
  logic [RowReadLatency-1:0][RowIdxW-1:0] row_index;
  logic [RowIdxW-1:0] rsp_index;
  coreset_row_t rsp_coreset;

  assign row_req_ready = row_go;
  assign row_rsp_valid = row_pending[RowReadLatency-1];
  assign rsp_index = row_index[RowReadLatency-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_pending <= '0;
    end else begin
      row_pending <= {row_pending[RowReadLatency-2:0], row_req_valid && row_req_ready};
    end
  end

  always_ff @(posedge clk) begin
    row_index <= {row_index[RowReadLatency-2:0], row_req.row};
  end

  always_comb begin
    rsp_coreset = '0;
    rsp_coreset.enable = 1'b1;
    if (rsp_index < FirstSetRow) begin
      rsp_coreset.n_cce = coreset_n_cce[rsp_index[CoresetW-1:0]];
      row_rsp = row_rsp_t'(rsp_coreset);
    end else begin
      row_rsp = row_rsp_t'(set_rows[rsp_index-FirstSetRow]);
    end
  end

  // Hash engine: one descriptor at a time, any candidates within it, then the set end
  logic desc_held;
  desc_t desc_hold;
  logic cand_load;
  logic [4:0] cand_size;
  logic [CceW-1:0] cand_first;
  logic [MaxVariants-1:0] cand_pick;
  logic cand_fits;

  assign desc_ready = !desc_held && desc_go;
  assign cand_load = !cand_valid || cand_ready;
  assign cand_size = level_size(cand_level);
  assign cand_first = cand_start & ~CceW'(cand_size - 1'b1) & CceW'(Cces - 1);
  assign cand_pick = cand_vids & desc_hold.vids;
  assign cand_fits = 32'(cand_level) < NumLevels
      && NCceW'(cand_first) + NCceW'(cand_size) <= desc_hold.n_cce && cand_pick != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_held  <= 1'b0;
      cand_valid <= 1'b0;
    end else begin
      if (desc_valid && desc_ready) begin
        desc_held <= 1'b1;
      end else if (cand_load && desc_held && cand_done) begin
        desc_held <= 1'b0;
      end
      if (cand_load) begin
        cand_valid <= desc_held && (cand_done ? desc_hold.set_last : cand_go && cand_fits);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_valid && desc_ready) begin
      desc_hold <= desc;
    end
    if (cand_load) begin
      cand.set_end <= cand_done;
      cand.tag <= desc_hold.tag;
      cand.carrier <= desc_hold.carrier;
      cand.set <= desc_hold.set;
      cand.common <= desc_hold.common;
      cand.occasion <= cand_done ? '0 : desc_hold.occasion;
      cand.level <= cand_done ? '0 : cand_level;
      cand.start <= cand_done ? '0 : cand_first;
      cand.vids <= cand_done ? '0 : cand_pick;
    end
  end

  // Emitter: takes entries, and frees a context some time after its plan end
  logic [2:0] ends_unfreed;
  logic pend_fire;
  logic end_fire;

  assign pend_ready = pend_go;
  assign pend_fire = pend_valid && pend_ready;
  assign end_fire = pend_fire && pend.plan_end;
  assign ctx_free_valid = ends_unfreed != '0 && free_go;
  assign ctx_free_tag = free_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_unfreed <= '0;
      free_tag <= '0;
      tag_busy <= '0;
    end else begin
      ends_unfreed <= ends_unfreed + 3'(end_fire) - 3'(ctx_free_valid);
      if (ctx_free_valid) begin
        free_tag <= free_tag + 1'b1;
      end
      for (int unsigned tag = 0; tag < NumContexts; tag++) begin
        if (accept && plan.tag == TagW'(tag)) begin
          tag_busy[tag] <= 1'b1;
        end else if (ctx_free_valid && free_tag == TagW'(tag)) begin
          tag_busy[tag] <= 1'b0;
        end
      end
    end
  end

  // Plan bookkeeping
  logic [CandLimitW-1:0] plan_cand_limit;
  logic [CceCntW-1:0] plan_cce_limit;
  logic [NumSets-1:0] plan_common;
  logic [NumSets-1:0] plan_user;
  logic [NumSets-1:0] admitted;
  logic common_over;
  logic dropped;
  logic replayed;
  logic any_common_end;
  logic any_user_end;
  logic [SetW-1:0] last_common;
  logic [SetW-1:0] last_prio;
  logic [CandCntW-1:0] kept_cands;
  logic [CceCntW-1:0] kept_cces;
  logic [CandCntW-1:0] trial_cands;
  logic [CceCntW-1:0] trial_cces;
  logic [CandCntW-1:0] rolled_cands;
  logic [CceCntW-1:0] rolled_cces;
  logic [NumContexts-1:0][NumSets-1:0] allowed;

  logic admit;
  logic user_end;
  logic set_kept;
  logic drop_now;
  logic [CandCntW-1:0] total_cands;
  logic [CceCntW-1:0] total_cces;
  logic over_limits;

  assign admit = u_budget.admit;
  assign user_end = set_end_valid && !set_end.common;
  assign set_kept = set_end.common || admit;
  assign drop_now = user_end && !admit && !dropped;
  assign total_cands = kept_cands + rolled_cands + trial_cands;
  assign total_cces = kept_cces + rolled_cces + trial_cces;
  assign over_limits = set_end.cand_total > CandCntW'(plan_cand_limit)
      || set_end.cce_total > plan_cce_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_cand_limit <= '0;
      plan_cce_limit <= '0;
      plan_common <= '0;
      plan_user <= '0;
      admitted <= '0;
      common_over <= 1'b0;
      dropped <= 1'b0;
      replayed <= 1'b0;
      any_common_end <= 1'b0;
      any_user_end <= 1'b0;
      last_common <= '0;
      last_prio <= '0;
      kept_cands <= '0;
      kept_cces <= '0;
      trial_cands <= '0;
      trial_cces <= '0;
      rolled_cands <= '0;
      rolled_cces <= '0;
      allowed <= '0;
    end else begin
      if (accept) begin
        plan_cand_limit <= cand_limit;
        plan_cce_limit <= cce_limit;
        plan_common <= plan.carrier_mask[0] & common;
        plan_user <= plan.carrier_mask[0] & ~common;
        admitted <= '0;
        common_over <= 1'b0;
        dropped <= 1'b0;
        replayed <= 1'b0;
        any_common_end <= 1'b0;
        any_user_end <= 1'b0;
        kept_cands <= '0;
        kept_cces <= '0;
        trial_cands <= '0;
        trial_cces <= '0;
        rolled_cands <= '0;
        rolled_cces <= '0;
        allowed[plan.tag] <= plan.carrier_mask[0] & common;
      end else begin
        if (entry_valid) begin
          trial_cands <= trial_cands + CandCntW'($countones(entry.vids));
          trial_cces  <= trial_cces + CceCntW'($countones(entry.cce_delta));
        end
        if (set_end_valid) begin
          trial_cands <= '0;
          trial_cces  <= '0;
          if (set_kept) begin
            kept_cands <= kept_cands + trial_cands;
            kept_cces  <= kept_cces + trial_cces;
          end else begin
            rolled_cands <= rolled_cands + trial_cands;
            rolled_cces  <= rolled_cces + trial_cces;
          end
        end
        if (set_end_valid && set_end.common) begin
          common_over <= over_limits;
          any_common_end <= 1'b1;
          last_common <= set_end.set;
        end
        if (user_end) begin
          any_user_end <= 1'b1;
          last_prio <= set_rows[set_end.set].prio;
        end
        if (admit) begin
          admitted[set_end.set] <= 1'b1;
          allowed[set_end.tag][set_end.set] <= 1'b1;
        end
        if (drop_now) begin
          dropped <= 1'b1;
        end
        if (u_budget.u_pending.replaying) begin
          replayed <= 1'b1;
        end
      end
    end
  end

  // Tracker state at the start of each set, kept from the start of the set that was dropped
  logic snap_take;
  logic replay_seen;
  logic replay_end;
  logic rollback_open;
  logic rollback_check;
  logic [CandCntW-1:0] snap_cands;
  logic [CceCntW-1:0] snap_cces;

  assign snap_take = plan_start || (set_end_valid && !dropped && !drop_now);
  assign replay_end = replay_seen && !u_budget.u_pending.replaying;
  assign rollback_check = rollback_open && !u_budget.u_pending.replaying && tracker_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_seen <= 1'b0;
      rollback_open <= 1'b0;
      snap_cands <= '0;
      snap_cces <= '0;
    end else begin
      replay_seen <= u_budget.u_pending.replaying;
      if (u_budget.u_pending.replaying) begin
        rollback_open <= 1'b1;
      end else if (rollback_check) begin
        rollback_open <= 1'b0;
      end
      if (snap_take) begin
        snap_cands <= plan_start ? '0 : u_tracker.cand_total;
        snap_cces  <= plan_start ? '0 : u_tracker.cce_total;
      end
    end
  end

  // Per-item checks
  logic quiet;
  logic cand_fire;
  logic undo_fire;

  assign quiet = budget_idle && !pend_valid && !plan_valid;
  assign cand_fire = cand_valid && cand_ready;
  assign undo_fire = undo_valid && undo_ready;

  // Word and bit of a node variant in the tracker's node table
  localparam int unsigned NodeAddrW = $clog2(MaxOccasions * WordsPerOccasion);
  localparam int unsigned NodeBitW = $clog2(4 * MaxVariants);

  function automatic logic [NodeAddrW+NodeBitW-1:0] node_place(
      logic [OccW-1:0] occasion, logic [LevelW-1:0] level, logic [CceW-1:0] start,
      logic [VidW-1:0] vid);
    logic [NodeAddrW-1:0] addr;
    logic [NodeBitW-1:0] position;
    logic [7:0] node;
    node = 8'(start >> level);
    for (int unsigned lower = 0; lower < NumLevels - 1; lower++) begin
      if (lower < 32'(level)) begin
        node += 8'(Cces >> lower);
      end
    end
    addr = NodeAddrW'(32'(occasion) * WordsPerOccasion) + NodeAddrW'(node >> 2);
    position = {node[1:0], vid};
    return {addr, position};
  endfunction

  if (AllItems) begin : g_all
    for (genvar occasion = 0; occasion < ItemOccasions; occasion++) begin : g_occasion
      for (genvar level = 0; level < NumLevels; level++) begin : g_level
        for (
            genvar start = 0; start + (1 << level) <= ItemCces; start += 1 << level
        ) begin : g_start
          for (genvar vid = 0; vid < ItemVids; vid++) begin : g_vid
            localparam logic [NodeAddrW+NodeBitW-1:0] Place = node_place(
                OccW'(occasion), LevelW'(level), CceW'(start), VidW'(vid)
            );
            logic tracker_bit;

            assign tracker_bit = u_tracker.node_valid[Place[NodeAddrW+NodeBitW-1:NodeBitW]]
                && u_tracker.u_nodes.g_flops.memory[Place[NodeAddrW+NodeBitW-1:NodeBitW]]
                [Place[NodeBitW-1:0]];

            cal_formal_node u_node (
                .clk           (clk),
                .rst_n         (rst_n),
                .occasion      (OccW'(occasion)),
                .level         (LevelW'(level)),
                .start         (CceW'(start)),
                .vid           (VidW'(vid)),
                .plan_start    (plan_start),
                .cand_fire     (cand_fire),
                .cand          (cand),
                .entry_valid   (entry_valid),
                .entry         (entry),
                .undo_fire     (undo_fire),
                .undo          (undo),
                .set_end_valid (set_end_valid),
                .set_end       (set_end),
                .set_kept      (set_kept),
                .snap_take     (snap_take),
                .replay_end    (replay_end),
                .rollback_check(rollback_check),
                .tracker_idle  (tracker_idle),
                .quiet         (quiet),
                .pend_fire     (pend_fire),
                .pend          (pend),
                .tracker_bit   (tracker_bit)
            );
          end
        end
      end
      for (genvar cce = 0; cce < ItemCces; cce++) begin : g_cce
        cal_formal_cce u_cce (
            .clk           (clk),
            .rst_n         (rst_n),
            .occasion      (OccW'(occasion)),
            .cce           (CceW'(cce)),
            .plan_start    (plan_start),
            .cand_fire     (cand_fire),
            .cand          (cand),
            .entry_valid   (entry_valid),
            .entry         (entry),
            .undo_fire     (undo_fire),
            .undo          (undo),
            .set_end_valid (set_end_valid),
            .set_end       (set_end),
            .set_kept      (set_kept),
            .snap_take     (snap_take),
            .replay_end    (replay_end),
            .rollback_check(rollback_check),
            .tracker_idle  (tracker_idle),
            .tracker_bit   (u_tracker.bitmap[occasion][0][cce])
        );
      end
    end
  end else begin : g_watch
    logic [NodeAddrW-1:0] watch_addr;
    logic [NodeBitW-1:0] watch_bit;
    logic tracker_bit;

    assign {watch_addr, watch_bit} = node_place(
        watch_occasion, watch_level, watch_start, watch_vid
    );
    assign tracker_bit = u_tracker.node_valid[watch_addr]
        && u_tracker.u_nodes.g_flops.memory[watch_addr][watch_bit];

    cal_formal_node u_node (
        .clk           (clk),
        .rst_n         (rst_n),
        .occasion      (watch_occasion),
        .level         (watch_level),
        .start         (watch_start),
        .vid           (watch_vid),
        .plan_start    (plan_start),
        .cand_fire     (cand_fire),
        .cand          (cand),
        .entry_valid   (entry_valid),
        .entry         (entry),
        .undo_fire     (undo_fire),
        .undo          (undo),
        .set_end_valid (set_end_valid),
        .set_end       (set_end),
        .set_kept      (set_kept),
        .snap_take     (snap_take),
        .replay_end    (replay_end),
        .rollback_check(rollback_check),
        .tracker_idle  (tracker_idle),
        .quiet         (quiet),
        .pend_fire     (pend_fire),
        .pend          (pend),
        .tracker_bit   (tracker_bit)
    );

    cal_formal_cce u_cce (
        .clk           (clk),
        .rst_n         (rst_n),
        .occasion      (watch_occasion),
        .cce           (watch_cce),
        .plan_start    (plan_start),
        .cand_fire     (cand_fire),
        .cand          (cand),
        .entry_valid   (entry_valid),
        .entry         (entry),
        .undo_fire     (undo_fire),
        .undo          (undo),
        .set_end_valid (set_end_valid),
        .set_end       (set_end),
        .set_kept      (set_kept),
        .snap_take     (snap_take),
        .replay_end    (replay_end),
        .rollback_check(rollback_check),
        .tracker_idle  (tracker_idle),
        .tracker_bit   (u_tracker.bitmap[watch_occasion][0][watch_cce[3:0]])
    );
  end

  // Property terms
  logic [NumSets-1:0] plan_dropped;
  logic suffix;
  logic in_order;
  logic admit_within;
  logic totals_exact;
  logic sum_exact;
  logic sum_within;
  logic sum_drops;
  logic pend_allowed;
  logic rollback_totals;
  logic replay_matches_drop;

  always_comb begin
    plan_dropped = plan_user & ~admitted;
    suffix = 1'b1;
    for (int unsigned kept = 0; kept < NumSets; kept++) begin
      for (int unsigned lost = 0; lost < NumSets; lost++) begin
        if (admitted[kept] && plan_dropped[lost]
            && set_rows[kept].prio >= set_rows[lost].prio) begin
          suffix = 1'b0;
        end
      end
    end
  end

  assign in_order = set_end.common
      ? plan_common[set_end.set] && !any_user_end && (!any_common_end || set_end.set > last_common)
      : plan_user[set_end.set] && (!any_user_end || set_rows[set_end.set].prio > last_prio);
  assign admit_within = !common_over && set_end.cand_total <= CandCntW'(plan_cand_limit)
      && set_end.cce_total <= plan_cce_limit;
  assign totals_exact = set_end.cand_total == total_cands && set_end.cce_total == total_cces;
  assign sum_exact = plan_sum.common_overflow == common_over
      && plan_sum.kept_cands == kept_cands && plan_sum.kept_cces == kept_cces;
  assign sum_within = common_over || (plan_sum.kept_cands <= CandCntW'(plan_cand_limit)
      && plan_sum.kept_cces <= plan_cce_limit);
  assign sum_drops = suffix && 32'(plan_sum.dropped_sets) == $countones(plan_dropped);
  assign pend_allowed = pend.plan_end || allowed[pend.tag][pend.set];
  assign rollback_totals = u_tracker.cand_total == snap_cands && u_tracker.cce_total == snap_cces;
  assign replay_matches_drop = replayed == dropped;

  // Enumerated items must cover every candidate and entry
  logic items_cover;

  assign items_cover = !AllItems
      || (!(cand_fire && !cand.set_end) || (32'(cand.occasion) < ItemOccasions
          && 32'(cand.start) + 32'(level_size(
      cand.level
  )) <= ItemCces && 32'(cand.vids) < (1 << ItemVids))) &&
      (!entry_valid || (32'(entry.occasion) < ItemOccasions && 32'(entry.start) + 32'(level_size(
      entry.level
  )) <= ItemCces && 32'(entry.vids) < (1 << ItemVids)));

  // The proof takes each check as an immediate assertion, the simulation as a concurrent one
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p1_admit_within : assert (!admit || admit_within);
      p1_totals_exact : assert (!set_end_valid || totals_exact);
      p1_sum_exact : assert (!plan_sum_valid || sum_exact);
      p1_sum_within : assert (!plan_sum_valid || sum_within);
      p2_in_order : assert (!set_end_valid || in_order);
      p2_no_admit_after_drop : assert (!admit || !dropped);
      p2_sum_drops : assert (!plan_sum_valid || sum_drops);
      p3_rollback_totals : assert (!rollback_check || rollback_totals);
      p3_replay_matches_drop : assert (!plan_sum_valid || replay_matches_drop);
      p4_pend_allowed : assert (!pend_fire || pend_allowed);
      p4_items_cover : assert (items_cover);
    end
  end
`else
  p1_admit_within :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> admit_within);
  p1_totals_exact :
  assert property (@(posedge clk) disable iff (!rst_n) set_end_valid |-> totals_exact);
  p1_sum_exact :
  assert property (@(posedge clk) disable iff (!rst_n) plan_sum_valid |-> sum_exact);
  p1_sum_within :
  assert property (@(posedge clk) disable iff (!rst_n) plan_sum_valid |-> sum_within);
  p2_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) set_end_valid |-> in_order);
  p2_no_admit_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> !dropped);
  p2_sum_drops :
  assert property (@(posedge clk) disable iff (!rst_n) plan_sum_valid |-> sum_drops);
  p3_rollback_totals :
  assert property (@(posedge clk) disable iff (!rst_n) rollback_check |-> rollback_totals);
  p3_replay_matches_drop :
  assert property (@(posedge clk) disable iff (!rst_n) plan_sum_valid |-> replay_matches_drop);
  p4_pend_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) pend_fire |-> pend_allowed);
  p4_items_cover :
  assert property (@(posedge clk) disable iff (!rst_n) items_cover);
`endif

  // Events the bounded proofs should reach, shown by the cover tasks
  logic second_plan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_plan <= 1'b0;
    end else if (rollback_check) begin
      second_plan <= 1'b1;
    end
  end

  c_admit :
  cover property (@(posedge clk) rst_n && admit && set_end.cand_total != '0);
  c_undo :
  cover property (@(posedge clk) rst_n && undo_fire);
  c_replay_end :
  cover property (@(posedge clk) rst_n && replay_end && rolled_cands != '0);
  c_rollback :
  cover property (@(posedge clk) rst_n && rollback_check && rolled_cands != '0);
  c_drop_after_admit :
  cover property (@(posedge clk) rst_n && plan_sum_valid && admitted != '0 && dropped);
  c_common_overflow :
  cover property (@(posedge clk) rst_n && plan_sum_valid && common_over);
  c_second_plan :
  cover property (@(posedge clk) rst_n && second_plan && plan_start);

  // Environment rules, assumed by the proof and checked in simulation
  logic cfg_valid;
  logic cfg_still;

  always_comb begin
    cfg_valid = 32'(cand_limit) + 8 <= Cfg.PendingDepth;
    for (int unsigned coreset = 0; coreset < NumCoresets; coreset++) begin
      cfg_valid &= coreset_n_cce[coreset] != '0 && 32'(coreset_n_cce[coreset]) <= MaxNCce;
    end
    for (int unsigned set = 0; set < NumSets; set++) begin
      if (set_rows[set].enable) begin
        cfg_valid &= 32'(set_rows[set].coreset) < NumCoresets && set_rows[set].symbols != '0
            && 32'($countones(set_rows[set].symbols)) <= MaxSymbols
            && set_rows[set].dci_size0 != '0;
        for (int unsigned level = 0; level < NumLevels; level++) begin
          cfg_valid &= set_rows[set].m[level] <= MW'(8);
        end
        for (int unsigned other = 0; other < NumSets; other++) begin
          if (other != set && set_rows[other].enable && !set_rows[other].common
              && !set_rows[set].common) begin
            cfg_valid &= set_rows[other].prio != set_rows[set].prio;
          end
        end
      end
    end
  end

  // The store changes the tables only at a swap, between plans
  logic cfg_busy;
  logic cfg_hold;
  logic [CandLimitW-1:0] last_cand_limit;
  logic [CceCntW-1:0] last_cce_limit;
  logic [NumCoresets-1:0][NCceW-1:0] last_n_cce;
  set_row_t [NumSets-1:0] last_rows;

  always_ff @(posedge clk) begin
    cfg_busy <= plan_valid || !planning_idle;
    last_cand_limit <= cand_limit;
    last_cce_limit <= cce_limit;
    last_n_cce <= coreset_n_cce;
    last_rows <= set_rows;
  end

  assign cfg_hold = cfg_busy || plan_valid || !planning_idle;
  assign cfg_still = !cfg_hold || (cand_limit == last_cand_limit && cce_limit == last_cce_limit
      && coreset_n_cce == last_n_cce && set_rows == last_rows);

`ifdef FORMAL
  always_comb begin
    assume (cfg_valid);
  end
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume (cfg_still);
    end
  end
`else
  env_cfg_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_valid);
  env_cfg_still :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_still);
`endif

endmodule
