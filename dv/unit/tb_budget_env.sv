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
      // The latch is open while the clock is low, so it passes the enable as it stands just
      // before the rising edge. A reset that sets the enables in the low phase clocks the units.
      budget_en_latched = budget_en;
      tracker_en_latched = tracker_en;
      clk = 1'b1;
      budget_clk = budget_en_latched;
      tracker_clk = tracker_en_latched;
      #1.177;
      clk = 1'b0;
      budget_clk = 1'b0;
      tracker_clk = 1'b0;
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
  logic                                 carrier_start;
  carrier_start_t                       carrier_info;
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
      .carrier_start (carrier_start),
      .carrier_info  (carrier_info),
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
      .carrier_start(carrier_start),
      .carrier_info (carrier_info),
      .cell_cfg     (cell_cfg),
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

  class ref_part;
    int unsigned index;
    int unsigned carrier;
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

  // One carrier of a plan: its parts in generation order and its expected outcome
  class ref_carrier;
    int unsigned cell_index;
    int unsigned first_part;
    int unsigned part_count;
    int unsigned first_desc;
    int unsigned desc_end;
    int unsigned needed_end;
    int unsigned first_entry;
    int unsigned rollback_entries;
    int unsigned cand_limit;
    int unsigned cce_limit;
    plan_sum_t   summary;
    // Progress
    int unsigned parts_sent;
    int unsigned parts_decided;
    int unsigned undos_seen;
  endclass

  class budget_plan;
    int unsigned     number;
    int unsigned     tag;
    int unsigned     cell_index;
    plan_req_t       request;
    cell_cfg_t       cfg;
    bit [15:0]       scrambling_id[NumCoresets];
    ref_desc         descs[$];
    ref_part         parts[$];
    ref_carrier      carriers[$];
    ref_entry_t      entries[$];
    plan_sum_t       summary;
    int unsigned     rollback_entries;
    // Progress
    bit              requested;
    bit              sum_seen;
    bit              end_seen;
    bit              freed;
    bit              abandoned;
    int unsigned     plan_starts;
    int unsigned     starts_seen;
    int unsigned     descs_seen;
    int unsigned     desc_next;
    int unsigned     sums_seen;
    int unsigned     entries_seen;
    desc_t           seen_descs[$];
    int unsigned     seen_index[$];
    longint unsigned request_cycle;
    longint unsigned sum_cycle;
    longint unsigned end_cycle;
    ctx_t            final_ctx;
  endclass

  budget_plan plans[$];
  budget_plan last_planned;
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
  int unsigned     tables_checked;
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
    $display("budget %s (%0d CCEs): %0d plans, %0d cycles, %0d table checks", test_name, Cces,
             plans.size(), cycle, tables_checked);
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

  // Expected descriptors of a plan, in generation order: the own carrier's parts, then those of
  // every scheduled carrier by ascending cell index
  function automatic budget_plan new_plan(int unsigned cell_index,
                                          bit [MaxCells-1:0][NumSets-1:0] mask);
    budget_plan plan_new = new();
    int unsigned order[$];
    int unsigned carrier_cells[$];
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
        if (!set_rows[cell_index][k].common && set_rows[cell_index][k].prio == prio)
          order.push_back(k);

    carrier_cells.push_back(cell_index);
    for (int unsigned d = 0; d < MaxCells; d++) if (d != cell_index) carrier_cells.push_back(d);

    foreach (carrier_cells[j]) begin
      ref_carrier rc = new();
      int unsigned d = carrier_cells[j];
      rc.cell_index = d;
      rc.first_part = plan_new.parts.size();
      rc.first_desc = plan_new.descs.size();
      rc.cand_limit = cell_cfg[d].cand_limit;
      rc.cce_limit = cell_cfg[d].cce_limit;

      foreach (order[i]) begin
        ref_part part;
        int unsigned k = order[i];
        set_row_t row = set_rows[cell_index][k];
        bit [NumLevels-1:0][MW-1:0] m_max;
        if (!mask[d][k] || (row.common && d != cell_index)) continue;
        part = new();
        part.index = k;
        part.carrier = d;
        part.common = row.common;
        part.first_desc = plan_new.descs.size();

        // Mmax over the carriers configured for the set, joined or not
        m_max = row.m;
        if (!row.common)
          for (int unsigned e = 0; e < MaxCells; e++)
            if (schedules(cell_index, e) && set_rows[e][k].enable)
              for (int unsigned level = 0; level < NumLevels; level++)
                if (set_rows[e][k].m[level] > m_max[level]) m_max[level] = set_rows[e][k].m[level];

        for (int unsigned s = 0; s < 14; s++) begin
          ref_desc rd;
          if (!row.symbols[s]) continue;
          rd = new();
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
        part.desc_count = plan_new.descs.size() - part.first_desc;
        if (part.desc_count != 0) plan_new.descs[plan_new.descs.size() - 1].desc.set_last = 1'b1;
        plan_new.parts.push_back(part);
      end
      rc.part_count = plan_new.parts.size() - rc.first_part;
      rc.desc_end = plan_new.descs.size();
      if (rc.part_count != 0) plan_new.carriers.push_back(rc);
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

  // Adds candidates to the first descriptor of a part, by default of the own carrier
  function automatic void script(budget_plan plan_ref, int unsigned set, int unsigned level,
                                 int unsigned starts[$], int signed carrier = -1);
    int unsigned d = (carrier < 0) ? plan_ref.cell_index : carrier;
    foreach (plan_ref.parts[i]) begin
      if (plan_ref.parts[i].index != set || plan_ref.parts[i].carrier != d) continue;
      foreach (starts[n]) begin
        plan_ref.descs[plan_ref.parts[i].first_desc].levels.push_back(level);
        plan_ref.descs[plan_ref.parts[i].first_desc].starts.push_back(starts[n]);
      end
      return;
    end
    $fatal(1, "set %0d of carrier %0d is not in plan %0d", set, d, plan_ref.number);
  endfunction

  // Admission by the counting rules, carrier after carrier. Totals count what is new for the
  // carrier, and entries carry what is new for the plan.
  function automatic void compute_reference(budget_plan plan_ref);
    bit cand_plan[int unsigned];
    bit cce_plan[int unsigned];
    plan_ref.entries.delete();
    plan_ref.rollback_entries = 0;

    foreach (plan_ref.carriers[j]) begin
      ref_carrier rc = plan_ref.carriers[j];
      bit          cand_in[int unsigned];
      bit          cce_in[int unsigned];
      int unsigned cand_total = 0;
      int unsigned cce_total = 0;
      bit          own = rc.cell_index == plan_ref.cell_index;
      bit          overflow_checked = !own;
      bit          common_overflow = 1'b0;
      bit          dropping = 1'b0;
      int unsigned dropped = 0;
      rc.cand_limit = cell_cfg[rc.cell_index].cand_limit;
      rc.cce_limit = cell_cfg[rc.cell_index].cce_limit;
      rc.first_entry = plan_ref.entries.size();
      rc.needed_end = rc.desc_end;
      rc.rollback_entries = 0;

      for (int unsigned i = rc.first_part; i < rc.first_part + rc.part_count; i++) begin
        ref_part part = plan_ref.parts[i];
        bit new_cand[int unsigned];
        bit new_cce[int unsigned];
        bit plan_cand[int unsigned];
        bit plan_cce[int unsigned];
        ref_entry_t part_entries[$];
        int unsigned squash_at = 0;
        bit squashed = 1'b0;

        if (!part.common && !overflow_checked) begin
          overflow_checked = 1'b1;
          common_overflow = cand_total > rc.cand_limit || cce_total > rc.cce_limit;
          if (common_overflow) rc.needed_end = part.first_desc;
        end
        if (!part.common && (common_overflow || dropping)) begin
          part.kept = 1'b0;
          dropped++;
          continue;
        end

        // Trial of the whole part
        for (int unsigned n = part.first_desc; n < part.first_desc + part.desc_count; n++) begin
          ref_desc rd = plan_ref.descs[n];
          foreach (rd.levels[m]) begin
            ref_entry_t e;
            int unsigned size = 1 << rd.levels[m];
            e.carrier = rd.desc.carrier;
            e.set = part.index;
            e.common = part.common;
            e.coreset = rd.coreset;
            e.symbol = rd.symbol;
            e.level = rd.levels[m];
            e.start = rd.starts[m];
            e.variant_count = 0;
            e.variants = '{0, 0};
            e.cce_delta = '0;
            foreach (rd.variants[v]) begin
              int unsigned key = cand_key(rd.coreset, rd.symbol, e.level, e.start, rd.variants[v]);
              if (!cand_in.exists(key)) new_cand[key] = 1'b1;
              if (!cand_plan.exists(key) && !plan_cand.exists(key)) begin
                plan_cand[key] = 1'b1;
                e.variants[e.variant_count] = rd.variants[v];
                e.variant_count++;
              end
            end
            for (int unsigned x = 0; x < size; x++) begin
              int unsigned key = cce_key(rd.coreset, rd.symbol, e.start + x);
              if (!cce_in.exists(key)) new_cce[key] = 1'b1;
              if (!cce_plan.exists(key) && !plan_cce.exists(key)) begin
                plan_cce[key] = 1'b1;
                e.cce_delta[x] = 1'b1;
              end
            end
            if (!squashed && (cand_total + new_cand.num() > rc.cand_limit ||
                              cce_total + new_cce.num() > rc.cce_limit)) begin
              squashed = 1'b1;
              squash_at = part_entries.size();
            end
            if (e.variant_count != 0) part_entries.push_back(e);
          end
        end

        if (part.common || !squashed) begin
          part.kept = 1'b1;
          foreach (new_cand[key]) cand_in[key] = 1'b1;
          foreach (new_cce[key]) cce_in[key] = 1'b1;
          foreach (plan_cand[key]) cand_plan[key] = 1'b1;
          foreach (plan_cce[key]) cce_plan[key] = 1'b1;
          cand_total += new_cand.num();
          cce_total += new_cce.num();
          foreach (part_entries[n]) plan_ref.entries.push_back(part_entries[n]);
        end else begin
          part.kept = 1'b0;
          dropping = 1'b1;
          dropped++;
          rc.rollback_entries = squash_at;
          plan_ref.rollback_entries += squash_at;
          rc.needed_end = part.first_desc + part.desc_count;
        end
      end
      if (!overflow_checked)
        common_overflow = cand_total > rc.cand_limit || cce_total > rc.cce_limit;

      rc.summary = '0;
      rc.summary.cell_index = CellW'(plan_ref.cell_index);
      rc.summary.carrier = CellW'(rc.cell_index);
      rc.summary.frame = plan_ref.request.frame;
      rc.summary.slot = plan_ref.request.slot;
      rc.summary.kept_cands = CandCntW'(cand_total);
      rc.summary.kept_cces = CceCntW'(cce_total);
      rc.summary.dropped_sets = SetW'(dropped);
      rc.summary.common_overflow = common_overflow;
      if (own) plan_ref.summary = rc.summary;
    end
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
      ref_desc rd = plan_ref.descs[plan_ref.seen_index[j]];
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

  // Descriptor that the engine should send next. The unneeded rest of a carrier that has dropped
  // a part may be cut short anywhere, and the next carrier then follows.
  function automatic int unsigned next_desc(budget_plan p, desc_t seen);
    int unsigned j = p.desc_next;
    while (j < p.descs.size() && !same_desc(seen, p.descs[j].desc)) begin
      ref_carrier rc = carrier_at(p, j);
      if (rc == null || j < rc.needed_end) break;
      j = rc.desc_end;
    end
    p.desc_next = j + 1;
    return j;
  endfunction

  function automatic ref_carrier carrier_at(budget_plan p, int unsigned j);
    foreach (p.carriers[i])
      if (j >= p.carriers[i].first_desc && j < p.carriers[i].desc_end) return p.carriers[i];
    return null;
  endfunction

  function automatic ref_carrier carrier_of(budget_plan p, int unsigned cell_number);
    foreach (p.carriers[i]) if (p.carriers[i].cell_index == cell_number) return p.carriers[i];
    return null;
  endfunction

  // Every descriptor up to each carrier's needed end has been sent
  function automatic bit descs_complete(budget_plan p);
    int unsigned sent[int unsigned];
    foreach (p.seen_index[i]) sent[p.seen_index[i]] = 1'b1;
    foreach (p.carriers[i])
      for (int unsigned j = p.carriers[i].first_desc; j < p.carriers[i].needed_end; j++)
        if (!sent.exists(j)) return 1'b0;
    return 1'b1;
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
    last_planned = null;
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
             cand_ready_seen || undo_valid_seen || plan_sum_valid || plan_start || carrier_start))
          fail($sformatf({"valid or ready in reset: plan_ready %0d desc_valid %0d pend_valid %0d",
                          " row_req_valid %0d cand_ready %0d undo_valid %0d plan_sum_valid %0d",
                          " plan_start %0d carrier_start %0d"}, plan_ready_seen, desc_valid_seen,
                         pend_valid_seen, row_req_valid_seen, cand_ready_seen, undo_valid_seen,
                         plan_sum_valid, plan_start, carrier_start));
        desc_stalled = 1'b0;
        pend_stalled = 1'b0;
        row_stalled = 1'b0;
        undo_stalled = 1'b0;
      end else begin
        if ($isunknown({plan_ready, row_req_valid, desc_valid, plan_start, carrier_start,
                        undo_valid, room, entry_valid, set_end_valid, pend_valid, plan_sum_valid,
                        planning_idle, budget_idle, cand_ready, undo_ready, tracker_idle})) begin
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
        plans[sum_index].plan_starts++;
        check(tracker_idle, "plan_start while the tracker is busy");
        if (last_planned != null) begin
          check_rollbacks(last_planned, last_planned.carriers.size());
          check_tables(last_planned, last_planned.entries.size(), last_planned.final_ctx,
                       "after the plan");
        end
      end
    end
    if (carrier_start) on_carrier_start();
  endfunction

  // Carrier start: the carrier in order, the previous carrier decided and rolled back,
  // and the tracker's tables holding exactly the kept entries so far
  function automatic void on_carrier_start();
    budget_plan p;
    ref_carrier rc;
    if (sum_index >= plans.size() || !plans[sum_index].requested) begin
      fail("carrier start without a plan");
      return;
    end
    p = plans[sum_index];
    if (p.starts_seen >= p.carriers.size()) begin
      fail($sformatf("plan %0d: carrier start %0d of %0d carriers", p.number, p.starts_seen + 1,
                     p.carriers.size()));
      return;
    end
    rc = p.carriers[p.starts_seen];
    check(tracker_idle, $sformatf("plan %0d: carrier %0d starts while the tracker is busy",
                                  p.number, rc.cell_index));
    check(carrier_info.carrier == rc.cell_index && carrier_info.cell_index == p.cell_index,
          $sformatf("plan %0d: carrier start for cell %0d carrier %0d, expected %0d and %0d",
                    p.number, carrier_info.cell_index, carrier_info.carrier, p.cell_index,
                    rc.cell_index));
    if (p.starts_seen != 0) begin
      ref_carrier previous = p.carriers[p.starts_seen - 1];
      check(previous.parts_decided == previous.parts_sent && !undo_valid,
            $sformatf({"plan %0d carrier %0d starts before carrier %0d is decided (%0d of %0d",
                       " parts) or rolled back"}, p.number, rc.cell_index, previous.cell_index,
                      previous.parts_decided, previous.parts_sent));
      check_rollbacks(p, p.starts_seen);
      check_tables(p, rc.first_entry, ctx[p.tag], $sformatf("at the start of carrier %0d",
                                                            rc.cell_index));
    end
    p.starts_seen++;
  endfunction

  function automatic void check_rollbacks(budget_plan p, int unsigned count);
    for (int unsigned i = 0; i < count; i++)
      check(p.carriers[i].undos_seen == p.carriers[i].rollback_entries,
            $sformatf("plan %0d carrier %0d: %0d undos, expected %0d", p.number,
                      p.carriers[i].cell_index, p.carriers[i].undos_seen,
                      p.carriers[i].rollback_entries));
  endfunction

  // The tracker's plan-wide tables, read through the hierarchy
  function automatic bit tracker_cce(int unsigned occasion, int unsigned cce);
    return u_tracker.bitmap[occasion][cce / 16][cce % 16];
  endfunction

  function automatic bit tracker_node_valid(int unsigned word);
    return u_tracker.node_valid[word];
  endfunction

  function automatic bit tracker_node(int unsigned word, int unsigned position);
    return u_tracker.node_valid[word] && u_tracker.u_nodes.g_flops.memory[word][position];
  endfunction

  // Node table and bitmaps against the first entry_count entries of a plan, as ids of its context
  localparam int unsigned NodesPerOccasion = Cces + Cces / 2 + Cces / 4 + Cces / 8 + Cces / 16;
  localparam int unsigned WordsPerOccasion = (NodesPerOccasion + 3) / 4;
  localparam int unsigned NodeWords = MaxOccasions * WordsPerOccasion;

  function automatic int unsigned node_place(int unsigned occasion, int unsigned level,
                                             int unsigned start, int unsigned vid);
    int unsigned node = start >> level;
    for (int unsigned lower = 0; lower < level; lower++) node += Cces >> lower;
    return (occasion * WordsPerOccasion + node / 4) * 64 + (node % 4) * MaxVariants + vid;
  endfunction

  function automatic void check_tables(budget_plan p, int unsigned entry_count, ctx_t c,
                                       string when);
    bit node_want[int unsigned];
    bit cce_want[int unsigned];
    int unsigned occ_of_pair[int unsigned];
    int unsigned vid_of_variant[int unsigned];
    int unsigned wrong = 0;
    string first_wrong = "";
    foreach (p.seen_descs[i]) begin
      ref_desc rd = p.descs[p.seen_index[i]];
      occ_of_pair[rd.coreset * 16 + rd.symbol] = p.seen_descs[i].occasion;
      for (int unsigned v = 0; v < MaxVariants; v++)
        if (p.seen_descs[i].vids[v]) vid_of_variant[variant_key(c.vid_class[v], c.vid_size[v])] = v;
    end
    for (int unsigned i = 0; i < entry_count; i++) begin
      ref_entry_t e = p.entries[i];
      int unsigned occasion;
      if (!occ_of_pair.exists(e.coreset * 16 + e.symbol)) begin
        fail($sformatf("plan %0d: no occasion id for entry %s", p.number, entry_text(e)));
        return;
      end
      occasion = occ_of_pair[e.coreset * 16 + e.symbol];
      for (int unsigned v = 0; v < e.variant_count; v++) begin
        if (!vid_of_variant.exists(e.variants[v])) begin
          fail($sformatf("plan %0d: no variant id for entry %s", p.number, entry_text(e)));
          return;
        end
        node_want[node_place(occasion, e.level, e.start, vid_of_variant[e.variants[v]])] = 1'b1;
      end
      for (int unsigned x = 0; x < 16; x++)
        if (e.cce_delta[x]) cce_want[occasion * Cces + e.start + x] = 1'b1;
    end
    for (int unsigned o = 0; o < MaxOccasions; o++)
      for (int unsigned x = 0; x < Cces; x++)
        if (tracker_cce(o, x) != cce_want.exists(o * Cces + x)) begin
          if (wrong++ == 0) first_wrong = $sformatf("CCE %0d of occasion %0d is %0d", x, o,
                                                    tracker_cce(o, x));
        end
    foreach (node_want[place])
      if (!tracker_node(place / 64, place % 64)) begin
        if (wrong++ == 0) first_wrong = $sformatf("node word %0d bit %0d is clear", place / 64,
                                                  place % 64);
      end
    for (int unsigned w = 0; w < NodeWords; w++) begin
      if (!tracker_node_valid(w)) continue;
      for (int unsigned b = 0; b < 64; b++)
        if (tracker_node(w, b) && !node_want.exists(w * 64 + b)) begin
          if (wrong++ == 0) first_wrong = $sformatf("node word %0d bit %0d is set", w, b);
        end
    end
    check(wrong == 0, $sformatf("plan %0d: tracker tables %s: %0d bits wrong, first %s",
                                p.number, when, wrong, first_wrong));
    tables_checked++;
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
      p.descs_seen++;
      check(desc.tag == p.tag, $sformatf("plan %0d: descriptor tag %0d, expected %0d", p.number,
                                         desc.tag, p.tag));
      j = next_desc(p, desc);
      if (j >= p.descs.size()) begin
        fail($sformatf("plan %0d: extra descriptor %s", p.number, desc_text(desc)));
        return;
      end
      p.seen_descs.push_back(desc);
      p.seen_index.push_back(j);
      begin
        ref_carrier rc = carrier_at(p, j);
        check(rc != null && p.starts_seen != 0 && p.carriers[p.starts_seen - 1] == rc,
              $sformatf("plan %0d: descriptor of carrier %0d outside its carrier start", p.number,
                        desc.carrier));
      end
      check(same_desc(desc, p.descs[j].desc),
            $sformatf("plan %0d descriptor %0d: %s, expected %s", p.number, j, desc_text(desc),
                      desc_text(p.descs[j].desc)));
      if (desc.set_last) carrier_at(p, j).parts_sent++;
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
    if (undo_valid_seen && undo_ready_seen) begin
      undos_seen++;
      on_undo();
    end
    if (set_end_valid) on_set_end();
  endfunction

  // Set ends come in part order. A carrier's parts are decided once their descriptors are out.
  function automatic void on_set_end();
    budget_plan p;
    if (sum_index >= plans.size() || !plans[sum_index].requested) begin
      fail("set end without a plan");
      return;
    end
    p = plans[sum_index];
    foreach (p.carriers[i]) begin
      ref_carrier rc = p.carriers[i];
      if (rc.parts_decided < rc.parts_sent) begin
        ref_part part = p.parts[rc.first_part + rc.parts_decided];
        check(set_end.set == part.index && set_end.common == part.common && set_end.tag == p.tag,
              $sformatf("plan %0d: set end of set %0d, expected set %0d of carrier %0d", p.number,
                        set_end.set, part.index, rc.cell_index));
        rc.parts_decided++;
        return;
      end
    end
    fail($sformatf("plan %0d: set end of set %0d with no part sent", p.number, set_end.set));
  endfunction

  // Undos belong to the first carrier that still owes some, the previous plan's first
  function automatic void on_undo();
    if (owe_undo(last_planned)) return;
    if (sum_index < plans.size() && plans[sum_index].requested && owe_undo(plans[sum_index]))
      return;
    fail("undo beyond the rollbacks of the plan");
  endfunction

  function automatic bit owe_undo(budget_plan p);
    if (p == null) return 1'b0;
    foreach (p.carriers[i])
      if (p.carriers[i].undos_seen < p.carriers[i].rollback_entries) begin
        p.carriers[i].undos_seen++;
        return 1'b1;
      end
    return 1'b0;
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

  function automatic string sum_text(plan_sum_t sum);
    return $sformatf({"cell %0d carrier %0d frame %0d slot %0d kept %0d/%0d dropped %0d",
                      " overflow %0d"},
                     sum.cell_index, sum.carrier, sum.frame, sum.slot, sum.kept_cands,
                     sum.kept_cces, sum.dropped_sets, sum.common_overflow);
  endfunction

  // One plan_sum per carrier, in carrier order
  function automatic void monitor_sums();
    if (plan_sum_valid) begin
      budget_plan p;
      ref_carrier rc;
      last_progress = cycle;
      if (sum_index >= plans.size() || !plans[sum_index].requested) begin
        fail($sformatf("plan_sum without a plan: %s", sum_text(plan_sum)));
        return;
      end
      p = plans[sum_index];
      if (p.sums_seen >= p.carriers.size()) begin
        fail($sformatf("plan %0d: extra plan_sum %s", p.number, sum_text(plan_sum)));
        return;
      end
      rc = p.carriers[p.sums_seen++];
      check(plan_sum == rc.summary,
            $sformatf("plan %0d: plan_sum %s, expected %s", p.number, sum_text(plan_sum),
                      sum_text(rc.summary)));
      if (!plan_sum.common_overflow)
        check(plan_sum.kept_cands <= rc.cand_limit && plan_sum.kept_cces <= rc.cce_limit,
              $sformatf("plan %0d carrier %0d: kept totals over the limits", p.number,
                        rc.cell_index));
      check(rc.parts_decided == rc.parts_sent && rc.parts_sent != 0,
            $sformatf("plan %0d carrier %0d: plan_sum after %0d of %0d decisions", p.number,
                      rc.cell_index, rc.parts_decided, rc.part_count));
      if (p.sums_seen < p.carriers.size()) return;

      p.sum_seen = 1'b1;
      p.sum_cycle = cycle;
      p.final_ctx = ctx[p.tag];
      last_planned = p;
      plan_ends_written++;
      sum_index++;
      check(p.plan_starts == 1, $sformatf("plan %0d: %0d plan_start pulses", p.number,
                                          p.plan_starts));
      check(p.starts_seen == p.carriers.size(),
            $sformatf("plan %0d: %0d carrier starts for %0d carriers", p.number, p.starts_seen,
                      p.carriers.size()));
      check(descs_complete(p), $sformatf("plan %0d: %0d descriptors sent, some needed ones missing",
                                         p.number, p.descs_seen));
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
    if (last_planned != null) begin
      check_rollbacks(last_planned, last_planned.carriers.size());
      check_tables(last_planned, last_planned.entries.size(), last_planned.final_ctx,
                   "after the plan");
    end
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

  // Limits of one cell, and the plan's reference again
  function automatic void set_limits(budget_plan p, int unsigned cell_number,
                                     int unsigned cand_limit, int unsigned cce_limit);
    cell_cfg[cell_number].cand_limit = CandLimitW'(cand_limit);
    cell_cfg[cell_number].cce_limit = CceCntW'(cce_limit);
    if (cell_number == p.cell_index) p.cfg = cell_cfg[cell_number];
    compute_reference(p);
  endfunction

  function automatic plan_sum_t carrier_sum(budget_plan p, int unsigned cell_number);
    ref_carrier rc = carrier_of(p, cell_number);
    if (rc == null) $fatal(1, "carrier %0d is not in plan %0d", cell_number, p.number);
    return rc.summary;
  endfunction

  function automatic void report_carriers(budget_plan p, string what);
    foreach (p.carriers[i])
      $display("%s", $sformatf(
               {"%s: plan %0d carrier %0d kept %0d/%0d of limits %0d/%0d, %0d dropped,",
                " overflow %0d, %0d undos"},
               what, p.number, p.carriers[i].cell_index, p.carriers[i].summary.kept_cands,
               p.carriers[i].summary.kept_cces, p.carriers[i].cand_limit, p.carriers[i].cce_limit,
               p.carriers[i].summary.dropped_sets, p.carriers[i].summary.common_overflow,
               p.carriers[i].rollback_entries));
  endfunction

  // Cell 0 schedules cells 1 and 2. Set 0 is common, sets 1 to 3 are user-specific on two
  // CORESETs, and the scheduled cells share some DCI sizes with cell 0.
  function automatic void cross_config(int unsigned round);
    clear_config();
    setup_cell(0, MaxCandLimit, 2048, 0);
    setup_cell(1, MaxCandLimit, 2048, 1 + round % 3);
    setup_cell(2, MaxCandLimit, 2048, 5);
    for (int unsigned d = 1; d < 3; d++) begin
      cell_cfg[d].scheduled = 1'b1;
      cell_cfg[d].sched_cell = '0;
    end
    setup_coreset(0, 0, Cces);
    setup_coreset(0, 1, (Cces > 48) ? 48 : Cces, 2);
    setup_set(0, 0, 1'b1, 0, 0, 14'h0001, 40, 0, levels(4, 2, 2, 1, 0));
    setup_set(0, 1, 1'b0, 0, 1, 14'h0011, 44, 0, levels(6, 4, 2, 2, 1));
    setup_set(0, 2, 1'b0, 1, 0, 14'h0100, 56, 60, levels(4, 4, 2, 1, 1));
    setup_set(0, 3, 1'b0, 0, 2, 14'h0001, 44, 72, levels(2, 2, 2, 0, 0));
    setup_set(1, 1, 1'b0, 0, 0, 14'h0001, 44, 0, levels(6, 4, 2, 2, 1));
    setup_set(1, 2, 1'b0, 0, 0, 14'h0001, 41, 60, levels(2, 4, 4, 1, 1));
    setup_set(1, 3, 1'b0, 0, 0, 14'h0001, 44, 0, levels(8, 2, 0, 0, 0));
    setup_set(2, 1, 1'b0, 0, 0, 14'h0001, 200, 0, levels(3, 3, 1, 1, 1));
    setup_set(2, 2, 1'b0, 0, 0, 14'h0001, 56, 60, levels(4, 4, 2, 1, 1));
    setup_set(2, 3, 1'b0, 0, 0, 14'h0001, 12, 44, levels(2, 2, 2, 2, 0));
    derive_summaries();
  endfunction

  function automatic bit [MaxCells-1:0][NumSets-1:0] cross_mask();
    bit [MaxCells-1:0][NumSets-1:0] mask = own_mask(0);
    for (int unsigned d = 1; d < 3; d++)
      for (int unsigned k = 1; k < 4; k++) mask[d][k] = 1'b1;
    return mask;
  endfunction

  // Each carrier held to its own limits, with drops, zero limits and a common overflow on the
  // own carrier
  task automatic test_two_carriers();
    for (int unsigned round = 0; round < 10; round++) begin
      budget_plan p;
      int unsigned first = plans.size();
      plan_sum_t full[3];
      cross_config(round);
      p = new_plan(0, cross_mask());
      formula_candidates(p);
      compute_reference(p);
      for (int unsigned d = 0; d < 3; d++) full[d] = carrier_sum(p, d);
      case (round)
        // Carrier 1 one candidate short, carrier 2 one CCE short
        1: begin
          set_limits(p, 1, full[1].kept_cands - 1, 2048);
          set_limits(p, 2, MaxCandLimit, full[2].kept_cces - 1);
        end
        // Zero limits on a scheduled carrier
        2: set_limits(p, 1, 0, 2048);
        3: set_limits(p, 2, MaxCandLimit, 0);
        // Common overflow on the own carrier while the scheduled carriers fit
        4: set_limits(p, 0, 0, 2048);
        5: begin
          set_limits(p, 0, MaxCandLimit, 1);
          set_limits(p, 1, full[1].kept_cands, full[1].kept_cces);
        end
        // Every carrier exactly on its limits
        6: begin
          for (int unsigned d = 0; d < 3; d++)
            set_limits(p, d, full[d].kept_cands, full[d].kept_cces);
        end
        // Own carrier over, scheduled carriers under
        7: begin
          set_limits(p, 0, full[0].kept_cands - 1, 2048);
          set_limits(p, 2, full[2].kept_cands / 2, 2048);
        end
        // Only the scheduled carriers take part
        8: begin
          bit [MaxCells-1:0][NumSets-1:0] mask = cross_mask();
          mask[0] = '0;
          plans.pop_back();
          p = new_plan(0, mask);
          formula_candidates(p);
          compute_reference(p);
          set_limits(p, 2, carrier_sum(p, 2).kept_cands - 1, 2048);
        end
        default: ;
      endcase
      report_carriers(p, $sformatf("two_carriers round %0d", round));
      run_plans(first, round % 2 == 0);
      while (!planning_idle) @(negedge clk);

      // Outcomes stated here as well as by the reference
      case (round)
        0, 6: foreach (p.carriers[i]) check(p.carriers[i].summary.dropped_sets == 0,
                                           $sformatf("round %0d: drops", round));
        1: check(carrier_sum(p, 1).dropped_sets != 0 && carrier_sum(p, 2).dropped_sets != 0 &&
                 carrier_sum(p, 0).dropped_sets == 0, "round 1 outcome");
        2: check(carrier_sum(p, 1).dropped_sets == 3 && carrier_sum(p, 1).kept_cands == 0 &&
                 carrier_sum(p, 2).dropped_sets == 0, "round 2 outcome");
        3: check(carrier_sum(p, 2).dropped_sets == 3 && carrier_sum(p, 1).dropped_sets == 0,
                 "round 3 outcome");
        4, 5: check(carrier_sum(p, 0).common_overflow && carrier_sum(p, 0).dropped_sets == 3 &&
                    carrier_sum(p, 1).dropped_sets == 0 && !carrier_sum(p, 1).common_overflow &&
                    carrier_sum(p, 2).dropped_sets == 0, $sformatf("round %0d outcome", round));
        7: check(carrier_sum(p, 0).dropped_sets != 0 && !carrier_sum(p, 0).common_overflow &&
                 carrier_sum(p, 1).dropped_sets == 0, "round 7 outcome");
        8: check(p.carriers.size() == 2 && carrier_sum(p, 2).dropped_sets != 0, "round 8 outcome");
        default: ;
      endcase
    end

    // Two carriers with the same candidates: N = 16, L = 8, M = 2 and n_CI 0 and 1 give the starts
    // 0 and 8 for both, and cell 1 allows only 3 candidates
    begin
      budget_plan p;
      int unsigned first = plans.size();
      bit [MaxCells-1:0][NumSets-1:0] mask = '0;
      clear_config();
      setup_cell(0, MaxCandLimit, 2048, 0);
      setup_cell(1, 3, 2048, 1);
      cell_cfg[1].scheduled = 1'b1;
      setup_coreset(0, 0, 16);
      setup_set(0, 1, 1'b0, 0, 0, 14'h0001, 40, 44, levels(0, 0, 0, 2, 0));
      setup_set(1, 1, 1'b0, 0, 0, 14'h0001, 40, 44, levels(0, 0, 0, 2, 0));
      derive_summaries();
      mask[0][1] = 1'b1;
      mask[1][1] = 1'b1;
      p = new_plan(0, mask);
      formula_candidates(p);
      compute_reference(p);
      report_carriers(p, "two_carriers identical jobs");
      run_plans(first);
      check(carrier_sum(p, 0).kept_cands == 4 && carrier_sum(p, 1).dropped_sets == 1 &&
            carrier_sum(p, 1).kept_cands == 0, "identical jobs outcome");
    end

    // One cell in two consecutive plans: the second repeats the first's candidates and adds
    // more, so it must count them all again
    begin
      int unsigned first = plans.size();
      int unsigned starts[$];
      budget_plan p[2];
      clear_config();
      setup_cell(0, MaxCandLimit, 2048, 0);
      setup_coreset(0, 0, Cces);
      setup_set(0, 1, 1'b0, 0, 0, 14'h0001, 40, 0, levels(1, 0, 0, 0, 0));
      derive_summaries();
      for (int unsigned n = 0; n < 2; n++) begin
        p[n] = new_plan(0, own_mask(0));
        starts.delete();
        for (int unsigned x = 0; x < ((n == 0) ? Cces / 2 : Cces); x++) starts.push_back(x);
        script(p[n], 1, 0, starts);
      end
      for (int unsigned n = 0; n < 2; n++) set_limits(p[n], 0, Cces / 2 + 1, 2048);
      report_carriers(p[0], "two_carriers consecutive");
      report_carriers(p[1], "two_carriers consecutive");
      run_plans(first);
      check(p[0].summary.dropped_sets == 0 && p[1].summary.dropped_sets == 1,
            "consecutive plans outcome");
    end
    settle();
  endtask

  // Rollbacks with entries on either side of a carrier boundary, where the next carrier brings
  // back items that the rollback cleared
  task automatic test_carrier_rollback();
    for (int unsigned round = 0; round < 8; round++) begin
      budget_plan p;
      int unsigned first = plans.size();
      plan_sum_t full[3];
      cross_config(0);
      // Scheduled carriers repeat cell 0's sizes, so their candidates overlap the own carrier's
      for (int unsigned d = 1; d < 3; d++)
        for (int unsigned k = 1; k < 4; k++) begin
          set_rows[d][k].dci_size0 = set_rows[0][k].dci_size0;
          set_rows[d][k].dci_size1 = set_rows[0][k].dci_size1;
          set_rows[d][k].m = set_rows[0][k].m;
        end
      cell_cfg[1].n_ci = (round % 2 == 0) ? '0 : CellW'(1);
      derive_summaries();
      p = new_plan(0, cross_mask());
      formula_candidates(p);
      compute_reference(p);
      for (int unsigned d = 0; d < 3; d++) full[d] = carrier_sum(p, d);
      case (round / 2)
        // Own carrier rolls back its last part, carrier 1 brings the same items back
        0: set_limits(p, 0, full[0].kept_cands - 1, 2048);
        // Carrier 1 rolls back, carrier 2 follows
        1: set_limits(p, 1, full[1].kept_cands - 1, 2048);
        // Every carrier rolls back
        2: for (int unsigned d = 0; d < 3; d++) set_limits(p, d, full[d].kept_cands - 1, 2048);
        // Rollbacks from the first user-specific part on
        default: for (int unsigned d = 0; d < 3; d++) set_limits(p, d, 2, 2048);
      endcase
      report_carriers(p, $sformatf("carrier_rollback round %0d", round));
      pend_percent = (round % 2 == 0) ? 100 : 20;
      desc_ready_percent = (round % 3 == 0) ? 100 : 50;
      run_plans(first);
      $display("%s", $sformatf(
               {"carrier_rollback round %0d: last plan_sum %0d cycles and plan end %0d cycles",
                " after the request"},
               round, p.sum_cycle - p.request_cycle, p.end_cycle - p.request_cycle));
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

  bit started;
  bit claimed;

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

    started = 1'b1;
    @(posedge clk);
    if (!claimed) close_test($sformatf("unknown test %s", test_name));
  end

  // One process per test. Verilator builds each process as a function of its own, and a single
  // process that called every test made one function too large to compile with optimization.
`define CAL_BUDGET_TEST(name, call) \
  initial begin \
    wait (started); \
    if (test_name == name) begin \
      claimed = 1'b1; \
      call; \
      close_test(""); \
    end \
  end

  `CAL_BUDGET_TEST("limits_exact", test_limits_exact())
  `CAL_BUDGET_TEST("common_overflow", test_common_overflow())
  `CAL_BUDGET_TEST("late_rollback", test_late_rollback())
  `CAL_BUDGET_TEST("pending_full", test_pending_full())
  `CAL_BUDGET_TEST("identical_sets", test_identical_sets())
  `CAL_BUDGET_TEST("random", test_random(24, 1'b0))
  `CAL_BUDGET_TEST("reset_traffic", test_random(16, 1'b1))
  `CAL_BUDGET_TEST("two_carriers", test_two_carriers())
  `CAL_BUDGET_TEST("carrier_rollback", test_carrier_rollback())
`undef CAL_BUDGET_TEST

endmodule
