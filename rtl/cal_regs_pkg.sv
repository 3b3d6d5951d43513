// Register map, byte addresses on the APB
package cal_regs_pkg;

  // Global registers of the store
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegBuild = 16'h0004;
  localparam logic [15:0] RegEpoch = 16'h0008;
  localparam logic [15:0] RegDeadline = 16'h000C;
  localparam logic [15:0] RegCellActive = 16'h0010;
  localparam logic [15:0] RegStatus = 16'h0014;

  localparam logic [31:0] IdValue = 32'h4341_4C31;

  // Global registers of the feedback unit
  localparam logic [15:0] RegIrqStatus = 16'h0100;
  localparam logic [15:0] RegIrqEnable = 16'h0104;
  localparam logic [15:0] RegTickErrors = 16'h0110;
  localparam logic [15:0] RegStaleResults = 16'h0114;
  localparam logic [15:0] RegBadResults = 16'h0118;

  // Interrupt causes
  localparam int unsigned IrqCommitRefused = 0;
  localparam int unsigned IrqTickError = 1;
  localparam int unsigned IrqCommonOverflow = 2;
  localparam int unsigned IrqLatePlan = 3;
  localparam int unsigned IrqBadResult = 4;
  localparam int unsigned NumIrqCauses = 5;

  // Per-cell blocks of the store
  localparam logic [15:0] CellBase = 16'h1000;
  localparam logic [15:0] CellStride = 16'h0400;
  localparam logic [15:0] CellCommit = 16'h0000;
  localparam logic [15:0] CellStatus = 16'h0004;
  localparam logic [15:0] CellLimits = 16'h0010;
  localparam logic [15:0] CellIdentity = 16'h0014;
  localparam logic [15:0] CellHashD = 16'h0018;
  localparam logic [15:0] CellHashA0 = 16'h001C;
  localparam logic [15:0] CellHashA1 = 16'h0020;
  localparam logic [15:0] CellHashA2 = 16'h0024;
  localparam logic [15:0] CellScheduling = 16'h0028;
  localparam logic [15:0] CellDelays = 16'h002C;
  localparam logic [15:0] CellSkipDurations = 16'h0030;
  localparam logic [15:0] CellCoresetRows = 16'h0100;
  localparam logic [15:0] CellSetRows = 16'h0200;
  localparam logic [15:0] RowStride = 16'h0010;

  // Per-cell blocks of the feedback unit
  localparam logic [15:0] CounterBase = 16'h8000;
  localparam logic [15:0] CounterStride = 16'h0100;
  localparam logic [15:0] CntTicks = 16'h0000;
  localparam logic [15:0] CntPlannedSlots = 16'h0004;
  localparam logic [15:0] CntKeptCandidates = 16'h0008;
  localparam logic [15:0] CntJobs = 16'h000C;
  localparam logic [15:0] CntCeRequests = 16'h0010;
  localparam logic [15:0] CntDroppedSets = 16'h0014;
  localparam logic [15:0] CntCommonOverflows = 16'h0018;
  localparam logic [15:0] CntResultsFound = 16'h001C;
  localparam logic [15:0] CntSwitches = 16'h0020;
  localparam logic [15:0] CntSkips = 16'h0024;
  localparam logic [15:0] CntFallbacks = 16'h0028;
  localparam logic [15:0] CntLatePlans = 16'h002C;
  localparam int unsigned NumCellCounters = 12;
  localparam logic [15:0] CellState = 16'h0040;
  localparam logic [15:0] CellEvents = 16'h0044;
  localparam logic [15:0] CellLastPlan = 16'h0048;
  localparam logic [15:0] CellLastPlanSlot = 16'h004C;

  // Cell event bits
  localparam int unsigned EventCommonOverflow = 0;
  localparam int unsigned EventSetDropped = 1;
  localparam int unsigned EventLevelEmpty = 2;
  localparam int unsigned EventLatePlan = 3;

  function automatic logic is_feedback_addr(logic [15:0] addr);
    return (addr[15:8] == 8'h01) || (addr[15:11] == 5'b1000_0);
  endfunction

endpackage
