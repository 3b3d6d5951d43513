// Budget engine and tracker with models of the store, hash engine and emitter around them
//
// The pair is wired as in cal_top, with cell 0 scheduling itself and cell 1. Every choice of the
// neighbours comes in on a port, so the proof leaves them free and the simulation bench draws them
// at random. The store answers from a table built from the set and CORESET ports, the hash engine
// sends any candidates that fit the descriptor it holds, and the emitter takes entries and frees
// plan contexts when it likes.
module cal_formal_harness
  import cal_pkg::*;
#(
    parameter cal_cfg_t Cfg = '{
        NumCells: 2,
        NumLanes: 1,
        JobWidth: 64,
        CrossCarrier: 1'b1,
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
    input logic     [          1:0][CandLimitW-1:0] cand_limit,
    input logic     [          1:0][   CceCntW-1:0] cce_limit,
    input logic     [NumCoresets-1:0][     NCceW-1:0] coreset_n_cce,
    input set_row_t [    NumSets-1:0]               set_rows,
    input logic     [    NumSets-1:0][1:0][DciW-1:0] carrier_sizes,
    input logic                                  plan_go,
    input logic     [    NumSets-1:0]            plan_sets,
    input logic     [    NumSets-1:0]            plan_sets1,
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

  // Cell 1 is scheduled by cell 0 and has the same set rows but for its DCI sizes
  always_comb begin
    cell_cfg = '0;
    for (int unsigned index = 0; index < 2; index++) begin
      cell_cfg[index].configured = 1'b1;
      cell_cfg[index].cand_limit = cand_limit[index];
      cell_cfg[index].cce_limit = cce_limit[index];
    end
    cell_cfg[1].scheduled = 1'b1;
    cell_cfg[1].n_ci = CellW'(1);
    set_sum = '0;
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned index = 0; index < 2; index++) begin
        set_sum[index][set].enable = set_rows[set].enable;
        set_sum[index][set].common = set_rows[set].common;
        set_sum[index][set].group_mask = set_rows[set].group_mask;
        set_sum[index][set].prio = set_rows[set].prio;
        set_sum[index][set].coreset = set_rows[set].coreset;
        set_sum[index][set].scrambling_class = set_rows[set].scrambling_class;
      end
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
  logic carrier_start;
  carrier_start_t carrier_info;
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
      .carrier_start(carrier_start),
      .carrier_info (carrier_info),
      .cell_cfg     (cell_cfg),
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
      .carrier_start (carrier_start),
      .carrier_info  (carrier_info),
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
  logic [NumSets-1:0] plan_pick1;
  logic plan_load;
  logic accept;

  // MaxPlanSets bounds the parts of a plan, over both carriers
  assign plan_pick = plan_sets & enabled;
  assign plan_pick1 = plan_sets1 & enabled & ~common;
  assign plan_load = !plan_valid && plan_go && !tag_busy[next_tag] && (plan_pick | plan_pick1) != '0
      && 32'($countones(plan_pick)) + 32'($countones(plan_pick1)) <= MaxPlanSets;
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
      plan.carrier_mask[1] <= plan_pick1;
    end
  end

  // Store: rows exactly RowReadLatency cycles after the handshake
  logic [RowReadLatency-1:0] row_pending;
  logic [RowReadLatency-1:0][RowIdxW-1:0] row_index;
  logic [RowReadLatency-1:0] row_cell;
  logic [RowIdxW-1:0] rsp_index;
  coreset_row_t rsp_coreset;
  set_row_t rsp_set;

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
    row_cell  <= {row_cell[RowReadLatency-2:0], row_req.cell_index[0]};
  end

  always_comb begin
    rsp_set = '0;
    rsp_coreset = '0;
    rsp_coreset.enable = 1'b1;
    if (rsp_index < FirstSetRow) begin
      rsp_coreset.n_cce = coreset_n_cce[rsp_index[CoresetW-1:0]];
      row_rsp = row_rsp_t'(rsp_coreset);
    end else begin
      rsp_set = set_rows[rsp_index-FirstSetRow];
      if (row_cell[RowReadLatency-1]) begin
        rsp_set.dci_size0 = carrier_sizes[rsp_index-FirstSetRow][0];
        rsp_set.dci_size1 = carrier_sizes[rsp_index-FirstSetRow][1];
      end
      row_rsp = row_rsp_t'(rsp_set);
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

  // Carrier being decided, from its carrier start on
  logic cur;
  logic started_any;
  logic [1:0] started;
  logic [2:0] parts_open;
  logic desc_fire;
  logic cand_end_fire;

  assign desc_fire = desc_valid && desc_ready;
  assign cand_end_fire = cand_valid && cand_ready && cand.set_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur <= 1'b0;
      started_any <= 1'b0;
      started <= '0;
      parts_open <= '0;
    end else begin
      if (plan_start) begin
        started_any <= 1'b0;
        started <= '0;
      end else if (carrier_start) begin
        cur <= carrier_info.carrier[0];
        started_any <= 1'b1;
        started[carrier_info.carrier[0]] <= 1'b1;
      end
      parts_open <= parts_open + 3'(desc_fire && desc.set_last) - 3'(set_end_valid);
    end
  end

  // Plan bookkeeping, per carrier
  logic [1:0][CandLimitW-1:0] plan_cand_limit;
  logic [1:0][CceCntW-1:0] plan_cce_limit;
  logic [NumSets-1:0] plan_common;
  logic [1:0][NumSets-1:0] plan_user;
  logic [1:0][NumSets-1:0] admitted;
  logic common_over;
  logic [1:0] dropped;
  logic [1:0] replayed;
  logic any_common_end;
  logic [1:0] any_user_end;
  logic [SetW-1:0] last_common;
  logic [1:0][SetW-1:0] last_prio;
  logic [1:0][CandCntW-1:0] kept_cands;
  logic [1:0][CceCntW-1:0] kept_cces;
  logic [NumContexts-1:0][1:0][NumSets-1:0] allowed;

  logic admit;
  logic user_end;
  logic set_kept;
  logic drop_now;
  logic over_limits;

  assign admit = u_budget.admit;
  assign user_end = set_end_valid && !set_end.common;
  assign set_kept = set_end.common || admit;
  assign drop_now = user_end && !admit && !dropped[cur];
  assign over_limits = set_end.cand_total > CandCntW'(plan_cand_limit[cur])
      || set_end.cce_total > plan_cce_limit[cur];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_cand_limit <= '0;
      plan_cce_limit <= '0;
      plan_common <= '0;
      plan_user <= '0;
      admitted <= '0;
      common_over <= 1'b0;
      dropped <= '0;
      replayed <= '0;
      any_common_end <= 1'b0;
      any_user_end <= '0;
      last_common <= '0;
      last_prio <= '0;
      kept_cands <= '0;
      kept_cces <= '0;
      allowed <= '0;
    end else begin
      if (accept) begin
        plan_cand_limit <= cand_limit;
        plan_cce_limit <= cce_limit;
        plan_common <= plan.carrier_mask[0] & common;
        plan_user[0] <= plan.carrier_mask[0] & ~common;
        plan_user[1] <= plan.carrier_mask[1];
        admitted <= '0;
        common_over <= 1'b0;
        dropped <= '0;
        replayed <= '0;
        any_common_end <= 1'b0;
        any_user_end <= '0;
        kept_cands <= '0;
        kept_cces <= '0;
        allowed[plan.tag] <= '0;
        allowed[plan.tag][0] <= plan.carrier_mask[0] & common;
      end else begin
        if (set_end_valid && set_kept) begin
          kept_cands[cur] <= set_end.cand_total;
          kept_cces[cur]  <= set_end.cce_total;
        end
        if (set_end_valid && set_end.common) begin
          common_over <= over_limits;
          any_common_end <= 1'b1;
          last_common <= set_end.set;
        end
        if (user_end) begin
          any_user_end[cur] <= 1'b1;
          last_prio[cur] <= set_rows[set_end.set].prio;
        end
        if (admit) begin
          admitted[cur][set_end.set] <= 1'b1;
          allowed[set_end.tag][cur][set_end.set] <= 1'b1;
        end
        if (drop_now) begin
          dropped[cur] <= 1'b1;
        end
        if (u_budget.u_pending.replaying) begin
          replayed[cur] <= 1'b1;
        end
      end
    end
  end

  // Global view at the start of each part, kept from the start of the part that was dropped
  logic snap_take;
  logic replay_seen;
  logic replay_end;
  logic rollback_open;
  logic rollback_check;

  assign snap_take = plan_start || carrier_start || (set_end_valid && !dropped[cur] && !drop_now);
  assign replay_end = replay_seen && !u_budget.u_pending.replaying;
  assign rollback_check = rollback_open && !u_budget.u_pending.replaying && tracker_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_seen <= 1'b0;
      rollback_open <= 1'b0;
    end else begin
      replay_seen <= u_budget.u_pending.replaying;
      if (u_budget.u_pending.replaying) begin
        rollback_open <= 1'b1;
      end else if (rollback_check) begin
        rollback_open <= 1'b0;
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
  localparam int unsigned ItemNodesPerOccasion = ItemCces + ItemCces / 2 + ItemCces / 4
      + ItemCces / 8 + ItemCces / 16;
  localparam int unsigned ItemNodes = ItemOccasions * ItemNodesPerOccasion * ItemVids;
  localparam int unsigned ItemCceCount = ItemOccasions * ItemCces;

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

  // Local view model of the carrier: with every item checked, the counts that are new for the
  // carrier come from the items, and the squash follows the rule on them
  logic [ItemNodes-1:0] node_new;
  logic [ItemCceCount-1:0] cce_new;
  logic [CandCntW-1:0] model_cands;
  logic [CceCntW-1:0] model_cces;
  logic model_squash;
  logic [CandCntW-1:0] cand_new_count;
  logic [CceCntW-1:0] cce_new_count;
  logic cand_over;
  logic cand_take;

  assign cand_new_count = CandCntW'($countones(node_new));
  assign cce_new_count = CceCntW'($countones(cce_new));
  assign cand_over = !cand.common && (model_squash
      || model_cands + cand_new_count > CandCntW'(plan_cand_limit[cur])
      || model_cces + cce_new_count > plan_cce_limit[cur]);
  assign cand_take = !cand_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_cands <= '0;
      model_cces <= '0;
      model_squash <= 1'b0;
    end else if (carrier_start) begin
      model_cands <= '0;
      model_cces <= '0;
      model_squash <= 1'b0;
    end else if (cand_fire && !cand.set_end) begin
      if (cand_over) begin
        model_squash <= 1'b1;
      end else begin
        model_cands <= model_cands + cand_new_count;
        model_cces  <= model_cces + cce_new_count;
      end
    end
  end

  // Model totals of each set-end marker, in flight until the tracker reports it
  localparam int unsigned MarkDepth = 4;
  logic [MarkDepth-1:0][CandCntW+CceCntW+1-1:0] marks;
  logic [2:0] mark_count;
  logic [CandCntW-1:0] mark_cands;
  logic [CceCntW-1:0] mark_cces;
  logic mark_squash;

  assign {mark_cands, mark_cces, mark_squash} = marks[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_count <= '0;
    end else begin
      mark_count <= mark_count + 3'(cand_end_fire) - 3'(set_end_valid);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < MarkDepth; slot++) begin
      logic [2:0] position;
      position = mark_count - 3'(set_end_valid);
      if (set_end_valid && slot + 1 < MarkDepth) begin
        marks[slot] <= marks[slot+1];
      end
      if (cand_end_fire && 3'(slot) == position) begin
        marks[slot] <= {model_cands, model_cces, model_squash};
      end
    end
  end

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
            localparam int unsigned Index = (occasion * ItemNodesPerOccasion + (start >> level)
                + (level > 0 ? ItemCces : 0) + (level > 1 ? ItemCces / 2 : 0)
                + (level > 2 ? ItemCces / 4 : 0) + (level > 3 ? ItemCces / 8 : 0)) * ItemVids + vid;
            logic tracker_bit;

            assign tracker_bit = u_tracker.node_valid[Place[NodeAddrW+NodeBitW-1:NodeBitW]]
                && u_tracker.u_nodes.g_flops.memory[Place[NodeAddrW+NodeBitW-1:NodeBitW]]
                [Place[NodeBitW-1:0]];

            cal_formal_node u_node (
                .clk            (clk),
                .rst_n          (rst_n),
                .occasion       (OccW'(occasion)),
                .level          (LevelW'(level)),
                .start          (CceW'(start)),
                .vid            (VidW'(vid)),
                .plan_start     (plan_start),
                .carrier_start  (carrier_start),
                .cand_fire      (cand_fire),
                .cand           (cand),
                .cand_take      (cand_take),
                .local_new      (node_new[Index]),
                .entry_valid    (entry_valid),
                .entry          (entry),
                .undo_fire      (undo_fire),
                .undo           (undo),
                .set_end_valid  (set_end_valid),
                .set_end        (set_end),
                .set_end_carrier(cur),
                .set_kept       (set_kept),
                .snap_take      (snap_take),
                .replay_end     (replay_end),
                .rollback_check (rollback_check),
                .tracker_idle   (tracker_idle),
                .quiet          (quiet),
                .pend_fire      (pend_fire),
                .pend           (pend),
                .tracker_bit    (tracker_bit)
            );
          end
        end
      end
      for (genvar cce = 0; cce < ItemCces; cce++) begin : g_cce
        cal_formal_cce u_cce (
            .clk            (clk),
            .rst_n          (rst_n),
            .occasion       (OccW'(occasion)),
            .cce            (CceW'(cce)),
            .plan_start     (plan_start),
            .carrier_start  (carrier_start),
            .cand_fire      (cand_fire),
            .cand           (cand),
            .cand_take      (cand_take),
            .local_new      (cce_new[occasion*ItemCces+cce]),
            .entry_valid    (entry_valid),
            .entry          (entry),
            .undo_fire      (undo_fire),
            .undo           (undo),
            .set_end_valid  (set_end_valid),
            .set_end        (set_end),
            .set_end_carrier(cur),
            .set_kept       (set_kept),
            .snap_take      (snap_take),
            .replay_end     (replay_end),
            .rollback_check (rollback_check),
            .tracker_idle   (tracker_idle),
            .tracker_bit    (u_tracker.bitmap[occasion][0][cce])
        );
      end
    end
  end else begin : g_watch
    logic [NodeAddrW-1:0] watch_addr;
    logic [NodeBitW-1:0] watch_bit;
    logic tracker_bit;
    logic unused_new;

    assign {watch_addr, watch_bit} = node_place(
        watch_occasion, watch_level, watch_start, watch_vid
    );
    assign tracker_bit = u_tracker.node_valid[watch_addr]
        && u_tracker.u_nodes.g_flops.memory[watch_addr][watch_bit];
    assign node_new = '0;
    assign cce_new = '0;

    cal_formal_node u_node (
        .clk            (clk),
        .rst_n          (rst_n),
        .occasion       (watch_occasion),
        .level          (watch_level),
        .start          (watch_start),
        .vid            (watch_vid),
        .plan_start     (plan_start),
        .carrier_start  (carrier_start),
        .cand_fire      (cand_fire),
        .cand           (cand),
        .cand_take      (cand_take),
        .local_new      (unused_new),
        .entry_valid    (entry_valid),
        .entry          (entry),
        .undo_fire      (undo_fire),
        .undo           (undo),
        .set_end_valid  (set_end_valid),
        .set_end        (set_end),
        .set_end_carrier(cur),
        .set_kept       (set_kept),
        .snap_take      (snap_take),
        .replay_end     (replay_end),
        .rollback_check (rollback_check),
        .tracker_idle   (tracker_idle),
        .quiet          (quiet),
        .pend_fire      (pend_fire),
        .pend           (pend),
        .tracker_bit    (tracker_bit)
    );

    cal_formal_cce u_cce (
        .clk            (clk),
        .rst_n          (rst_n),
        .occasion       (watch_occasion),
        .cce            (watch_cce),
        .plan_start     (plan_start),
        .carrier_start  (carrier_start),
        .cand_fire      (cand_fire),
        .cand           (cand),
        .cand_take      (cand_take),
        .local_new      (),
        .entry_valid    (entry_valid),
        .entry          (entry),
        .undo_fire      (undo_fire),
        .undo           (undo),
        .set_end_valid  (set_end_valid),
        .set_end        (set_end),
        .set_end_carrier(cur),
        .set_kept       (set_kept),
        .snap_take      (snap_take),
        .replay_end     (replay_end),
        .rollback_check (rollback_check),
        .tracker_idle   (tracker_idle),
        .tracker_bit    (u_tracker.bitmap[watch_occasion][0][watch_cce[3:0]])
    );
  end

  // Property terms
  logic sum_carrier;
  logic [NumSets-1:0] sum_dropped;
  logic suffix;
  logic in_order;
  logic carrier_order;
  logic boundary_waits;
  logic admit_within;
  logic totals_exact;
  logic sum_exact;
  logic sum_within;
  logic sum_drops;
  logic pend_allowed;
  logic replay_matches_drop;

  assign sum_carrier = plan_sum.carrier[0];

  always_comb begin
    sum_dropped = plan_user[sum_carrier] & ~admitted[sum_carrier];
    suffix = 1'b1;
    for (int unsigned kept = 0; kept < NumSets; kept++) begin
      for (int unsigned lost = 0; lost < NumSets; lost++) begin
        if (admitted[sum_carrier][kept] && sum_dropped[lost]
            && set_rows[kept].prio >= set_rows[lost].prio) begin
          suffix = 1'b0;
        end
      end
    end
  end

  assign in_order = set_end.common
      ? !cur && plan_common[set_end.set] && !any_user_end[0]
        && (!any_common_end || set_end.set > last_common)
      : plan_user[cur][set_end.set]
        && (!any_user_end[cur] || set_rows[set_end.set].prio > last_prio[cur]);
  assign carrier_order = carrier_info.cell_index == '0 && carrier_info.carrier < CellW'(2)
      && (carrier_info.carrier[0]
          ? !started[1] && (plan_user[1] != '0)
          : !started_any && (plan_common | plan_user[0]) != '0);
  assign boundary_waits = tracker_idle && !u_budget.u_pending.replaying && parts_open == '0;
  assign admit_within = !(!cur && common_over)
      && set_end.cand_total <= CandCntW'(plan_cand_limit[cur])
      && set_end.cce_total <= plan_cce_limit[cur];
  assign totals_exact = !AllItems || (set_end.cand_total == mark_cands
      && set_end.cce_total == mark_cces
      && set_end.overflow == (mark_squash || mark_cands > CandCntW'(plan_cand_limit[cur])
                              || mark_cces > plan_cce_limit[cur]));
  assign sum_exact = plan_sum.cell_index == '0
      && plan_sum.common_overflow == (!sum_carrier && common_over)
      && plan_sum.kept_cands == kept_cands[sum_carrier]
      && plan_sum.kept_cces == kept_cces[sum_carrier];
  assign sum_within = (!sum_carrier && common_over)
      || (plan_sum.kept_cands <= CandCntW'(plan_cand_limit[sum_carrier])
          && plan_sum.kept_cces <= plan_cce_limit[sum_carrier]);
  assign sum_drops = suffix && 32'(plan_sum.dropped_sets) == $countones(sum_dropped);
  assign pend_allowed = pend.plan_end || allowed[pend.tag][pend.carrier[0]][pend.set];
  assign replay_matches_drop = replayed[cur] == dropped[cur];

  // A carrier ends at the next carrier start or when planning goes idle
  logic was_planning;
  logic carrier_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_planning <= 1'b0;
    end else begin
      was_planning <= !planning_idle;
    end
  end

  assign carrier_end = (carrier_start && started_any) || (was_planning && planning_idle);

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
      p2_carrier_order : assert (!carrier_start || carrier_order);
      p2_no_admit_after_drop : assert (!admit || !dropped[cur]);
      p2_sum_drops : assert (!plan_sum_valid || sum_drops);
      p3_boundary_waits : assert (!carrier_start || boundary_waits);
      p3_replay_matches_drop : assert (!carrier_end || replay_matches_drop);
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
  p2_carrier_order :
  assert property (@(posedge clk) disable iff (!rst_n) carrier_start |-> carrier_order);
  p2_no_admit_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> !dropped[cur]);
  p2_sum_drops :
  assert property (@(posedge clk) disable iff (!rst_n) plan_sum_valid |-> sum_drops);
  p3_boundary_waits :
  assert property (@(posedge clk) disable iff (!rst_n) carrier_start |-> boundary_waits);
  p3_replay_matches_drop :
  assert property (@(posedge clk) disable iff (!rst_n) carrier_end |-> replay_matches_drop);
  p4_pend_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) pend_fire |-> pend_allowed);
  p4_items_cover :
  assert property (@(posedge clk) disable iff (!rst_n) items_cover);
`endif

  // Strengthening invariants for the induction attempt. The tracker's totals and squash flag
  // follow the local view model whenever it is idle, the pending list is empty when the budget
  // engine is idle, and no more parts are open than a plan has.
  logic totals_follow;
  logic pending_empty;
  logic parts_bounded;

  assign totals_follow = !AllItems || !tracker_idle || (u_tracker.cand_total == model_cands
      && u_tracker.cce_total == model_cces && u_tracker.squash == model_squash);
  assign pending_empty = !budget_idle || (u_budget.u_pending.write_ptr
      == u_budget.u_pending.admit_ptr && u_budget.u_pending.admit_ptr
      == u_budget.u_pending.read_ptr && !u_budget.u_pending.replaying);
  assign parts_bounded = 32'(parts_open) <= MaxPlanSets && 32'(mark_count) <= MaxPlanSets;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      i_totals_follow : assert (totals_follow);
      i_pending_empty : assert (pending_empty);
      i_parts_bounded : assert (parts_bounded);
    end
  end
`else
  i_totals_follow :
  assert property (@(posedge clk) disable iff (!rst_n) totals_follow);
  i_pending_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pending_empty);
  i_parts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) parts_bounded);
`endif

  // Events the bounded proofs should reach, shown by the cover tasks
  logic second_plan;
  logic [1:0] rolled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_plan <= 1'b0;
      rolled <= '0;
    end else begin
      if (rollback_check) begin
        second_plan <= 1'b1;
      end
      if (plan_start) begin
        rolled <= '0;
      end else if (undo_fire) begin
        rolled[cur] <= 1'b1;
      end
    end
  end

  c_admit :
  cover property (@(posedge clk) rst_n && admit && set_end.cand_total != '0);
  c_admit_carrier1 :
  cover property (@(posedge clk) rst_n && admit && cur && set_end.cand_total != '0);
  c_undo :
  cover property (@(posedge clk) rst_n && undo_fire);
  c_replay_end :
  cover property (@(posedge clk) rst_n && replay_end && rolled[cur]);
  c_rollback :
  cover property (@(posedge clk) rst_n && rollback_check && rolled[cur]);
  c_second_carrier :
  cover property (@(posedge clk) rst_n && carrier_start && started_any);
  c_carrier_after_rollback :
  cover property (@(posedge clk) rst_n && carrier_start && rolled[0]);
  c_drop_after_admit :
  cover property (@(posedge clk) rst_n && plan_sum_valid && admitted[sum_carrier] != '0
                  && dropped[sum_carrier]);
  c_common_overflow :
  cover property (@(posedge clk) rst_n && plan_sum_valid && common_over);
  c_overflow_other_fits :
  cover property (@(posedge clk) rst_n && plan_sum_valid && sum_carrier && common_over
                  && admitted[1] != '0);
  c_second_plan :
  cover property (@(posedge clk) rst_n && second_plan && plan_start);

  // Environment rules, assumed by the proof and checked in simulation
  logic cfg_valid;
  logic cfg_still;

  always_comb begin
    cfg_valid = 32'(cand_limit[0]) + 8 <= Cfg.PendingDepth
        && 32'(cand_limit[1]) + 8 <= Cfg.PendingDepth;
    for (int unsigned coreset = 0; coreset < NumCoresets; coreset++) begin
      cfg_valid &= coreset_n_cce[coreset] != '0 && 32'(coreset_n_cce[coreset]) <= MaxNCce;
    end
    for (int unsigned set = 0; set < NumSets; set++) begin
      if (set_rows[set].enable) begin
        cfg_valid &= 32'(set_rows[set].coreset) < NumCoresets && set_rows[set].symbols != '0
            && 32'($countones(set_rows[set].symbols)) <= MaxSymbols
            && set_rows[set].dci_size0 != '0 && carrier_sizes[set][0] != '0;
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
  logic [1:0][CandLimitW-1:0] last_cand_limit;
  logic [1:0][CceCntW-1:0] last_cce_limit;
  logic [NumSets-1:0][1:0][DciW-1:0] last_sizes;
  logic [NumCoresets-1:0][NCceW-1:0] last_n_cce;
  set_row_t [NumSets-1:0] last_rows;

  always_ff @(posedge clk) begin
    cfg_busy <= plan_valid || !planning_idle;
    last_cand_limit <= cand_limit;
    last_cce_limit <= cce_limit;
    last_n_cce <= coreset_n_cce;
    last_rows <= set_rows;
    last_sizes <= carrier_sizes;
  end

  assign cfg_hold = cfg_busy || plan_valid || !planning_idle;
  assign cfg_still = !cfg_hold || (cand_limit == last_cand_limit && cce_limit == last_cce_limit
      && coreset_n_cce == last_n_cce && set_rows == last_rows && carrier_sizes == last_sizes);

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
