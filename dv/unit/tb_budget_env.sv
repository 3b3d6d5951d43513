// Budget engine and tracker as wired at the top level, with models of their neighbours
`timescale 1ns / 1ps

module tb_budget_env #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship
);
  import cal_pkg::*;

  localparam int unsigned Cces = Cfg.CcesPerOccasion;
  localparam int unsigned Cells = Cfg.NumCells;

  // Clocks and reset
  bit   active;
  logic clk;
  logic budget_clk;
  logic tracker_clk;
  logic rst_n;
  logic budget_en;
  logic tracker_en;
  logic budget_en_latched;
  logic tracker_en_latched;
  bit   gating_on = 1'b1;

  // Gated clocks rise in the same step as clk, as behind the latch-and-AND clock gate
  initial begin
    int unsigned cces_arg;
    cces_arg = 256;
    clk = 1'b0;
    budget_clk = 1'b0;
    tracker_clk = 1'b0;
    budget_en_latched = 1'b1;
    tracker_en_latched = 1'b1;
    void'($value$plusargs("CCES=%d", cces_arg));
    active = (cces_arg == Cces);
    while (active) begin
      #1.176;
      clk = 1'b1;
      budget_clk = budget_en_latched;
      tracker_clk = tracker_en_latched;
      #1.177;
      clk = 1'b0;
      budget_clk = 1'b0;
      tracker_clk = 1'b0;
      budget_en_latched = budget_en;
      tracker_en_latched = tracker_en;
    end
  end

  // Units under test
  logic                                 plan_valid;
  logic                                 plan_ready;
  plan_req_t                            plan;
  cell_cfg_t [MaxCells-1:0]             cell_cfg;
  set_sum_t [MaxCells-1:0][NumSets-1:0] set_sum;
  logic                                 row_req_valid;
  logic                                 row_req_ready;
  row_req_t                             row_req;
  logic                                 row_rsp_valid;
  row_rsp_t                             row_rsp;
  logic                                 desc_valid;
  logic                                 desc_ready;
  desc_t                                desc;
  logic                                 plan_start;
  limits_t                              limits;
  logic                                 undo_valid;
  logic                                 undo_ready;
  undo_t                                undo;
  logic                                 room;
  logic                                 entry_valid;
  entry_t                               entry;
  logic                                 set_end_valid;
  set_end_t                             set_end;
  logic                                 pend_valid;
  logic                                 pend_ready;
  entry_t                               pend;
  ctx_t [NumContexts-1:0]               ctx;
  logic                                 ctx_free_valid;
  logic [TagW-1:0]                      ctx_free_tag;
  logic                                 plan_sum_valid;
  plan_sum_t                            plan_sum;
  logic                                 planning_idle;
  logic                                 budget_idle;
  logic                                 cand_valid;
  logic                                 cand_ready;
  cand_t                                cand;
  logic                                 tracker_idle;

  // Handshake masks as at the top level
  logic plan_ready_seen;
  logic row_req_valid_seen;
  logic desc_valid_seen;
  logic undo_valid_seen;
  logic undo_ready_seen;
  logic pend_valid_seen;
  logic cand_ready_seen;

  assign plan_ready_seen = plan_ready && budget_en;
  assign row_req_valid_seen = row_req_valid && budget_en;
  assign desc_valid_seen = desc_valid && budget_en;
  assign undo_valid_seen = undo_valid && budget_en;
  assign undo_ready_seen = undo_ready && tracker_en;
  assign pend_valid_seen = pend_valid && budget_en;
  assign cand_ready_seen = cand_ready && tracker_en;

  cal_budget #(
      .Cfg(Cfg)
  ) u_budget (
      .clk           (budget_clk),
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
      .undo_ready    (undo_ready_seen),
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

  cal_tracker #(
      .Cfg(Cfg)
  ) u_tracker (
      .clk          (tracker_clk),
      .rst_n        (rst_n),
      .cand_valid   (cand_valid),
      .cand_ready   (cand_ready),
      .cand         (cand),
      .plan_start   (plan_start),
      .limits       (limits),
      .undo_valid   (undo_valid_seen),
      .undo_ready   (undo_ready),
      .undo         (undo),
      .room         (room),
      .entry_valid  (entry_valid),
      .entry        (entry),
      .set_end_valid(set_end_valid),
      .set_end      (set_end),
      .idle         (tracker_idle)
  );

  // Clock enables as the power controller forms them. The emitter model counts as busy while
  // it owes a context release.
  logic emitter_busy;
  logic budget_next;

  assign budget_next = !gating_on || plan_valid || !budget_idle || !tracker_idle || emitter_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_en <= 1'b1;
      tracker_en <= 1'b1;
    end else begin
      budget_en <= budget_next;
      tracker_en <= budget_next || !tracker_idle;
    end
  end

  // Active configuration, as the store holds it
  coreset_row_t coreset_rows[MaxCells][NumCoresets];
  set_row_t     set_rows[MaxCells][NumSets];

  function automatic void derive_summaries();
    for (int unsigned c = 0; c < MaxCells; c++) begin
      for (int unsigned k = 0; k < NumSets; k++) begin
        set_sum[c][k].enable = set_rows[c][k].enable;
        set_sum[c][k].common = set_rows[c][k].common;
        set_sum[c][k].group_mask = set_rows[c][k].group_mask;
        set_sum[c][k].prio = set_rows[c][k].prio;
        set_sum[c][k].coreset = set_rows[c][k].coreset;
        set_sum[c][k].scrambling_class = set_rows[c][k].scrambling_class;
      end
    end
  endfunction

  function automatic bit schedules(int unsigned c, int unsigned d);
    return d != c && cell_cfg[d].configured && cell_cfg[d].scheduled && cell_cfg[d].sched_cell == c;
  endfunction

  // Reference records
  class ref_desc;
    desc_t       desc;
    int unsigned coreset;
    int unsigned symbol;
    int unsigned variants[$];
    int unsigned levels[$];
    int unsigned starts[$];
  endclass

  class ref_set;
    int unsigned index;
    bit          common;
    int unsigned first_desc;
    int unsigned desc_count;
    bit          kept;
  endclass

  typedef struct {
    int unsigned carrier;
    int unsigned set;
    bit          common;
    int unsigned coreset;
    int unsigned symbol;
    int unsigned level;
    int unsigned start;
    int unsigned variant_count;
    int unsigned variants[2];
    bit [15:0]   cce_delta;
  } ref_entry_t;

  class budget_plan;
    int unsigned     number;
    int unsigned     tag;
    int unsigned     cell_index;
    plan_req_t       request;
    cell_cfg_t       cfg;
    bit [15:0]       scrambling_id[NumCoresets];
    ref_desc         descs[$];
    ref_set          sets[$];
    ref_entry_t      entries[$];
    plan_sum_t       summary;
    int unsigned     descs_needed;
    int unsigned     rollback_entries;
    // Progress
    bit              requested;
    bit              sum_seen;
    bit              end_seen;
    bit              freed;
    bit              abandoned;
    int unsigned     starts_seen;
    int unsigned     descs_seen;
    int unsigned     entries_seen;
    desc_t           seen_descs[$];
    longint unsigned request_cycle;
    longint unsigned sum_cycle;
    longint unsigned end_cycle;
  endclass

  budget_plan plans[$];
  int unsigned request_index;
  int unsigned sum_index;
  int unsigned end_index;
  int unsigned next_tag;
  bit          tag_busy[NumContexts];

  // Checks and counts
  longint unsigned cycle;
  longint unsigned watchdog_limit;
  longint unsigned last_progress;
  string           test_name;
  int unsigned     checks_passed;
  int unsigned     checks_failed;
  int unsigned     messages_left = 40;
  int unsigned     reset_count;
  bit              check_reset_ports;
  bit              just_reset;
  bit              finished;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (messages_left > 0) begin
        messages_left--;
        $display("[%0d] CHECK FAILED: %s", cycle, what);
      end
    end
  endfunction

  function automatic void fail(string what);
    check(1'b0, what);
  endfunction

  function automatic void close_test(string reason);
    if (finished) return;
    finished = 1'b1;
    if (reason != "") begin
      checks_failed++;
      $display("[%0d] FAILED: %s", cycle, reason);
    end
    $display("budget %s (%0d CCEs): %0d plans, %0d cycles", test_name, Cces, plans.size(), cycle);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "budget %s failed", test_name);
    $finish;
  endfunction

  // Keys of monitored candidates and CCEs
  function automatic int unsigned variant_key(int unsigned scrambling_class,
                                              int unsigned dci_size);
    return scrambling_class * 256 + dci_size;
  endfunction

  function automatic int unsigned cand_key(int unsigned coreset, int unsigned symbol,
                                           int unsigned level, int unsigned start,
                                           int unsigned variant);
    return (((coreset * 16 + symbol) * 8 + level) * 256 + start) * 512 + variant;
  endfunction

  function automatic int unsigned cce_key(int unsigned coreset, int unsigned symbol,
                                          int unsigned cce);
    return (coreset * 16 + symbol) * 256 + cce;
  endfunction

  function automatic string variant_text(int unsigned variant);
    return $sformatf("%0d/%0d", variant / 256, variant % 256);
  endfunction

  // Expected descriptors of a plan, in generation order
  function automatic budget_plan new_plan(int unsigned cell_index,
                                          bit [MaxCells-1:0][NumSets-1:0] mask);
    budget_plan plan_new = new();
    int unsigned order[$];
    int unsigned carriers[$];
    plan_new.number = plans.size();
    plan_new.cell_index = cell_index;
    plan_new.cfg = cell_cfg[cell_index];
    for (int unsigned p = 0; p < NumCoresets; p++)
      plan_new.scrambling_id[p] = coreset_rows[cell_index][p].scrambling_id;
    plan_new.request.tag = '0;
    plan_new.request.cell_index = CellW'(cell_index);
    plan_new.request.frame = FrameW'($urandom);
    plan_new.request.slot = SlotW'($urandom % 80);
    plan_new.request.arrival = StampW'($urandom);
    plan_new.request.carrier_mask = mask;

    // Plan order: common sets by index, then user-specific sets by prio
    for (int unsigned k = 0; k < NumSets; k++)
      if (set_rows[cell_index][k].common && mask[cell_index][k]) order.push_back(k);
    for (int unsigned prio = 0; prio < 16; prio++)
      for (int unsigned k = 0; k < NumSets; k++)
        if (!set_rows[cell_index][k].common && set_rows[cell_index][k].prio == prio) begin
          bit joined = 1'b0;
          for (int unsigned d = 0; d < MaxCells; d++) joined |= mask[d][k];
          if (joined) order.push_back(k);
        end

    foreach (order[i]) begin
      ref_set set = new();
      int unsigned k = order[i];
      set_row_t row = set_rows[cell_index][k];
      bit [NumLevels-1:0][MW-1:0] m_max;
      set.index = k;
      set.common = row.common;
      set.first_desc = plan_new.descs.size();

      // Mmax over the carriers configured for the set, joined or not
      m_max = row.m;
      if (!row.common)
        for (int unsigned d = 0; d < MaxCells; d++)
          if (schedules(cell_index, d) && set_rows[d][k].enable)
            for (int unsigned level = 0; level < NumLevels; level++)
              if (set_rows[d][k].m[level] > m_max[level]) m_max[level] = set_rows[d][k].m[level];

      carriers.delete();
      for (int unsigned d = 0; d < MaxCells; d++)
        if (mask[d][k] && (d == cell_index || !row.common)) carriers.push_back(d);

      for (int unsigned s = 0; s < 14; s++) begin
        if (!row.symbols[s]) continue;
        foreach (carriers[j]) begin
          ref_desc rd = new();
          int unsigned d = carriers[j];
          rd.coreset = row.coreset;
          rd.symbol = s;
          rd.desc = '0;
          rd.desc.cell_index = CellW'(cell_index);
          rd.desc.carrier = CellW'(d);
          rd.desc.set = SetW'(k);
          rd.desc.common = row.common;
          rd.desc.coreset = row.coreset;
          rd.desc.n_cce = coreset_rows[cell_index][row.coreset].n_cce;
          rd.desc.n_ci = row.common ? '0 : cell_cfg[d].n_ci;
          rd.desc.m = set_rows[d][k].m;
          rd.desc.m_max = m_max;
          rd.variants.push_back(variant_key(row.scrambling_class, set_rows[d][k].dci_size0));
          if (set_rows[d][k].dci_size1 != 0 &&
              set_rows[d][k].dci_size1 != set_rows[d][k].dci_size0)
            rd.variants.push_back(variant_key(row.scrambling_class, set_rows[d][k].dci_size1));
          plan_new.descs.push_back(rd);
        end
      end
      set.desc_count = plan_new.descs.size() - set.first_desc;
      if (set.desc_count != 0) plan_new.descs[plan_new.descs.size() - 1].desc.set_last = 1'b1;
      plan_new.sets.push_back(set);
    end
    plans.push_back(plan_new);
    return plan_new;
  endfunction

  // Candidates of every descriptor, by the hash formula with a Y per CORESET of the plan
  function automatic void formula_candidates(budget_plan plan_ref);
    longint unsigned y[NumCoresets];
    foreach (y[p]) y[p] = $urandom % 131072;
    foreach (plan_ref.descs[i]) begin
      ref_desc rd = plan_ref.descs[i];
      rd.levels.delete();
      rd.starts.delete();
      for (int unsigned level = 0; level < NumLevels; level++) begin
        int unsigned size = 1 << level;
        int unsigned n = rd.desc.n_cce;
        int unsigned positions = n / size;
        if (positions == 0) continue;
        for (int unsigned m = 0; m < rd.desc.m[level]; m++) begin
          longint unsigned base = rd.desc.common ? 0 : y[rd.coreset];
          longint unsigned offset = longint'((m * n) / (size * rd.desc.m_max[level]));
          rd.levels.push_back(level);
          rd.starts.push_back(size * int'((base + offset + longint'(rd.desc.n_ci)) % positions));
        end
      end
    end
  endfunction

  // Random aligned starts, many of them shared
  function automatic void random_candidates(budget_plan plan_ref);
    foreach (plan_ref.descs[i]) begin
      ref_desc rd = plan_ref.descs[i];
      rd.levels.delete();
      rd.starts.delete();
      for (int unsigned level = 0; level < NumLevels; level++) begin
        int unsigned size = 1 << level;
        int unsigned positions = rd.desc.n_cce / size;
        if (positions == 0) continue;
        for (int unsigned m = 0; m < rd.desc.m[level]; m++) begin
          rd.levels.push_back(level);
          rd.starts.push_back(size * ($urandom % ((positions > 6) ? 6 : positions)));
        end
      end
    end
  endfunction

  // Adds candidates to the first descriptor of a set
  function automatic void script(budget_plan plan_ref, int unsigned set, int unsigned level,
                                 int unsigned starts[$]);
    foreach (plan_ref.sets[i]) begin
      if (plan_ref.sets[i].index != set) continue;
      foreach (starts[n]) begin
        plan_ref.descs[plan_ref.sets[i].first_desc].levels.push_back(level);
        plan_ref.descs[plan_ref.sets[i].first_desc].starts.push_back(starts[n]);
      end
      return;
    end
    $fatal(1, "set %0d is not in plan %0d", set, plan_ref.number);
  endfunction

  // Admission by the counting rules, and the entries the kept sets leave in generation order
  function automatic void compute_reference(budget_plan plan_ref);
    bit          cand_in[int unsigned];
    bit          cce_in[int unsigned];
    int unsigned cand_total = 0;
    int unsigned cce_total = 0;
    int unsigned cand_limit = plan_ref.cfg.cand_limit;
    int unsigned cce_limit = plan_ref.cfg.cce_limit;
    bit          overflow_checked = 1'b0;
    bit          common_overflow = 1'b0;
    bit          dropping = 1'b0;
    int unsigned dropped = 0;
    plan_ref.entries.delete();
    plan_ref.descs_needed = plan_ref.descs.size();
    plan_ref.rollback_entries = 0;

    foreach (plan_ref.sets[i]) begin
      ref_set set = plan_ref.sets[i];
      bit new_cand[int unsigned];
      bit new_cce[int unsigned];
      ref_entry_t set_entries[$];
      int unsigned squash_at = 0;
      bit squashed = 1'b0;

      if (!set.common && !overflow_checked) begin
        overflow_checked = 1'b1;
        common_overflow = cand_total > cand_limit || cce_total > cce_limit;
        if (common_overflow) plan_ref.descs_needed = set.first_desc;
      end
      if (!set.common && (common_overflow || dropping)) begin
        set.kept = 1'b0;
        dropped++;
        continue;
      end

      // Trial of the whole set
      for (int unsigned j = set.first_desc; j < set.first_desc + set.desc_count; j++) begin
        ref_desc rd = plan_ref.descs[j];
        foreach (rd.levels[n]) begin
          ref_entry_t e;
          int unsigned size = 1 << rd.levels[n];
          e.carrier = rd.desc.carrier;
          e.set = set.index;
          e.common = set.common;
          e.coreset = rd.coreset;
          e.symbol = rd.symbol;
          e.level = rd.levels[n];
          e.start = rd.starts[n];
          e.variant_count = 0;
          e.variants = '{0, 0};
          e.cce_delta = '0;
          foreach (rd.variants[v]) begin
            int unsigned key = cand_key(rd.coreset, rd.symbol, e.level, e.start, rd.variants[v]);
            if (!cand_in.exists(key) && !new_cand.exists(key)) begin
              new_cand[key] = 1'b1;
              e.variants[e.variant_count] = rd.variants[v];
              e.variant_count++;
            end
          end
          for (int unsigned x = 0; x < size; x++) begin
            int unsigned key = cce_key(rd.coreset, rd.symbol, e.start + x);
            if (!cce_in.exists(key) && !new_cce.exists(key)) begin
              new_cce[key] = 1'b1;
              e.cce_delta[x] = 1'b1;
            end
          end
          if (!squashed && (cand_total + new_cand.num() > cand_limit ||
                            cce_total + new_cce.num() > cce_limit)) begin
            squashed = 1'b1;
            squash_at = set_entries.size();
          end
          if (e.variant_count != 0) set_entries.push_back(e);
        end
      end

      if (set.common || !squashed) begin
        set.kept = 1'b1;
        foreach (new_cand[key]) cand_in[key] = 1'b1;
        foreach (new_cce[key]) cce_in[key] = 1'b1;
        cand_total += new_cand.num();
        cce_total += new_cce.num();
        foreach (set_entries[n]) plan_ref.entries.push_back(set_entries[n]);
      end else begin
        set.kept = 1'b0;
        dropping = 1'b1;
        dropped++;
        plan_ref.rollback_entries = squash_at;
        plan_ref.descs_needed = set.first_desc + set.desc_count;
      end
    end
    if (!overflow_checked) common_overflow = cand_total > cand_limit || cce_total > cce_limit;

    plan_ref.summary.cell_index = CellW'(plan_ref.cell_index);
    plan_ref.summary.kept_cands = CandCntW'(cand_total);
    plan_ref.summary.kept_cces = CceCntW'(cce_total);
    plan_ref.summary.dropped_sets = SetW'(dropped);
    plan_ref.summary.common_overflow = common_overflow;
  endfunction

  function automatic string entry_text(ref_entry_t e);
    string text = $sformatf({"carrier %0d set %0d common %0d occ (%0d,%0d) level %0d",
                             " start %0d cce %04h vars"}, e.carrier, e.set, e.common, e.coreset,
                            e.symbol, e.level, e.start, e.cce_delta);
    for (int unsigned v = 0; v < e.variant_count; v++)
      text = {text, " ", variant_text(e.variants[v])};
    return text;
  endfunction

  // The DUT's entry, with occasion and variant ids read back through the plan context
  function automatic ref_entry_t entry_seen(entry_t e);
    ref_entry_t seen;
    seen.carrier = e.carrier;
    seen.set = e.set;
    seen.common = e.common;
    seen.coreset = ctx[e.tag].occ_coreset[e.occasion];
    seen.symbol = ctx[e.tag].occ_symbol[e.occasion];
    seen.level = e.level;
    seen.start = e.start;
    seen.variant_count = 0;
    seen.variants = '{0, 0};
    seen.cce_delta = e.cce_delta;
    for (int unsigned v = 0; v < MaxVariants; v++) begin
      if (!e.vids[v]) continue;
      if (seen.variant_count < 2)
        seen.variants[seen.variant_count] = variant_key(ctx[e.tag].vid_class[v],
                                                        ctx[e.tag].vid_size[v]);
      seen.variant_count++;
    end
    return seen;
  endfunction

  function automatic bit same_entry(ref_entry_t a, ref_entry_t b);
    bit same = a.carrier == b.carrier && a.set == b.set && a.common == b.common &&
               a.coreset == b.coreset && a.symbol == b.symbol && a.level == b.level &&
               a.start == b.start && a.cce_delta == b.cce_delta &&
               a.variant_count == b.variant_count;
    if (same && a.variant_count == 1) same = a.variants[0] == b.variants[0];
    if (same && a.variant_count == 2)
      same = (a.variants[0] == b.variants[0] && a.variants[1] == b.variants[1]) ||
             (a.variants[0] == b.variants[1] && a.variants[1] == b.variants[0]);
    return same;
  endfunction

  // Context of a plan against its descriptors and settings
  function automatic void check_context(budget_plan plan_ref);
    ctx_t c = ctx[plan_ref.tag];
    int unsigned occ_of_pair[int unsigned];
    int unsigned pair_of_occ[int unsigned];
    int unsigned variant_of_vid[int unsigned];
    int unsigned vid_of_variant[int unsigned];
    check(c.cell_index == plan_ref.cell_index && c.frame == plan_ref.request.frame &&
          c.slot == plan_ref.request.slot && c.arrival == plan_ref.request.arrival &&
          c.cell_id == plan_ref.cfg.cell_id && c.c_rnti == plan_ref.cfg.c_rnti,
          $sformatf("plan %0d: context header", plan_ref.number));
    foreach (plan_ref.seen_descs[j]) begin
      desc_t d = plan_ref.seen_descs[j];
      ref_desc rd = plan_ref.descs[j];
      int unsigned pair = rd.coreset * 16 + rd.symbol;
      int unsigned count = 0;
      bit variants_ok = 1'b1;
      check(c.occ_coreset[d.occasion] == rd.coreset && c.occ_symbol[d.occasion] == rd.symbol &&
            c.occ_scrambling_id[d.occasion] == plan_ref.scrambling_id[rd.coreset],
            $sformatf({"plan %0d descriptor %0d: occasion %0d is (%0d,%0d) id %04h,",
                       " expected (%0d,%0d) id %04h"}, plan_ref.number, j, d.occasion,
                      c.occ_coreset[d.occasion], c.occ_symbol[d.occasion],
                      c.occ_scrambling_id[d.occasion], rd.coreset, rd.symbol,
                      plan_ref.scrambling_id[rd.coreset]));
      if (occ_of_pair.exists(pair) && occ_of_pair[pair] != d.occasion)
        fail($sformatf("plan %0d: occasion (%0d,%0d) has two ids", plan_ref.number, rd.coreset,
                       rd.symbol));
      if (pair_of_occ.exists(d.occasion) && pair_of_occ[d.occasion] != pair)
        fail($sformatf("plan %0d: occasion id %0d names two occasions", plan_ref.number,
                       d.occasion));
      occ_of_pair[pair] = d.occasion;
      pair_of_occ[d.occasion] = pair;
      for (int unsigned v = 0; v < MaxVariants; v++) begin
        int unsigned key;
        if (!d.vids[v]) continue;
        count++;
        key = variant_key(c.vid_class[v], c.vid_size[v]);
        variants_ok &= has_variant(rd, key);
        if (variant_of_vid.exists(v) && variant_of_vid[v] != key)
          fail($sformatf("plan %0d: variant id %0d names two variants", plan_ref.number, v));
        if (vid_of_variant.exists(key) && vid_of_variant[key] != v)
          fail($sformatf("plan %0d: variant %s has two ids", plan_ref.number, variant_text(key)));
        variant_of_vid[v] = key;
        vid_of_variant[key] = v;
      end
      check(variants_ok && count == rd.variants.size(),
            $sformatf("plan %0d descriptor %0d: vids %04h do not name the carrier's %0d variants",
                      plan_ref.number, j, d.vids, rd.variants.size()));
    end
  endfunction

  function automatic bit has_variant(ref_desc rd, int unsigned key);
    foreach (rd.variants[i]) if (rd.variants[i] == key) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit same_desc(desc_t seen, desc_t want);
    desc_t a = seen;
    a.tag = '0;
    a.occasion = '0;
    a.vids = '0;
    return a == want;
  endfunction

  function automatic string desc_text(desc_t d);
    return $sformatf({"cell %0d carrier %0d set %0d common %0d coreset %0d n_cce %0d n_ci %0d",
                      " m %05h m_max %05h last %0d"}, d.cell_index, d.carrier, d.set, d.common,
                     d.coreset, d.n_cce, d.n_ci, d.m, d.m_max, d.set_last);
  endfunction

  // Model state
  typedef struct {
    longint unsigned due;
    int unsigned     cell_index;
    int unsigned     row;
  } row_read_t;

  typedef struct {
    longint unsigned due;
    int unsigned     tag;
  } free_t;

  cand_t           hash_fifo[$];
  row_read_t       row_reads[$];
  free_t           frees[$];
  int unsigned     desc_ready_percent = 70;
  int unsigned     cand_percent = 80;
  int unsigned     pend_percent = 70;
  int unsigned     row_ready_percent = 70;
  int unsigned     plan_gap_percent = 30;
  int unsigned     free_delay_max = 20;
  longint unsigned entries_written;
  longint unsigned undos_seen;
  longint unsigned plan_ends_written;
  longint unsigned pend_taken;
  longint unsigned pend_busy_until;
  longint unsigned last_entry_cycle;

  function automatic void flush_model();
    hash_fifo.delete();
    row_reads.delete();
    frees.delete();
    foreach (plans[i]) begin
      if (!plans[i].freed) plans[i].abandoned = 1'b1;
      plans[i].freed = 1'b1;
    end
    request_index = plans.size();
    sum_index = plans.size();
    end_index = plans.size();
    next_tag = 0;
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
  endfunction

  // Monitor. Models change their outputs at the falling edge and learn of handshakes from the
  // fired flags, because in Verilator a task resumed at the rising edge can see values of the
  // same edge.
  bit      plan_fired;
  bit      desc_fired;
  bit      pend_fired;
  bit      cand_fired;
  bit      row_fired;
  bit      desc_stalled;
  desc_t   desc_stalled_data;
  bit      pend_stalled;
  entry_t  pend_stalled_data;
  bit      row_stalled;
  row_req_t row_stalled_data;
  bit      undo_stalled;
  undo_t   undo_stalled_data;

  always @(posedge clk) begin
    if (active) begin
      cycle++;
      plan_fired = plan_valid && plan_ready_seen;
      desc_fired = desc_valid_seen && desc_ready;
      pend_fired = pend_valid_seen && pend_ready;
      cand_fired = cand_valid && cand_ready_seen;
      row_fired = row_req_valid_seen && row_req_ready;

      // Ports in reset are checked by reset_traffic alone, so that a fault there does not hide
      // the results of the other tests
      if (!rst_n) begin
        if (check_reset_ports &&
            (plan_ready_seen || desc_valid_seen || pend_valid_seen || row_req_valid_seen ||
             cand_ready_seen || undo_valid_seen || plan_sum_valid || plan_start))
          fail($sformatf({"valid or ready in reset: plan_ready %0d desc_valid %0d pend_valid %0d",
                          " row_req_valid %0d cand_ready %0d undo_valid %0d plan_sum_valid %0d",
                          " plan_start %0d"}, plan_ready_seen, desc_valid_seen,
                         pend_valid_seen, row_req_valid_seen, cand_ready_seen, undo_valid_seen,
                         plan_sum_valid, plan_start));
        desc_stalled = 1'b0;
        pend_stalled = 1'b0;
        row_stalled = 1'b0;
        undo_stalled = 1'b0;
      end else begin
        if ($isunknown({plan_ready, row_req_valid, desc_valid, plan_start, undo_valid, room,
                        entry_valid, set_end_valid, pend_valid, plan_sum_valid, planning_idle,
                        budget_idle, cand_ready, undo_ready, tracker_idle})) begin
          fail("control output unknown");
        end
        if (sum_index < request_index && !plan_sum_valid && planning_idle)
          fail($sformatf("planning_idle while plan %0d is held", sum_index));
        monitor_requests();
        monitor_descriptors();
        monitor_pend();
        monitor_sums();
        monitor_streams();
      end
      if (!finished && cycle > watchdog_limit)
        close_test($sformatf("watchdog, %0d cycles", watchdog_limit));
    end
  end

  function automatic void monitor_requests();
    if (plan_fired) begin
      budget_plan p = plans[request_index];
      p.requested = 1'b1;
      p.request_cycle = cycle;
      tag_busy[p.tag] = 1'b1;
      request_index++;
      last_progress = cycle;
    end
    if (row_fired) begin
      row_read_t r;
      check(row_req.cell_index < Cells && row_req.row < RowsPerBank,
            $sformatf("row read of cell %0d row %0d", row_req.cell_index, row_req.row));
      r.due = cycle + RowReadLatency;
      r.cell_index = row_req.cell_index;
      r.row = row_req.row;
      row_reads.push_back(r);
    end
    if (plan_start) begin
      if (sum_index >= plans.size() || !plans[sum_index].requested) begin
        fail("plan_start without a plan");
      end else begin
        budget_plan p = plans[sum_index];
        p.starts_seen++;
        check(tracker_idle, "plan_start while the tracker is busy");
        check(limits.cand_limit == p.cfg.cand_limit && limits.cce_limit == p.cfg.cce_limit,
              $sformatf("plan %0d: limits %0d/%0d, expected %0d/%0d", p.number, limits.cand_limit,
                        limits.cce_limit, p.cfg.cand_limit, p.cfg.cce_limit));
      end
    end
  endfunction

  // Hash engine model: the candidates of each expected descriptor, with the ids the DUT chose
  function automatic void monitor_descriptors();
    if (desc_fired) begin
      budget_plan p;
      int unsigned j;
      last_progress = cycle;
      if (sum_index >= plans.size() || !plans[sum_index].requested) begin
        fail($sformatf("descriptor without a plan: %s", desc_text(desc)));
        return;
      end
      p = plans[sum_index];
      j = p.descs_seen++;
      check(desc.tag == p.tag, $sformatf("plan %0d: descriptor tag %0d, expected %0d", p.number,
                                         desc.tag, p.tag));
      if (j >= p.descs.size()) begin
        fail($sformatf("plan %0d: extra descriptor %s", p.number, desc_text(desc)));
        return;
      end
      p.seen_descs.push_back(desc);
      check(same_desc(desc, p.descs[j].desc),
            $sformatf("plan %0d descriptor %0d: %s, expected %s", p.number, j, desc_text(desc),
                      desc_text(p.descs[j].desc)));
      foreach (p.descs[j].levels[n]) begin
        cand_t c = '0;
        c.tag = desc.tag;
        c.carrier = desc.carrier;
        c.set = desc.set;
        c.common = desc.common;
        c.occasion = desc.occasion;
        c.level = LevelW'(p.descs[j].levels[n]);
        c.start = CceW'(p.descs[j].starts[n]);
        c.vids = desc.vids;
        hash_fifo.push_back(c);
      end
      if (desc.set_last) begin
        cand_t c = '0;
        c.set_end = 1'b1;
        c.tag = desc.tag;
        c.carrier = desc.carrier;
        c.set = desc.set;
        c.common = desc.common;
        hash_fifo.push_back(c);
      end
    end
    if (cand_fired) begin
      void'(hash_fifo.pop_front());
      last_progress = cycle;
    end
    if (entry_valid) begin
      entries_written++;
      last_entry_cycle = cycle;
    end
    if (undo_valid_seen && undo_ready_seen) undos_seen++;
  endfunction

  // Emitter model: every admitted entry against the reference, in order
  function automatic void monitor_pend();
    if (pend_fired) begin
      budget_plan p;
      last_progress = cycle;
      pend_taken++;
      pend_busy_until = cycle + 2;
      if (end_index >= plans.size() || !plans[end_index].requested) begin
        fail($sformatf("entry without a plan, tag %0d plan_end %0d", pend.tag, pend.plan_end));
        return;
      end
      p = plans[end_index];
      check(pend.tag == p.tag, $sformatf("plan %0d: entry tag %0d, expected %0d", p.number,
                                         pend.tag, p.tag));
      if (pend.plan_end) begin
        check(p.entries_seen == p.entries.size(),
              $sformatf("plan %0d: plan end after %0d of %0d entries", p.number, p.entries_seen,
                        p.entries.size()));
        check_context(p);
        p.end_seen = 1'b1;
        p.end_cycle = cycle;
        end_index++;
        begin
          free_t f;
          f.due = cycle + 1 + $urandom % (free_delay_max + 1);
          f.tag = p.tag;
          frees.push_back(f);
        end
      end else if (p.entries_seen >= p.entries.size()) begin
        fail($sformatf("plan %0d: extra entry %s", p.number, entry_text(entry_seen(pend))));
      end else begin
        ref_entry_t want = p.entries[p.entries_seen++];
        ref_entry_t seen = entry_seen(pend);
        check(same_entry(seen, want),
              $sformatf("plan %0d entry %0d: %s, expected %s", p.number, p.entries_seen - 1,
                        entry_text(seen), entry_text(want)));
      end
    end
    if (ctx_free_valid) begin
      bit found = 1'b0;
      foreach (plans[i]) begin
        if (!found && plans[i].end_seen && !plans[i].freed && plans[i].tag == ctx_free_tag) begin
          plans[i].freed = 1'b1;
          found = 1'b1;
        end
      end
      check(found, $sformatf("release of tag %0d with no plan ended", ctx_free_tag));
      tag_busy[ctx_free_tag] = 1'b0;
    end
  endfunction

  function automatic void monitor_sums();
    if (plan_sum_valid) begin
      budget_plan p;
      plan_ends_written++;
      last_progress = cycle;
      if (sum_index >= plans.size() || !plans[sum_index].requested) begin
        fail("plan_sum without a plan");
        return;
      end
      p = plans[sum_index];
      p.sum_seen = 1'b1;
      p.sum_cycle = cycle;
      sum_index++;
      check(plan_sum == p.summary,
            $sformatf({"plan %0d: plan_sum cell %0d kept %0d/%0d dropped %0d overflow %0d,",
                       " expected cell %0d kept %0d/%0d dropped %0d overflow %0d"}, p.number,
                      plan_sum.cell_index, plan_sum.kept_cands, plan_sum.kept_cces,
                      plan_sum.dropped_sets, plan_sum.common_overflow, p.summary.cell_index,
                      p.summary.kept_cands, p.summary.kept_cces, p.summary.dropped_sets,
                      p.summary.common_overflow));
      if (!plan_sum.common_overflow)
        check(plan_sum.kept_cands <= p.cfg.cand_limit && plan_sum.kept_cces <= p.cfg.cce_limit,
              $sformatf("plan %0d: kept totals over the limits", p.number));
      check(p.starts_seen == 1, $sformatf("plan %0d: %0d plan_start pulses", p.number,
                                          p.starts_seen));
      check(p.descs_seen >= p.descs_needed && p.descs_seen <= p.descs.size(),
            $sformatf("plan %0d: %0d descriptors sent, %0d needed of %0d", p.number,
                      p.descs_seen, p.descs_needed, p.descs.size()));
    end
  endfunction

  function automatic void monitor_streams();
    if (desc_stalled && !(desc_valid_seen && desc == desc_stalled_data))
      fail("descriptor dropped or changed while stalled");
    desc_stalled = desc_valid_seen && !desc_ready;
    desc_stalled_data = desc;
    if (pend_stalled && !(pend_valid_seen && pend == pend_stalled_data))
      fail("pending entry dropped or changed while stalled");
    pend_stalled = pend_valid_seen && !pend_ready;
    pend_stalled_data = pend;
    if (row_stalled && !(row_req_valid_seen && row_req == row_stalled_data))
      fail("row request dropped or changed while stalled");
    row_stalled = row_req_valid_seen && !row_req_ready;
    row_stalled_data = row_req;
    if (undo_stalled && !(undo_valid_seen && undo == undo_stalled_data))
      fail("undo dropped or changed while stalled");
    undo_stalled = undo_valid_seen && !undo_ready_seen;
    undo_stalled_data = undo;
  endfunction

  // Neighbour models, driven at the falling edge
  always @(negedge clk) begin
    if (active) begin
      // Hash engine
      desc_ready = ($urandom % 100) < desc_ready_percent;
      if (!(cand_valid && !cand_fired)) begin
        cand_valid = hash_fifo.size() != 0 && ($urandom % 100) < cand_percent;
        cand = cand_valid ? hash_fifo[0] : cand_t'($urandom);
      end

      // Store row port, exactly RowReadLatency cycles after the handshake
      row_req_ready = ($urandom % 100) < row_ready_percent;
      if (row_reads.size() != 0 && row_reads[0].due == cycle + 1) begin
        row_read_t r;
        r = row_reads.pop_front();
        row_rsp_valid = 1'b1;
        row_rsp = (r.row < NumCoresets) ? row_rsp_t'(coreset_rows[r.cell_index][r.row]) :
            row_rsp_t'(set_rows[r.cell_index][r.row-NumCoresets]);
      end else begin
        row_rsp_valid = 1'b0;
        row_rsp = row_rsp_t'({$urandom, $urandom, $urandom, $urandom});
      end

      // Emitter
      pend_ready = ($urandom % 100) < pend_percent;
      if (frees.size() != 0 && frees[0].due <= cycle + 1) begin
        free_t f;
        f = frees.pop_front();
        ctx_free_valid = 1'b1;
        ctx_free_tag = TagW'(f.tag);
      end else begin
        ctx_free_valid = 1'b0;
        ctx_free_tag = TagW'($urandom);
      end
      emitter_busy = ctx_free_valid || frees.size() != 0 || cycle < pend_busy_until;
    end
  end

  // Calendar model: plan requests in order, each once its tag is free
  task automatic calendar_thread(input int unsigned first, input int unsigned run);
    for (int unsigned k = first; k < plans.size() && run == reset_count; k++) begin
      budget_plan p = plans[k];
      while (run == reset_count && tag_busy[next_tag]) @(negedge clk);
      while (run == reset_count && !just_reset && plan_gap_percent != 0 &&
             ($urandom % 100) < plan_gap_percent)
        @(negedge clk);
      just_reset = 1'b0;
      if (run != reset_count) break;
      p.tag = next_tag;
      p.request.tag = TagW'(next_tag);
      next_tag = (next_tag + 1) % NumContexts;
      plan = p.request;
      plan_valid = 1'b1;
      do @(negedge clk); while (!plan_fired && run == reset_count);
      plan_valid = 1'b0;
      plan = plan_req_t'({$urandom, $urandom, $urandom, $urandom});
    end
  endtask

  // Runs plans first to the end of the list until every one is planned, and released when asked
  task automatic run_plans(input int unsigned first, input bit to_release = 1'b1,
                           input longint unsigned max_cycles = 400000);
    int unsigned run = reset_count;
    longint unsigned started = cycle;
    request_index = first;
    fork
      calendar_thread(first, run);
    join_none
    last_progress = cycle;
    forever begin
      bit all_done = 1'b1;
      @(negedge clk);
      if (run != reset_count) break;
      for (int unsigned k = first; k < plans.size(); k++)
        all_done &= plans[k].sum_seen && (!to_release || plans[k].freed);
      if (all_done) break;
      if (cycle - last_progress > 30000 || cycle - started > max_cycles) begin
        for (int unsigned k = first; k < plans.size(); k++)
          if (!(plans[k].sum_seen && plans[k].freed))
            $display("%s", $sformatf(
                {"plan %0d: tag %0d requested %0d, %0d of %0d descriptors, sum %0d,",
                 " %0d of %0d entries, end %0d, freed %0d"},
                k, plans[k].tag, plans[k].requested, plans[k].descs_seen, plans[k].descs.size(),
                plans[k].sum_seen, plans[k].entries_seen, plans[k].entries.size(),
                plans[k].end_seen, plans[k].freed));
        close_test($sformatf("no progress, %0d candidates queued in the hash model",
                             hash_fifo.size()));
      end
    end
    wait fork;
  endtask

  task automatic settle();
    int unsigned waited = 0;
    while (!(budget_idle && tracker_idle && planning_idle) && waited < 3000) begin
      @(negedge clk);
      waited++;
    end
    check(budget_idle && tracker_idle && planning_idle,
          $sformatf("idle %0d, tracker idle %0d, planning_idle %0d after draining", budget_idle,
                    tracker_idle, planning_idle));
    repeat (8) @(negedge clk);
    check(hash_fifo.size() == 0 && !pend_valid_seen && !desc_valid_seen, "output after draining");
  endtask

  // Reset, asserted at a random point inside a cycle and released at a falling edge after at
  // least one rising edge, as the reset synchronizer gives
  task automatic reset_dut(input int unsigned hold_cycles = 4);
    #(real'($urandom % 2353) / 1000.0);
    rst_n = 1'b0;
    reset_count++;
    flush_model();

    // Neighbours share the reset, so their valids drop with it
    plan_valid = 1'b0;
    cand_valid = 1'b0;
    row_rsp_valid = 1'b0;
    ctx_free_valid = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    just_reset = 1'b1;
  endtask

  // Configuration
  int unsigned dci_pool[8] = '{12, 40, 41, 44, 56, 60, 72, 200};

  function automatic int unsigned pick_m(int unsigned size_class);
    case (size_class)
      0: return ($urandom % 3 == 0) ? $urandom % 3 : 0;
      1: return $urandom % 5;
      default: return ($urandom % 4 == 0) ? $urandom % 9 : 8;
    endcase
  endfunction

  function automatic void clear_config();
    for (int unsigned c = 0; c < MaxCells; c++) begin
      cell_cfg[c] = '0;
      cell_cfg[c].cell_id = CellIdW'($urandom);
      cell_cfg[c].c_rnti = RntiW'($urandom);
      for (int unsigned p = 0; p < NumCoresets; p++) coreset_rows[c][p] = '0;
      for (int unsigned k = 0; k < NumSets; k++) begin
        set_rows[c][k] = '0;
        set_rows[c][k].prio = SetW'(k);
      end
    end
  endfunction

  function automatic void setup_cell(int unsigned c, int unsigned cand_limit,
                                     int unsigned cce_limit, int unsigned n_ci = 0);
    cell_cfg[c].configured = 1'b1;
    cell_cfg[c].cand_limit = CandLimitW'(cand_limit);
    cell_cfg[c].cce_limit = CceCntW'(cce_limit);
    cell_cfg[c].n_ci = CellW'(n_ci);
    cell_cfg[c].scheduled = 1'b0;
  endfunction

  function automatic void setup_coreset(int unsigned c, int unsigned p, int unsigned n_cce,
                                        int unsigned duration = 1);
    coreset_rows[c][p].enable = 1'b1;
    coreset_rows[c][p].n_cce = NCceW'(n_cce);
    coreset_rows[c][p].duration = 2'(duration);
    coreset_rows[c][p].scrambling_id = 16'($urandom);
  endfunction

  function automatic void setup_set(int unsigned c, int unsigned k, bit common, int unsigned p,
                                    int unsigned prio, bit [13:0] symbols,
                                    int unsigned dci_size0, int unsigned dci_size1,
                                    bit [NumLevels-1:0][MW-1:0] m,
                                    bit scrambling_class = 1'b1);
    set_rows[c][k].enable = 1'b1;
    set_rows[c][k].common = common;
    set_rows[c][k].coreset = CoresetW'(p);
    set_rows[c][k].prio = SetW'(prio);
    set_rows[c][k].symbols = symbols;
    set_rows[c][k].scrambling_class = common ? 1'b0 : scrambling_class;
    set_rows[c][k].group_mask = 2'b11;
    set_rows[c][k].periodicity = PeriodW'(1);
    set_rows[c][k].duration = PeriodW'(1);
    set_rows[c][k].dci_size0 = DciW'(dci_size0);
    set_rows[c][k].dci_size1 = DciW'(dci_size1);
    set_rows[c][k].m = m;
  endfunction

  function automatic bit [NumLevels-1:0][MW-1:0] levels(int unsigned l1, int unsigned l2,
                                                        int unsigned l4, int unsigned l8,
                                                        int unsigned l16);
    return {MW'(l16), MW'(l8), MW'(l4), MW'(l2), MW'(l1)};
  endfunction

  function automatic int unsigned random_limit(int unsigned top);
    case ($urandom % 8)
      0: return top;
      1: return $urandom % 8;
      2, 3: return $urandom % (top + 1);
      default: return $urandom % 200;
    endcase
  endfunction

  function automatic void random_config(int unsigned size_class);
    clear_config();
    for (int unsigned c = 0; c < Cells; c++) begin
      int unsigned pool_coreset[$];
      int unsigned pool_symbol[$];
      int unsigned prios[$];
      int unsigned enabled_sets = 0;
      setup_cell(c, random_limit(MaxCandLimit), random_limit(2048), $urandom % 8);
      cell_cfg[c].cell_id = CellIdW'($urandom);
      cell_cfg[c].c_rnti = RntiW'($urandom);
      if (Cfg.CrossCarrier && c != 0 && $urandom % 3 == 0) begin
        int unsigned scheduler = $urandom % c;
        if (cell_cfg[scheduler].configured && !cell_cfg[scheduler].scheduled) begin
          cell_cfg[c].scheduled = 1'b1;
          cell_cfg[c].sched_cell = CellW'(scheduler);
        end
      end
      if (c != 0 && $urandom % 16 == 0) cell_cfg[c].configured = 1'b0;

      // CORESETs and the occasions the sets may use, at most eight
      for (int unsigned p = 0; p < NumCoresets; p++) begin
        if (p == 0 || $urandom % 2 == 0) begin
          int unsigned n_cce;
          case ($urandom % 6)
            0: n_cce = Cces;
            1: n_cce = 1 + $urandom % 4;
            default: n_cce = 1 + $urandom % Cces;
          endcase
          setup_coreset(c, p, n_cce, 1 + $urandom % 3);
        end
      end
      for (int unsigned i = 0; i < 1 + $urandom % 8; i++) begin
        int unsigned p = $urandom % NumCoresets;
        int unsigned s;
        if (!coreset_rows[c][p].enable) p = 0;
        s = $urandom % (15 - coreset_rows[c][p].duration);
        if (!((p * 16 + s) inside {pool_coreset})) begin
          pool_coreset.push_back(p * 16 + s);
          pool_symbol.push_back(s);
        end
      end

      // Sets, prio a random permutation
      for (int unsigned k = 0; k < NumSets; k++) prios.push_back(k);
      prios.shuffle();
      for (int unsigned k = 0; k < NumSets; k++) begin
        int unsigned pick = $urandom % pool_coreset.size();
        int unsigned p = pool_coreset[pick] / 16;
        bit [13:0] symbols = '0;
        bit [NumLevels-1:0][MW-1:0] m;
        int unsigned dci_size0 = dci_pool[$urandom % 8];
        int unsigned dci_size1 = 0;
        foreach (pool_coreset[i])
          if (pool_coreset[i] / 16 == p && (i == pick || $urandom % 3 == 0))
            symbols[pool_symbol[i]] = 1'b1;
        for (int unsigned level = 0; level < NumLevels; level++) m[level] = MW'(pick_m(size_class));
        case ($urandom % 4)
          0: dci_size1 = dci_pool[$urandom % 8];
          1: dci_size1 = dci_size0;
          default: dci_size1 = 0;
        endcase
        setup_set(c, k, $urandom % 4 == 0, p, prios[k], symbols, dci_size0, dci_size1, m,
                  1'($urandom % 2));
        set_rows[c][k].enable = ($urandom % 10) < 7;
        if (set_rows[c][k].enable) enabled_sets++;
        set_rows[c][k].group_mask = 2'($urandom);
      end
      if (enabled_sets == 0) set_rows[c][0].enable = 1'b1;
    end
    derive_summaries();
  endfunction

  // A plan of a random scheduling cell with random carriers joined
  function automatic budget_plan random_plan(int unsigned mode);
    bit [MaxCells-1:0][NumSets-1:0] mask;
    int unsigned cells[$];
    int unsigned c;
    budget_plan p;
    for (int unsigned i = 0; i < Cells; i++)
      if (cell_cfg[i].configured && !cell_cfg[i].scheduled) cells.push_back(i);
    c = cells[$urandom % cells.size()];
    do begin
      mask = '0;
      for (int unsigned k = 0; k < NumSets; k++) begin
        if (!set_rows[c][k].enable) continue;
        mask[c][k] = ($urandom % 10) < 8;
        if (!set_rows[c][k].common)
          for (int unsigned d = 0; d < MaxCells; d++)
            if (schedules(c, d) && set_rows[d][k].enable) mask[d][k] = ($urandom % 10) < 7;
      end
    end while (mask == '0);
    p = new_plan(c, mask);
    if (mode == 0) formula_candidates(p);
    else random_candidates(p);
    compute_reference(p);
    return p;
  endfunction

  function automatic bit [MaxCells-1:0][NumSets-1:0] own_mask(int unsigned c);
    bit [MaxCells-1:0][NumSets-1:0] mask = '0;
    for (int unsigned k = 0; k < NumSets; k++) mask[c][k] = set_rows[c][k].enable;
    return mask;
  endfunction

  function automatic void report_plan(budget_plan p, string what);
    $display("%s: plan %0d kept %0d/%0d of limits %0d/%0d, %0d dropped, overflow %0d, %0d entries",
             what, p.number, p.summary.kept_cands, p.summary.kept_cces, p.cfg.cand_limit,
             p.cfg.cce_limit, p.summary.dropped_sets, p.summary.common_overflow, p.entries.size());
  endfunction

  // Tests

  // Sets landing exactly on a limit, then one over by a candidate or by a CCE
  task automatic test_limits_exact();
    budget_plan p;
    int unsigned first;
    int unsigned base_starts[$] = '{0, 1, 2, 3, 4, 5, 6, 7};

    for (int unsigned round = 0; round < 9; round++) begin
      int unsigned cand_limit = 1000;
      int unsigned cce_limit = 2048;
      bit first_common = round >= 5;
      clear_config();
      case (round)
        0: cand_limit = 9;
        1: cce_limit = 10;
        2: cand_limit = 9;
        3: cand_limit = 9;
        4: cand_limit = 0;
        5: begin
          cand_limit = 9;
          cce_limit = 10;
        end
        6: cand_limit = 8;
        7: cce_limit = 9;
        default: begin
          cand_limit = 9;
          cce_limit = 10;
        end
      endcase
      setup_cell(0, cand_limit, cce_limit);
      setup_coreset(0, 0, Cces);
      setup_set(0, 0, first_common, 0, 0, 14'h0001, 40, 0, levels(8, 1, 0, 0, 0));
      setup_set(0, 1, 1'b0, 0, 1, 14'h0001, (round == 0) ? 44 : 40, 0, levels(1, 0, 0, 0, 0),
                !first_common);
      setup_set(0, 2, 1'b0, 0, 2, 14'h0001, 40, 0, levels(1, 0, 0, 0, 0), !first_common);
      if (round == 8) setup_set(0, 3, 1'b1, 0, 3, 14'h0001, 40, 0, levels(8, 1, 0, 0, 0));
      derive_summaries();
      first = plans.size();
      p = new_plan(0, own_mask(0));

      // Set 0: nine candidates on ten CCEs
      if (round != 4) begin
        script(p, 0, 0, base_starts);
        script(p, 0, 1, '{8});
      end
      case (round)
        // One more candidate on CCEs already counted
        0: begin
          script(p, 1, 0, '{0});
          script(p, 2, 0, '{0});
        end
        // One more CCE
        1: begin
          script(p, 1, 0, '{12});
          script(p, 2, 0, '{0});
        end
        // Nothing new keeps the set, then one candidate over
        2: begin
          script(p, 1, 0, '{3});
          script(p, 2, 0, '{13});
        end
        // Set 1 brings the totals to the limit exactly
        3: begin
          p.descs[0].levels.delete();
          p.descs[0].starts.delete();
          script(p, 0, 0, base_starts);
          script(p, 1, 0, '{8});
          script(p, 2, 0, '{9});
        end
        // A zero limit keeps an empty set and drops the first candidate
        4: script(p, 2, 0, '{5});
        // Common set exactly on both limits
        5: begin
          script(p, 1, 0, '{2});
          script(p, 2, 0, '{14});
        end
        // Common set over by one candidate, or by one CCE
        6, 7: begin
          script(p, 1, 0, '{2});
        end
        // Two common sets on the limits together
        default: begin
          script(p, 2, 0, '{0});
          script(p, 3, 0, base_starts);
          script(p, 3, 1, '{8});
        end
      endcase
      compute_reference(p);
      report_plan(p, $sformatf("limits_exact round %0d", round));
      run_plans(first);
    end

    // Expected outcomes, stated here as well as by the reference
    check(plans[0].summary.kept_cands == 9 && plans[0].summary.dropped_sets == 2,
          "round 0 outcome");
    check(plans[1].summary.kept_cces == 10 && plans[1].summary.dropped_sets == 2,
          "round 1 outcome");
    check(plans[2].summary.kept_cands == 9 && plans[2].summary.dropped_sets == 1,
          "round 2 outcome");
    check(plans[3].summary.kept_cands == 9 && plans[3].summary.dropped_sets == 1,
          "round 3 outcome");
    check(plans[4].summary.kept_cands == 0 && plans[4].summary.dropped_sets == 1,
          "round 4 outcome");
    check(plans[5].summary.kept_cands == 9 && plans[5].summary.dropped_sets == 1 &&
          !plans[5].summary.common_overflow, "round 5 outcome");
    check(plans[6].summary.common_overflow && plans[6].summary.dropped_sets == 2,
          "round 6 outcome");
    check(plans[7].summary.common_overflow && plans[7].summary.dropped_sets == 2,
          "round 7 outcome");
    check(!plans[8].summary.common_overflow && plans[8].summary.dropped_sets == 0,
          "round 8 outcome");
    settle();
  endtask

  // Common sets alone over the limits, with user-specific sets behind them
  task automatic test_common_overflow();
    budget_plan p;
    pend_percent = 40;
    for (int unsigned round = 0; round < 12; round++) begin
      int unsigned first = plans.size();
      clear_config();
      setup_cell(0, (round % 3 == 0) ? 0 : MaxCandLimit, (round % 3 == 1) ? 5 : 2048);
      setup_coreset(0, 0, Cces);
      setup_coreset(0, 1, (Cces > 48) ? 48 : Cces, 2);
      setup_set(0, 0, 1'b1, 0, 0, 14'h0005, 40, 56, levels(8, 4, 2, 1, 1));
      setup_set(0, 4, 1'b1, 1, 0, 14'h0100, 41, 0, levels(2, 2, 2, 2, 2));
      setup_set(0, 1, 1'b0, 0, 3, 14'h0001, 40, 0, levels(0, 0, 0, 0, 0));
      setup_set(0, 2, 1'b0, 1, 1, 14'h0100, 41, 44, levels(1, 1, 1, 1, 1));
      setup_set(0, 3, 1'b0, 0, 2, 14'h0004, 56, 0, levels(2, 0, 0, 0, 0));
      derive_summaries();
      p = new_plan(0, own_mask(0));
      formula_candidates(p);

      // Every third round puts the candidate limit exactly on the common sets' total
      if (round % 3 == 2) begin
        int unsigned common_total = 0;
        compute_reference(p);
        foreach (p.entries[i]) if (p.entries[i].common) common_total += p.entries[i].variant_count;
        p.cfg.cand_limit = CandLimitW'(common_total);
        cell_cfg[0].cand_limit = p.cfg.cand_limit;
      end
      compute_reference(p);
      report_plan(p, $sformatf("common_overflow round %0d", round));
      run_plans(first, round % 2 == 0);
      while (!planning_idle) @(negedge clk);
      if (round % 3 == 0) check(p.summary.common_overflow, "no overflow with a zero limit");
      if (round % 3 == 2) check(!p.summary.common_overflow, "overflow with the limit on the total");
    end
    while (end_index < request_index || frees.size() != 0 || ctx_free_valid) @(negedge clk);
    settle();
  endtask

  // A large user-specific set that overflows at its last new candidate and is rolled back
  task automatic test_late_rollback();
    budget_plan p;
    int unsigned first;
    int unsigned total;
    bit [MaxCells-1:0][NumSets-1:0] mask;
    for (int unsigned round = 0; round < 3; round++) begin
      clear_config();
      setup_cell(0, MaxCandLimit, 2048);
      setup_coreset(0, 0, Cces);
      setup_coreset(0, 1, Cces);
      setup_set(0, 0, 1'b1, 0, 0, 14'h0001, 40, 0, levels(2, 2, 0, 0, 0));
      setup_set(0, 1, 1'b0, 0, 0, 14'h00FF, 44, 56, levels(8, 8, 8, 8, 8));
      setup_set(0, 2, 1'b0, 0, 1, 14'h0002, 40, 0, levels(4, 4, 0, 0, 0));
      derive_summaries();
      first = plans.size();
      mask = own_mask(0);
      p = new_plan(0, mask);
      formula_candidates(p);
      compute_reference(p);

      // Totals after set 1 with everything kept, then the limit one below them
      total = 0;
      for (int unsigned i = 0; i < p.entries.size(); i++)
        if (p.entries[i].set != 2) total += p.entries[i].variant_count;
      if (round == 0) p.cfg.cand_limit = CandLimitW'((total > MaxCandLimit) ? MaxCandLimit : total);
      else p.cfg.cand_limit = CandLimitW'((total - 1 > MaxCandLimit) ? MaxCandLimit : total - 1);
      cell_cfg[0].cand_limit = p.cfg.cand_limit;
      compute_reference(p);
      report_plan(p, $sformatf("late_rollback round %0d", round));
      pend_percent = (round == 2) ? 30 : 100;
      run_plans(first);
      $display("%s", $sformatf(
          {"late_rollback round %0d: %0d trial entries rolled back, plan_sum %0d cycles",
           " and plan end %0d cycles after the request"},
          round, p.rollback_entries, p.sum_cycle - p.request_cycle, p.end_cycle - p.request_cycle));
    end
    settle();
  endtask

  // The consumer stalls until the pending list is full, then drains it
  task automatic test_pending_full();
    int unsigned first = plans.size();
    longint unsigned stall_start;

    // The candidate limit falls inside the first user-specific set, so every plan rolls back
    // a trial while the list is full
    clear_config();
    setup_cell(0, 500, 2048);
    for (int unsigned p = 0; p < NumCoresets; p++) setup_coreset(0, p, Cces);
    setup_set(0, 0, 1'b1, 0, 0, 14'h0007, 40, 44, levels(8, 8, 8, 8, 8));
    setup_set(0, 1, 1'b1, 1, 0, 14'h0070, 40, 0, levels(8, 8, 8, 8, 8));
    setup_set(0, 2, 1'b0, 2, 0, 14'h0300, 41, 56, levels(8, 8, 8, 8, 8));
    setup_set(0, 3, 1'b0, 0, 1, 14'h0001, 60, 0, levels(8, 8, 8, 8, 8));
    derive_summaries();
    for (int unsigned k = 0; k < 8; k++) begin
      budget_plan p = new_plan(0, own_mask(0));
      formula_candidates(p);
      compute_reference(p);
    end
    pend_percent = 0;
    stall_start = cycle;
    fork
      run_plans(first);
      begin
        while (cycle - last_entry_cycle < 3000 || cycle - stall_start < 3000) @(negedge clk);
        $display("%s", $sformatf(
            {"pending_full: consumer stalled %0d cycles, %0d entries written, %0d undone,",
             " %0d plan ends"},
            cycle - stall_start, entries_written, undos_seen, plan_ends_written));
        check(entries_written - undos_seen + plan_ends_written >= Cfg.PendingDepth / 2,
              "pending list never filled");
        pend_percent = 60;
      end
    join
    settle();
  endtask

  // Two sets with identical candidates, and a third with the same candidates in a new size
  task automatic test_identical_sets();
    for (int unsigned round = 0; round < 6; round++) begin
      budget_plan p;
      int unsigned first = plans.size();
      clear_config();
      setup_cell(0, (round < 3) ? MaxCandLimit : 60, 2048, round);
      setup_coreset(0, round % 3, Cces - round);
      setup_set(0, 0, 1'b0, round % 3, 0, 14'h0003, 40, 0, levels(8, 4, 2, 1, 1));
      setup_set(0, 1, 1'b0, round % 3, 1, 14'h0003, 40, 0, levels(8, 4, 2, 1, 1));
      setup_set(0, 2, 1'b0, round % 3, 2, 14'h0003, 44, 40, levels(8, 4, 2, 1, 1));
      setup_set(0, 3, 1'b1, round % 3, 0, 14'h0003, 40, 0, levels(8, 4, 2, 1, 1));
      setup_set(0, 4, 1'b1, round % 3, 0, 14'h0003, 40, 0, levels(8, 4, 2, 1, 1));
      derive_summaries();
      p = new_plan(0, own_mask(0));
      formula_candidates(p);
      compute_reference(p);
      report_plan(p, $sformatf("identical_sets round %0d", round));
      run_plans(first);
    end
    settle();
  endtask

  // Random configurations, plans and backpressure
  task automatic test_random(input int unsigned batches, input bit with_resets);
    for (int unsigned batch = 0; batch < batches; batch++) begin
      int unsigned first = plans.size();
      random_config(batch % 3);
      desc_ready_percent = (batch % 5 == 0) ? 100 : 20 + $urandom % 80;
      cand_percent = (batch % 5 == 0) ? 100 : 20 + $urandom % 80;
      pend_percent = (batch % 5 == 1) ? 100 : 5 + $urandom % 95;
      row_ready_percent = 30 + $urandom % 70;
      plan_gap_percent = $urandom % 50;
      free_delay_max = $urandom % 40;
      for (int unsigned k = 0; k < 12; k++) void'(random_plan($urandom % 2));
      if (with_resets && batch % 2 == 1) begin
        fork
          run_plans(first);
          begin
            repeat (20 + $urandom % 3000) @(negedge clk);
            reset_dut(1 + $urandom % 6);
          end
        join_any
        wait fork;
      end else begin
        // The next configuration may arrive once planning is idle, before the emitter is done
        run_plans(first, batch % 2 == 0);
        while (!planning_idle) @(negedge clk);
      end
    end
    while (end_index < request_index || frees.size() != 0 || ctx_free_valid) @(negedge clk);
    settle();
    report_mix();
  endtask

  function automatic void report_mix();
    int unsigned drops = 0;
    int unsigned rollbacks = 0;
    int unsigned overflows = 0;
    int unsigned cross_carrier = 0;
    int unsigned entries = 0;
    int unsigned checked = 0;
    foreach (plans[i]) begin
      bit other_carrier = 1'b0;
      if (plans[i].abandoned || !plans[i].freed) continue;
      checked++;
      entries += plans[i].entries.size();
      if (plans[i].summary.dropped_sets != 0) drops++;
      if (plans[i].rollback_entries != 0) rollbacks++;
      if (plans[i].summary.common_overflow) overflows++;
      foreach (plans[i].descs[j])
        other_carrier |= plans[i].descs[j].desc.carrier != plans[i].cell_index;
      if (other_carrier) cross_carrier++;
    end
    $display("%s", $sformatf(
        {"mix: %0d plans checked to the end, %0d entries, %0d with drops, %0d with rollback,",
         " %0d common overflows, %0d with other carriers"},
        checked, entries, drops, rollbacks, overflows, cross_carrier));
  endfunction

  initial begin
    longint unsigned watchdog_arg;
    int unsigned gating_arg;
    wait (active);
    rst_n = 1'b1;
    plan_valid = 1'b0;
    plan = '0;
    desc_ready = 1'b0;
    cand_valid = 1'b0;
    cand = '0;
    row_req_ready = 1'b0;
    row_rsp_valid = 1'b0;
    row_rsp = '0;
    pend_ready = 1'b0;
    ctx_free_valid = 1'b0;
    ctx_free_tag = '0;
    emitter_busy = 1'b0;
    cycle = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "limits_exact";
    if ($value$plusargs("GATING=%d", gating_arg)) gating_on = (gating_arg != 0);
    watchdog_limit = 3_000_000;
    if ($value$plusargs("WATCHDOG=%d", watchdog_arg)) watchdog_limit = watchdog_arg;
    $display("budget %s (%0d CCEs): watchdog %0d cycles, clock gating %0s", test_name, Cces,
             watchdog_limit, gating_on ? "on" : "off");
    clear_config();
    derive_summaries();
    flush_model();

    check_reset_ports = (test_name == "reset_traffic");

    // Power-on reset, asserted before the first clock edge
    #0.1;
    rst_n = 1'b0;
    repeat (4 + $urandom % 8) @(negedge clk);
    rst_n = 1'b1;
    just_reset = 1'b1;

    case (test_name)
      "limits_exact": test_limits_exact();
      "common_overflow": test_common_overflow();
      "late_rollback": test_late_rollback();
      "pending_full": test_pending_full();
      "identical_sets": test_identical_sets();
      "random": test_random(24, 1'b0);
      "reset_traffic": test_random(16, 1'b1);
      default: close_test($sformatf("unknown test %s", test_name));
    endcase
    close_test("");
  end

endmodule
