// Register map, configuration records and generators for the top-level testbench
package cal_tb_pkg;

  // Global registers
  localparam bit [15:0] RegId = 16'h0000;
  localparam bit [15:0] RegBuild = 16'h0004;
  localparam bit [15:0] RegEpoch = 16'h0008;
  localparam bit [15:0] RegDeadline = 16'h000C;
  localparam bit [15:0] RegCellActive = 16'h0010;
  localparam bit [15:0] RegStatus = 16'h0014;
  localparam bit [15:0] RegIrqStatus = 16'h0100;
  localparam bit [15:0] RegIrqEnable = 16'h0104;
  localparam bit [15:0] RegTickErrors = 16'h0110;
  localparam bit [15:0] RegStaleResults = 16'h0114;
  localparam bit [15:0] RegBadResults = 16'h0118;

  // Cell configuration block
  localparam bit [15:0] CellBase = 16'h1000;
  localparam bit [15:0] CellStride = 16'h0400;
  localparam bit [15:0] OffCommit = 16'h000;
  localparam bit [15:0] OffCellStatus = 16'h004;
  localparam bit [15:0] OffLimits = 16'h010;
  localparam bit [15:0] OffIdentity = 16'h014;
  localparam bit [15:0] OffHashD = 16'h018;
  localparam bit [15:0] OffHashA0 = 16'h01C;
  localparam bit [15:0] OffScheduling = 16'h028;
  localparam bit [15:0] OffDelays = 16'h02C;
  localparam bit [15:0] OffSkipDurations = 16'h030;
  localparam bit [15:0] OffCoresetRows = 16'h100;
  localparam bit [15:0] OffSetRows = 16'h200;

  // Cell counter block
  localparam bit [15:0] CounterBase = 16'h8000;
  localparam bit [15:0] CounterStride = 16'h0100;
  localparam bit [15:0] OffTicks = 16'h00;
  localparam bit [15:0] OffPlannedSlots = 16'h04;
  localparam bit [15:0] OffKeptCandidates = 16'h08;
  localparam bit [15:0] OffJobs = 16'h0C;
  localparam bit [15:0] OffCeRequests = 16'h10;
  localparam bit [15:0] OffDroppedSets = 16'h14;
  localparam bit [15:0] OffCommonOverflows = 16'h18;
  localparam bit [15:0] OffResultsFound = 16'h1C;
  localparam bit [15:0] OffSwitches = 16'h20;
  localparam bit [15:0] OffSkips = 16'h24;
  localparam bit [15:0] OffFallbacks = 16'h28;
  localparam bit [15:0] OffLatePlans = 16'h2C;
  localparam bit [15:0] OffCellState = 16'h40;
  localparam bit [15:0] OffCellEvents = 16'h44;
  localparam bit [15:0] OffLastPlan = 16'h48;
  localparam bit [15:0] OffLastPlanSlot = 16'h4C;

  // IRQ_STATUS bits
  localparam int IrqCommitRefused = 0;
  localparam int IrqTickError = 1;
  localparam int IrqCommonOverflow = 2;
  localparam int IrqLatePlan = 3;
  localparam int IrqBadResult = 4;

  // Refusal reasons
  localparam int ReasonNone = 0;
  localparam int ReasonNumerology = 1;
  localparam int ReasonPeriodicity = 2;
  localparam int ReasonOffset = 3;
  localparam int ReasonDuration = 4;
  localparam int ReasonM = 5;
  localparam int ReasonNcce = 6;
  localparam int ReasonLimit = 7;
  localparam int ReasonSymbol = 8;
  localparam int ReasonHash = 9;
  localparam int ReasonPriority = 10;
  localparam int ReasonOccasions = 11;
  localparam int ReasonDciSize = 12;
  localparam int ReasonCoreset = 13;
  localparam int ReasonScheduling = 14;
  localparam int ReasonVariants = 15;

  localparam int NumCoresets = 3;
  localparam int NumSets = 10;
  localparam int NumLevels = 5;

  // NR defaults for the hash (38.213 section 10.1)
  localparam int unsigned NrHashD = 65537;
  localparam int unsigned NrHashA0 = 39827;
  localparam int unsigned NrHashA1 = 39829;
  localparam int unsigned NrHashA2 = 39839;

  typedef struct packed {
    bit        enable;
    bit [1:0]  duration;
    bit [8:0]  n_cce;
    bit [15:0] scrambling_id;
    bit [31:0] word2;
    bit [31:0] word3;
  } coreset_t;

  typedef struct packed {
    bit            enable;
    bit [13:0]     symbols;
    bit [3:0]      prio;
    bit [1:0]      coreset;
    bit            common;
    bit            scrambling_class;
    bit [1:0]      group_mask;
    bit [11:0]     periodicity;
    bit [11:0]     offset;
    bit [11:0]     duration;
    bit [7:0]      dci_size0;
    bit [7:0]      dci_size1;
    bit [4:0][3:0] m;
  } search_set_t;

  typedef struct packed {
    bit [10:0]               cand_limit;
    bit [11:0]               cce_limit;
    bit [15:0]               rnti;
    bit [9:0]                cell_id;
    bit [16:0]               hash_d;
    bit [2:0][16:0]          hash_a;
    bit [2:0]                numerology;
    bit [2:0]                n_ci;
    bit [2:0]                sched_cell;
    bit                      scheduled;
    bit [3:0]                switch_delay;
    bit [3:0]                skip_delay;
    bit [3:0]                fallback_delay;
    bit [15:0]               fallback_timer;
    bit [2:0][7:0]           skip_duration;
    coreset_t [2:0]          coreset;
    search_set_t [9:0]       sets;
  } cell_cfg_t;

  typedef struct {
    int unsigned numerology;
    int unsigned enabled_sets;
    int unsigned common_percent;
    int unsigned limit_mode;
    int unsigned dense_percent;
    int unsigned max_n_cce;
    int unsigned max_m;
    int unsigned max_occasions;
    int unsigned max_sizes;
  } gen_knobs_t;

  localparam int LimitLoose = 0;
  localparam int LimitMedium = 1;
  localparam int LimitTight = 2;
  localparam int LimitAny = 3;

  function automatic bit [15:0] cell_reg(int unsigned cell_index, bit [15:0] offset);
    return CellBase + CellStride * cell_index + offset;
  endfunction

  function automatic bit [15:0] counter_reg(int unsigned cell_index, bit [15:0] offset);
    return CounterBase + CounterStride * cell_index + offset;
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Row and setting encoding. The larger functions here carry a metacomment that stops them
  // being inlined at every call site, which made the testbench's C++ too large to compile in
  // reasonable time.

  function automatic bit [31:0] coreset_word(coreset_t row, int unsigned word);
    /* verilator no_inline_task */
    case (word)
      0: return {row.enable, 13'd0, row.duration, 7'd0, row.n_cce};
      1: return {16'd0, row.scrambling_id};
      2: return row.word2;
      default: return row.word3;
    endcase
  endfunction

  function automatic bit [31:0] set_word(search_set_t row, int unsigned word);
    /* verilator no_inline_task */
    case (word)
      0:
      return {
        row.enable,
        5'd0,
        row.group_mask,
        row.scrambling_class,
        row.common,
        row.coreset,
        row.prio,
        2'd0,
        row.symbols
      };
      1: return {4'd0, row.offset, 4'd0, row.periodicity};
      2: return {row.dci_size1, row.dci_size0, 4'd0, row.duration};
      default: return {12'd0, row.m[4], row.m[3], row.m[2], row.m[1], row.m[0]};
    endcase
  endfunction

  // Settings as (offset, value) pairs, in register order
  localparam int NumSettings = 9;

  function automatic bit [15:0] setting_offset(int unsigned index);
    bit [15:0] offsets[NumSettings] = '{
        OffLimits,
        OffIdentity,
        OffHashD,
        OffHashA0,
        OffHashA0 + 16'd4,
        OffHashA0 + 16'd8,
        OffScheduling,
        OffDelays,
        OffSkipDurations
    };
    return offsets[index];
  endfunction

  function automatic bit [31:0] setting_value(cell_cfg_t cfg, int unsigned index);
    /* verilator no_inline_task */
    case (index)
      0: return {4'd0, cfg.cce_limit, 5'd0, cfg.cand_limit};
      1: return {6'd0, cfg.cell_id, cfg.rnti};
      2: return {15'd0, cfg.hash_d};
      3: return {15'd0, cfg.hash_a[0]};
      4: return {15'd0, cfg.hash_a[1]};
      5: return {15'd0, cfg.hash_a[2]};
      6:
      return {
        19'd0, cfg.scheduled, 1'b0, cfg.sched_cell, 1'b0, cfg.n_ci, 1'b0, cfg.numerology
      };
      7:
      return {
        cfg.fallback_timer, 4'd0, cfg.fallback_delay, cfg.skip_delay, cfg.switch_delay
      };
      default:
      return {8'd0, cfg.skip_duration[2], cfg.skip_duration[1], cfg.skip_duration[0]};
    endcase
  endfunction

  // Shadow validation, lowest failing code first

  function automatic int unsigned shadow_reason(cell_cfg_t cfg);
    /* verilator no_inline_task */
    bit [NumSets-1:0] fail[16];
    bit [15:0] prio_seen;
    bit [3:0][13:0] occasions;
    bit [1:0][255:0] variants;
    int unsigned count;

    foreach (fail[i]) fail[i] = '0;

    if (cfg.numerology > 3) return ReasonNumerology;
    for (int k = 0; k < NumSets; k++) begin
      search_set_t s = cfg.sets[k];
      if (!s.enable) continue;
      if (s.periodicity == 0 || s.periodicity > 2560) return ReasonPeriodicity;
    end
    for (int k = 0; k < NumSets; k++) begin
      search_set_t s = cfg.sets[k];
      if (s.enable && s.offset >= s.periodicity) return ReasonOffset;
    end
    for (int k = 0; k < NumSets; k++) begin
      search_set_t s = cfg.sets[k];
      if (s.enable && (s.duration == 0 || s.duration > s.periodicity)) return ReasonDuration;
    end
    for (int k = 0; k < NumSets; k++) begin
      search_set_t s = cfg.sets[k];
      if (!s.enable) continue;
      for (int level = 0; level < NumLevels; level++) if (s.m[level] > 8) return ReasonM;
    end
    for (int p = 0; p < NumCoresets; p++) begin
      if (cfg.coreset[p].enable && (cfg.coreset[p].n_cce == 0 || cfg.coreset[p].n_cce > 256))
        return ReasonNcce;
    end
    if (cfg.cand_limit > 1000 || cfg.cce_limit > 2048) return ReasonLimit;
    for (int k = 0; k < NumSets; k++) begin
      search_set_t s = cfg.sets[k];
      int unsigned coreset_duration;
      if (!s.enable) continue;
      coreset_duration = (s.coreset < 3) ? cfg.coreset[s.coreset].duration : 0;
      for (int symbol = 0; symbol < 14; symbol++)
        if (s.symbols[symbol] && symbol + coreset_duration > 14) return ReasonSymbol;
    end
    if (cfg.hash_d < 2) return ReasonHash;
    for (int p = 0; p < NumCoresets; p++) if (cfg.hash_a[p] >= cfg.hash_d) return ReasonHash;
    prio_seen = '0;
    for (int k = 0; k < NumSets; k++) begin
      search_set_t s = cfg.sets[k];
      if (!s.enable || s.common) continue;
      if (prio_seen[s.prio]) return ReasonPriority;
      prio_seen[s.prio] = 1'b1;
    end
    occasions = '0;
    for (int k = 0; k < NumSets; k++) begin
      search_set_t s = cfg.sets[k];
      // A set that names CORESET 3 still uses its (CORESET, first symbol) pairs
      if (!s.enable) continue;
      occasions[s.coreset] |= s.symbols;
    end
    count = $countones(occasions);
    if (count > 8) return ReasonOccasions;
    for (int k = 0; k < NumSets; k++) begin
      if (cfg.sets[k].enable && cfg.sets[k].dci_size0 == 0) return ReasonDciSize;
    end
    for (int k = 0; k < NumSets; k++) begin
      search_set_t s = cfg.sets[k];
      if (s.enable && (s.coreset == 3 || !cfg.coreset[s.coreset].enable)) return ReasonCoreset;
    end
    for (int p = 0; p < NumCoresets; p++)
      if (cfg.coreset[p].enable && cfg.coreset[p].duration == 0) return ReasonCoreset;
    variants = '0;
    for (int k = 0; k < NumSets; k++) begin
      search_set_t s = cfg.sets[k];
      if (!s.enable) continue;
      variants[s.scrambling_class][s.dci_size0] = 1'b1;
      if (s.dci_size1 != 0) variants[s.scrambling_class][s.dci_size1] = 1'b1;
    end
    if ($countones(variants) > 16) return ReasonVariants;
    return ReasonNone;
  endfunction

  // Rules checked at the swap, for a commit of next on cell_index against the active banks. An
  // unconfigured cell has no active bank, so it is neither a scheduling cell nor a member.

  function automatic int unsigned group_variants(cell_cfg_t banks[8], bit configured[8],
                                                 int unsigned cells, int unsigned cell_index,
                                                 cell_cfg_t next);
    /* verilator no_inline_task */
    bit [1:0][255:0] variants;
    int unsigned lead_index;
    cell_cfg_t lead;
    cell_cfg_t bank;
    bit member;
    lead_index = next.scheduled ? int'(next.sched_cell) : cell_index;
    lead = (lead_index == cell_index) ? next : banks[lead_index];
    variants = '0;
    for (int k = 0; k < NumSets; k++) begin
      if (!lead.sets[k].enable) continue;
      for (int d = 0; d < cells; d++) begin
        bank = (d == cell_index) ? next : banks[d];
        member = (d == lead_index) || (d == cell_index) ||
            (configured[d] && bank.scheduled && bank.sched_cell == lead_index);
        if (!member || !bank.sets[k].enable) continue;
        variants[lead.sets[k].scrambling_class][bank.sets[k].dci_size0] = 1'b1;
        if (bank.sets[k].dci_size1 != 0)
          variants[lead.sets[k].scrambling_class][bank.sets[k].dci_size1] = 1'b1;
      end
    end
    return $countones(variants);
  endfunction

  function automatic int unsigned swap_reason(cell_cfg_t banks[8], bit configured[8],
                                              int unsigned cells, bit cross_carrier,
                                              int unsigned cell_index, cell_cfg_t next);
    /* verilator no_inline_task */
    int unsigned lead_index;
    if (next.scheduled) begin
      lead_index = next.sched_cell;
      if (!cross_carrier || lead_index == cell_index || lead_index >= cells)
        return ReasonScheduling;
      if (!configured[lead_index] || banks[lead_index].scheduled) return ReasonScheduling;
      for (int d = 0; d < cells; d++)
        if (d != cell_index && configured[d] && banks[d].scheduled &&
            banks[d].sched_cell == cell_index)
          return ReasonScheduling;
    end
    if (group_variants(banks, configured, cells, cell_index, next) > 16) return ReasonVariants;
    return ReasonNone;
  endfunction

  // Random configurations

  function automatic gen_knobs_t default_knobs(int unsigned numerology);
    /* verilator no_inline_task */
    gen_knobs_t knobs;
    knobs.numerology = numerology;
    knobs.enabled_sets = urange(1, NumSets);
    knobs.common_percent = 25;
    knobs.limit_mode = LimitAny;
    knobs.dense_percent = 60;
    knobs.max_n_cce = 256;
    knobs.max_m = 8;
    knobs.max_occasions = 8;
    knobs.max_sizes = 6;
    return knobs;
  endfunction

  function automatic bit [8:0] random_n_cce(int unsigned max_n_cce);
    /* verilator no_inline_task */
    int unsigned typical[18] = '{1, 2, 3, 4, 5, 6, 8, 12, 16, 24, 32, 48, 64, 96, 128, 192, 255, 256};
    int unsigned n;
    if (chance(60)) n = typical[$urandom % 18];
    else n = urange(1, 256);
    if (n > max_n_cce) n = urange(1, max_n_cce);
    return n[8:0];
  endfunction

  function automatic bit [11:0] random_periodicity(bit dense);
    /* verilator no_inline_task */
    int unsigned sparse_values[11] = '{8, 10, 16, 20, 40, 80, 160, 320, 640, 1280, 2560};
    if (dense) return 12'(urange(1, 5));
    if (chance(20)) return 12'(urange(1, 2560));
    return 12'(sparse_values[$urandom % 11]);
  endfunction

  function automatic cell_cfg_t random_cell(gen_knobs_t knobs);
    /* verilator no_inline_task */
    cell_cfg_t cfg;
    int unsigned occasion_coreset[8];
    int unsigned occasion_symbol[8];
    int unsigned occasion_count;
    int unsigned occasion_target;
    bit [7:0] sizes[$];
    bit [3:0] prios[$];
    int unsigned slots[$];
    int unsigned size_count;
    int unsigned draw;
    int unsigned other;

    // Every draw goes through a local before it reaches the record. Under Verilator, an
    // assignment to a field that crosses a 32-bit word of a packed record evaluates its right
    // side once per word, so a draw written straight into such a field mixes two draws.
    cfg = '0;

    // Settings
    cfg.numerology = 3'(knobs.numerology);
    draw = urange(1, 16'hFFFF);
    cfg.rnti = 16'(draw);
    draw = $urandom;
    cfg.cell_id = 10'(draw);
    if (chance(70)) begin
      cfg.hash_d = 17'(NrHashD);
      cfg.hash_a[0] = 17'(NrHashA0);
      cfg.hash_a[1] = 17'(NrHashA1);
      cfg.hash_a[2] = 17'(NrHashA2);
    end else begin
      other = urange(2, 17'h1FFFF);
      cfg.hash_d = 17'(other);
      for (int p = 0; p < NumCoresets; p++) begin
        draw = $urandom % other;
        cfg.hash_a[p] = 17'(draw);
      end
    end
    draw = $urandom;
    cfg.n_ci = 3'(draw);
    draw = chance(70) ? urange(0, 3) : $urandom;
    cfg.switch_delay = 4'(draw);
    draw = chance(70) ? urange(0, 3) : $urandom;
    cfg.skip_delay = 4'(draw);
    draw = chance(70) ? urange(0, 3) : $urandom;
    cfg.fallback_delay = 4'(draw);
    draw = chance(30) ? 0 : urange(1, 40);
    cfg.fallback_timer = 16'(draw);
    for (int i = 0; i < 3; i++) begin
      draw = chance(10) ? 0 : urange(1, 12);
      cfg.skip_duration[i] = 8'(draw);
    end

    case (knobs.limit_mode)
      LimitLoose: begin
        draw = 1000;
        other = 2048;
      end
      LimitMedium: begin
        draw = urange(60, 1000);
        other = urange(60, 2048);
      end
      LimitTight: begin
        draw = urange(0, 48);
        other = urange(0, 64);
      end
      default: begin
        draw = urange(0, 1000);
        other = urange(0, 2048);
      end
    endcase
    cfg.cand_limit = 11'(draw);
    cfg.cce_limit = 12'(other);

    // CORESETs
    for (int p = 0; p < NumCoresets; p++) begin
      bit enable;
      enable = (p == 0) || chance(70);
      cfg.coreset[p].enable = enable;
      draw = random_n_cce(knobs.max_n_cce);
      cfg.coreset[p].n_cce = 9'(draw);
      draw = urange(1, 3);
      cfg.coreset[p].duration = 2'(draw);
      draw = $urandom;
      cfg.coreset[p].scrambling_id = 16'(draw);
      draw = $urandom;
      cfg.coreset[p].word2 = draw;
      draw = $urandom;
      cfg.coreset[p].word3 = draw;
      if (!enable && chance(30)) begin
        draw = $urandom;
        cfg.coreset[p].n_cce = 9'(draw);
        cfg.coreset[p].duration = 2'd0;
      end
    end

    // Occasion pool
    occasion_count = 0;
    occasion_target = urange(1, knobs.max_occasions);
    for (int attempt = 0; attempt < 40 && occasion_count < occasion_target; attempt++) begin
      int unsigned p = $urandom % NumCoresets;
      int unsigned symbol;
      bit seen = 0;
      if (!cfg.coreset[p].enable) continue;
      symbol = urange(0, 14 - cfg.coreset[p].duration);
      for (int i = 0; i < occasion_count; i++)
        if (occasion_coreset[i] == p && occasion_symbol[i] == symbol) seen = 1;
      if (seen) continue;
      occasion_coreset[occasion_count] = p;
      occasion_symbol[occasion_count] = symbol;
      occasion_count++;
    end
    if (occasion_count == 0) begin
      occasion_coreset[0] = 0;
      occasion_symbol[0] = 0;
      occasion_count = 1;
    end

    // DCI size pool, two classes each, so at most 12 variants
    size_count = urange(1, knobs.max_sizes);
    while (sizes.size() < size_count) begin
      bit [7:0] size = 8'(urange(12, 140));
      bit seen = 0;
      foreach (sizes[i]) if (sizes[i] == size) seen = 1;
      if (!seen) sizes.push_back(size);
    end

    // Unique priorities and set positions
    for (int i = 0; i < 16; i++) prios.push_back(4'(i));
    prios.shuffle();
    for (int k = 0; k < NumSets; k++) slots.push_back(k);
    slots.shuffle();

    for (int i = 0; i < NumSets; i++) begin
      int unsigned k = slots[i];
      search_set_t s;
      int unsigned first;
      s = '0;
      if (i < knobs.enabled_sets) begin
        s.enable = 1'b1;
        s.common = chance(knobs.common_percent);
        first = $urandom % occasion_count;
        s.coreset = 2'(occasion_coreset[first]);
        s.symbols[occasion_symbol[first]] = 1'b1;
        for (int j = 0; j < occasion_count; j++)
          if (occasion_coreset[j] == s.coreset && chance(25)) s.symbols[occasion_symbol[j]] = 1'b1;
        draw = prios.pop_front();
        s.prio = 4'(draw);
        s.scrambling_class = chance(50);
        draw = chance(90) ? urange(1, 3) : 0;
        s.group_mask = 2'(draw);
        other = random_periodicity(chance(knobs.dense_percent));
        s.periodicity = 12'(other);
        draw = $urandom % other;
        s.offset = 12'(draw);
        draw = chance(80) ? urange(1, (other < 3) ? other : 3) : urange(1, other);
        s.duration = 12'(draw);
        draw = sizes[$urandom % sizes.size()];
        s.dci_size0 = 8'(draw);
        draw = chance(50) ? 0 : sizes[$urandom % sizes.size()];
        s.dci_size1 = 8'(draw);
        for (int level = 0; level < NumLevels; level++) begin
          draw = chance(20) ? 0 : urange(0, knobs.max_m);
          s.m[level] = 4'(draw);
        end
      end else if (chance(30)) begin
        // disabled rows may hold anything
        s = search_set_t'({$urandom, $urandom, $urandom, $urandom});
        s.enable = 1'b0;
      end
      cfg.sets[k] = s;
    end
    return cfg;
  endfunction

  // A scheduled cell built on its scheduling cell's rows so that it passes validation alone.
  function automatic cell_cfg_t scheduled_member(cell_cfg_t base, int unsigned sched_cell,
                                                 int unsigned n_ci, int unsigned max_m);
    /* verilator no_inline_task */
    cell_cfg_t cfg;
    bit [7:0] sizes[$];
    int unsigned draw;

    // Draws go through a local, as in random_cell
    cfg = base;
    cfg.scheduled = 1'b1;
    cfg.sched_cell = 3'(sched_cell);
    cfg.n_ci = 3'(n_ci);
    draw = urange(1, 16'hFFFF);
    cfg.rnti = 16'(draw);
    draw = $urandom;
    cfg.cell_id = 10'(draw);
    for (int k = 0; k < NumSets; k++) begin
      if (!base.sets[k].enable) continue;
      sizes.push_back(base.sets[k].dci_size0);
      if (base.sets[k].dci_size1 != 0) sizes.push_back(base.sets[k].dci_size1);
    end
    for (int k = 0; k < NumSets; k++) begin
      if (!base.sets[k].enable) continue;
      cfg.sets[k].enable = chance(75);
      draw = chance(90) ? urange(1, 3) : 0;
      cfg.sets[k].group_mask = 2'(draw);
      for (int level = 0; level < NumLevels; level++) begin
        draw = chance(20) ? 0 : urange(0, max_m);
        cfg.sets[k].m[level] = 4'(draw);
      end
      if (sizes.size() > 0) begin
        draw = sizes[$urandom % sizes.size()];
        cfg.sets[k].dci_size0 = 8'(draw);
        draw = chance(50) ? 0 : sizes[$urandom % sizes.size()];
        cfg.sets[k].dci_size1 = 8'(draw);
      end
    end
    return cfg;
  endfunction

  // A set that monitors in every slot on one occasion
  function automatic search_set_t every_slot_set(int unsigned coreset, int unsigned symbol,
                                                 bit common, int unsigned prio,
                                                 bit [7:0] size0, bit [7:0] size1,
                                                 bit [4:0][3:0] m);
    /* verilator no_inline_task */
    search_set_t s;
    s = '0;
    s.enable = 1'b1;
    s.coreset = 2'(coreset);
    s.symbols[symbol] = 1'b1;
    s.common = common;
    s.prio = 4'(prio);
    s.scrambling_class = !common;
    s.group_mask = 2'b11;
    s.periodicity = 12'd1;
    s.offset = 12'd0;
    s.duration = 12'd1;
    s.dci_size0 = size0;
    s.dci_size1 = size1;
    s.m = m;
    return s;
  endfunction

  function automatic bit [4:0][3:0] levels(int unsigned m1, int unsigned m2, int unsigned m4,
                                           int unsigned m8, int unsigned m16);
    bit [4:0][3:0] m;
    m[0] = 4'(m1);
    m[1] = 4'(m2);
    m[2] = 4'(m4);
    m[3] = 4'(m8);
    m[4] = 4'(m16);
    return m;
  endfunction

  // A plain valid cell with nothing enabled, the base for directed tests
  function automatic cell_cfg_t empty_cell(int unsigned numerology);
    /* verilator no_inline_task */
    cell_cfg_t cfg;
    cfg = '0;
    cfg.numerology = 3'(numerology);
    cfg.cand_limit = 11'd1000;
    cfg.cce_limit = 12'd2048;
    cfg.rnti = 16'h4601;
    cfg.cell_id = 10'd301;
    cfg.hash_d = 17'(NrHashD);
    cfg.hash_a[0] = 17'(NrHashA0);
    cfg.hash_a[1] = 17'(NrHashA1);
    cfg.hash_a[2] = 17'(NrHashA2);
    for (int p = 0; p < NumCoresets; p++) begin
      cfg.coreset[p].enable = 1'b1;
      cfg.coreset[p].n_cce = 9'd48;
      cfg.coreset[p].duration = 2'd1;
      cfg.coreset[p].scrambling_id = 16'(1000 + p);
    end
    cfg.skip_duration[0] = 8'd1;
    cfg.skip_duration[1] = 8'd2;
    cfg.skip_duration[2] = 8'd3;
    return cfg;
  endfunction

  // Cell settings and rows as a list of {address, word}
  typedef bit [47:0] reg_word_t;
  typedef reg_word_t reg_word_list_t[$];

  function automatic reg_word_list_t cell_words(int unsigned cell_index, cell_cfg_t cfg);
    /* verilator no_inline_task */
    reg_word_list_t words;
    for (int i = 0; i < NumSettings; i++)
      words.push_back({cell_reg(cell_index, setting_offset(i)), setting_value(cfg, i)});
    for (int p = 0; p < NumCoresets; p++)
      for (int w = 0; w < 4; w++)
        words.push_back({cell_reg(cell_index, OffCoresetRows + 16'(16 * p + 4 * w)),
                         coreset_word(cfg.coreset[p], w)});
    for (int k = 0; k < NumSets; k++)
      for (int w = 0; w < 4; w++)
        words.push_back({cell_reg(cell_index, OffSetRows + 16'(16 * k + 4 * w)),
                         set_word(cfg.sets[k], w)});
    return words;
  endfunction

  // Every register that software can see, with the cells of the build
  function automatic reg_word_list_t visible_registers(int unsigned cells);
    /* verilator no_inline_task */
    reg_word_list_t addresses;
    bit [15:0] globals[11] = '{
        RegId,
        RegBuild,
        RegEpoch,
        RegDeadline,
        RegCellActive,
        RegStatus,
        RegIrqStatus,
        RegIrqEnable,
        RegTickErrors,
        RegStaleResults,
        RegBadResults
    };
    foreach (globals[i]) addresses.push_back({globals[i], 32'd0});
    for (int c = 0; c < cells; c++) begin
      addresses.push_back({cell_reg(c, OffCommit), 32'd0});
      addresses.push_back({cell_reg(c, OffCellStatus), 32'd0});
      for (bit [15:0] offset = OffTicks; offset <= OffLatePlans; offset += 4)
        addresses.push_back({counter_reg(c, offset), 32'd0});
      addresses.push_back({counter_reg(c, OffCellState), 32'd0});
      addresses.push_back({counter_reg(c, OffCellEvents), 32'd0});
      addresses.push_back({counter_reg(c, OffLastPlan), 32'd0});
      addresses.push_back({counter_reg(c, OffLastPlanSlot), 32'd0});
    end
    return addresses;
  endfunction

  function automatic int unsigned slots_per_frame(int unsigned numerology);
    return 10 << numerology;
  endfunction

endpackage
