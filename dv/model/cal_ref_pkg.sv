// Transaction-level reference model and scoreboard of the planner
package cal_ref_pkg;

  // build limits
  localparam int unsigned MaxCells = 8;
  localparam int unsigned MaxLanes = 2;
  localparam int unsigned NumCoresets = 3;
  localparam int unsigned NumSets = 10;
  localparam int unsigned NumLevels = 5;
  localparam int unsigned NumSymbols = 14;
  localparam int unsigned MaxM = 8;
  localparam int unsigned MaxOccasions = 8;
  localparam int unsigned MaxVariants = 16;
  localparam int unsigned MaxCandLimit = 1000;
  localparam int unsigned MaxCceLimit = 2048;
  localparam int unsigned MaxPeriodicity = 2560;

  // register values
  localparam bit [31:0] IdValue = 32'h43414C31;
  localparam bit [15:0] DeadlineReset = 16'd8000;

  // global registers
  localparam bit [15:0] AddrId = 16'h0000;
  localparam bit [15:0] AddrBuild = 16'h0004;
  localparam bit [15:0] AddrEpoch = 16'h0008;
  localparam bit [15:0] AddrDeadline = 16'h000C;
  localparam bit [15:0] AddrCellActive = 16'h0010;
  localparam bit [15:0] AddrStatus = 16'h0014;
  localparam bit [15:0] AddrIrqStatus = 16'h0100;
  localparam bit [15:0] AddrIrqEnable = 16'h0104;
  localparam bit [15:0] AddrTickErrors = 16'h0110;
  localparam bit [15:0] AddrStaleResults = 16'h0114;
  localparam bit [15:0] AddrBadResults = 16'h0118;

  // cell blocks
  localparam bit [15:0] CellBase = 16'h1000;
  localparam bit [15:0] CellStride = 16'h0400;
  localparam bit [15:0] CounterBase = 16'h8000;
  localparam bit [15:0] CounterStride = 16'h0100;

  // cell configuration offsets
  localparam int unsigned OffCommit = 'h000;
  localparam int unsigned OffCellStatus = 'h004;
  localparam int unsigned OffLimits = 'h010;
  localparam int unsigned OffIdentity = 'h014;
  localparam int unsigned OffHashD = 'h018;
  localparam int unsigned OffHashA0 = 'h01C;
  localparam int unsigned OffScheduling = 'h028;
  localparam int unsigned OffDelays = 'h02C;
  localparam int unsigned OffSkipDurations = 'h030;
  localparam int unsigned OffCoresetRows = 'h100;
  localparam int unsigned OffSetRows = 'h200;

  // counter block offsets
  localparam int unsigned OffCellState = 'h40;
  localparam int unsigned OffCellEvents = 'h44;
  localparam int unsigned OffLastPlan = 'h48;
  localparam int unsigned OffLastPlanSlot = 'h4C;

  // per-cell counters, index = offset / 4
  localparam int unsigned CntTicks = 0;
  localparam int unsigned CntPlannedSlots = 1;
  localparam int unsigned CntKeptCandidates = 2;
  localparam int unsigned CntJobs = 3;
  localparam int unsigned CntCeRequests = 4;
  localparam int unsigned CntDroppedSets = 5;
  localparam int unsigned CntCommonOverflows = 6;
  localparam int unsigned CntResultsFound = 7;
  localparam int unsigned CntSwitches = 8;
  localparam int unsigned CntSkips = 9;
  localparam int unsigned CntFallbacks = 10;
  localparam int unsigned CntLatePlans = 11;
  localparam int unsigned NumCounters = 12;

  // interrupt bits
  localparam int unsigned IrqCommitRefused = 0;
  localparam int unsigned IrqTickError = 1;
  localparam int unsigned IrqCommonOverflow = 2;
  localparam int unsigned IrqLatePlan = 3;
  localparam int unsigned IrqBadResult = 4;

  // cell event bits
  localparam int unsigned EvCommonOverflow = 0;
  localparam int unsigned EvSetDropped = 1;
  localparam int unsigned EvLevelEmpty = 2;
  localparam int unsigned EvLatePlan = 3;

  // refusal codes
  localparam int unsigned RefuseNumerology = 1;
  localparam int unsigned RefusePeriodicity = 2;
  localparam int unsigned RefuseOffset = 3;
  localparam int unsigned RefuseDuration = 4;
  localparam int unsigned RefuseM = 5;
  localparam int unsigned RefuseNcce = 6;
  localparam int unsigned RefuseLimit = 7;
  localparam int unsigned RefuseSymbol = 8;
  localparam int unsigned RefuseHash = 9;
  localparam int unsigned RefusePriority = 10;
  localparam int unsigned RefuseOccasions = 11;
  localparam int unsigned RefuseDciSize = 12;
  localparam int unsigned RefuseCoreset = 13;
  localparam int unsigned RefuseScheduling = 14;
  localparam int unsigned RefuseVariants = 15;

  // result indications
  localparam bit [2:0] IndSwitchGroup0 = 3'd1;
  localparam bit [2:0] IndSwitchGroup1 = 3'd2;
  localparam bit [2:0] IndSkip0 = 3'd4;

  // scoreboard stream states of one plan
  localparam bit [1:0] StreamIdle = 2'd0;
  localparam bit [1:0] StreamOpen = 2'd1;
  localparam bit [1:0] StreamClosed = 2'd2;
  localparam bit [1:0] StreamPassed = 2'd3;

  typedef struct packed {
    bit [2:0]  cell_index;
    bit [2:0]  carrier;
    bit [3:0]  set;
    bit        common;
    bit [1:0]  coreset;
    bit [3:0]  symbol;
    bit [2:0]  level;
    bit [7:0]  start;
    bit [7:0]  dci_size;
    bit        scrambling_class;
    bit [15:0] scrambling_id;
    bit [15:0] rnti;
    bit [9:0]  frame;
    bit [6:0]  slot;
  } cal_job_t;

  // Y_p(n) with Y_p(-1) = C-RNTI, stepped n + 1 times
  function automatic longint unsigned hash_y(longint unsigned a_p, longint unsigned crnti,
                                             longint unsigned d, int unsigned n);
    longint unsigned y = crnti;
    if (d == 0) return 0;
    for (int unsigned i = 0; i <= n; i++) y = (a_p * y) % d;
    return y;
  endfunction

  function automatic int unsigned cand_start(longint unsigned y, int unsigned m, int unsigned n_cce,
                                             int unsigned level, int unsigned m_max,
                                             int unsigned n_ci);
    int unsigned blocks = n_cce / level;
    if (blocks == 0 || m_max == 0) return 0;
    return level * int'((y + longint'((m * n_cce) / (level * m_max)) + n_ci) % blocks);
  endfunction

  // monitored candidate identity: occasion, level, start, scrambling class, DCI size
  function automatic longint unsigned job_key(cal_job_t job);
    return {38'd0, job.coreset, job.symbol, job.level, job.start, job.scrambling_class,
            job.dci_size};
  endfunction

  function automatic longint unsigned cce_key(int unsigned coreset, int unsigned symbol,
                                              int unsigned cce);
    return (longint'(coreset) << 12) | (longint'(symbol) << 8) | longint'(cce & 'hFF);
  endfunction

  function automatic string cce_text(longint unsigned key);
    return $sformatf("coreset %0d symbol %0d cce %0d", key[13:12], key[11:8], key[7:0]);
  endfunction

  function automatic bit [127:0] job_to_flagship(cal_job_t job, bit [15:0] id);
    bit [127:0] data = '0;
    data[15:0] = id;
    data[18:16] = job.cell_index;
    data[21:19] = job.carrier;
    data[25:22] = job.set;
    data[26] = job.common;
    data[28:27] = job.coreset;
    data[32:29] = job.symbol;
    data[35:33] = job.level;
    data[43:36] = job.start;
    data[51:44] = job.dci_size;
    data[52] = job.scrambling_class;
    data[68:53] = job.scrambling_id;
    data[84:69] = job.rnti;
    data[94:85] = job.frame;
    data[101:95] = job.slot;
    return data;
  endfunction

  function automatic cal_job_t job_from_flagship(bit [127:0] data);
    cal_job_t job;
    job.cell_index = data[18:16];
    job.carrier = data[21:19];
    job.set = data[25:22];
    job.common = data[26];
    job.coreset = data[28:27];
    job.symbol = data[32:29];
    job.level = data[35:33];
    job.start = data[43:36];
    job.dci_size = data[51:44];
    job.scrambling_class = data[52];
    job.scrambling_id = data[68:53];
    job.rnti = data[84:69];
    job.frame = data[94:85];
    job.slot = data[101:95];
    return job;
  endfunction

  function automatic bit [63:0] job_to_reduced(cal_job_t job, bit [15:0] id);
    bit [63:0] data = '0;
    data[15:0] = id;
    data[19:16] = job.set;
    data[20] = job.common;
    data[22:21] = job.coreset;
    data[26:23] = job.symbol;
    data[29:27] = job.level;
    data[37:30] = job.start;
    data[45:38] = job.dci_size;
    data[46] = job.scrambling_class;
    data[53:47] = job.slot;
    return data;
  endfunction

  // fields the reduced record does not carry read as 0
  function automatic cal_job_t job_from_reduced(bit [63:0] data);
    cal_job_t job = '0;
    job.set = data[19:16];
    job.common = data[20];
    job.coreset = data[22:21];
    job.symbol = data[26:23];
    job.level = data[29:27];
    job.start = data[37:30];
    job.dci_size = data[45:38];
    job.scrambling_class = data[46];
    job.slot = data[53:47];
    return job;
  endfunction

  function automatic string job_text(cal_job_t job, bit reduced);
    string text;
    text = $sformatf("set %0d common %0d coreset %0d symbol %0d L %0d start %0d dci %0d class %0d",
                     job.set, job.common, job.coreset, job.symbol, 1 << job.level, job.start,
                     job.dci_size, job.scrambling_class);
    if (!reduced)
      text = {text, $sformatf(" carrier %0d scr_id 0x%0h rnti 0x%0h", job.carrier,
                              job.scrambling_id, job.rnti)};
    return text;
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // One set for one carrier of a plan, in generation order. A part that was judged on its
  // carrier's totals and did not fit is rolled back.
  typedef struct {
    int unsigned set;
    int unsigned carrier;
    bit common;
    bit kept;
    bit rolled_back;
  } cal_part_t;

  // The outcome of one plan for one carrier, as LAST_PLAN and LAST_PLAN_SLOT of its cell show it
  typedef struct {
    int unsigned seq;
    int unsigned cell_index;
    int unsigned carrier;
    bit [9:0] frame;
    bit [6:0] slot;
    bit [31:0] last_plan;
    bit [31:0] last_plan_slot;
  } cal_outcome_t;

  typedef int unsigned index_list_t[$];

  `include "cal_ref_bank.svh"
  `include "cal_ref_plan.svh"
  `include "cal_ref_model.svh"
  `include "cal_ref_regs.svh"
  `include "cal_ref_planner.svh"
  `include "cal_ref_scoreboard.svh"

endpackage
