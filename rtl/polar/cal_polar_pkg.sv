// Configuration, records and constants of the polar decoder
`include "cal_polar_typedef.svh"

package cal_polar_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned ListSize;
    int unsigned PePerPath;
    int unsigned Sizes;
    int unsigned Rntis;
    int unsigned LlrBits;
    int unsigned ChanBits;
    int unsigned IntBits;
    int unsigned MetricBits;
    int unsigned LimitBits;
  } cal_polar_cfg_t;

  localparam cal_polar_cfg_t PolarCfg = '{
      ListSize: 8,
      PePerPath: 16,
      Sizes: 4,
      Rntis: 8,
      LlrBits: 8,
      ChanBits: 7,
      IntBits: 8,
      MetricBits: 12,
      LimitBits: 11
  };

  // Sizes of the shipped build, for the testbenches and the model. The units take theirs from Cfg.
  localparam int unsigned NumPaths = PolarCfg.ListSize;
  localparam int unsigned NumPe = PolarCfg.PePerPath;
  localparam int unsigned MaxSizes = PolarCfg.Sizes;
  localparam int unsigned NumRntis = PolarCfg.Rntis;
  localparam int unsigned ChanW = PolarCfg.ChanBits;
  localparam int unsigned IntW = PolarCfg.IntBits;
  localparam int unsigned MetricW = PolarCfg.MetricBits;
  localparam int unsigned LimitW = PolarCfg.LimitBits;

  // Code limits of the DCI chain
  localparam int unsigned MinA = 12;
  localparam int unsigned MaxA = 140;
  localparam int unsigned CrcW = 24;
  localparam int unsigned MaxK = MaxA + CrcW;
  localparam int unsigned MaxLogN = 9;
  localparam int unsigned MaxN = 1 << MaxLogN;
  localparam int unsigned MaxLogAl = 4;
  localparam int unsigned LlrsPerE = 108;
  localparam int unsigned LlrsPerBeat = 8;
  localparam int unsigned MaxBeats = (LlrsPerE * 16 + LlrsPerBeat - 1) / LlrsPerBeat;
  localparam int unsigned ReliabilityLen = MaxN;
  localparam int unsigned SubBlocks = 32;

  // Widths of the shipped build, for the testbenches and the model
  localparam int unsigned ChanRowLlrs = NumPe;
  localparam int unsigned SizeIdxW = $clog2(MaxSizes);
  localparam int unsigned RntiIdxW = $clog2(NumRntis);
  localparam int unsigned PathW = $clog2(NumPaths);
  localparam int unsigned ChanRowW = $clog2(MaxN / ChanRowLlrs);

  // Storage
  localparam int unsigned NumJobBuffers = 2;
  localparam int unsigned JobBufferDepth = 256;
  localparam int unsigned NumChanBuffers = 2;
  localparam int unsigned NumTableSets = 2;
  localparam int unsigned NumEntries = 2;
  localparam int unsigned ReqFifoDepth = 2;
  localparam int unsigned NodeMapW = 2 * MaxN;

  // Field widths
  localparam int unsigned JobIdW = 16;
  localparam int unsigned RntiW = 16;
  localparam int unsigned AW = 8;
  localparam int unsigned KW = 8;
  localparam int unsigned LogAlW = 3;
  localparam int unsigned LogNW = 4;
  localparam int unsigned NumSizesW = 3;
  localparam int unsigned BeatW = $clog2(JobBufferDepth);
  localparam int unsigned InfoIdxW = $clog2(MaxK + 1);
  localparam int unsigned RoleIdxW = 8;
  localparam int unsigned CounterW = 32;

  // APB register map, byte addresses
  localparam int unsigned ApbAddrW = 12;
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegBuild = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h010;
  localparam logic [ApbAddrW-1:0] RegCntJobs = 12'h020;
  localparam logic [ApbAddrW-1:0] RegCntDecodes = 12'h024;
  localparam logic [ApbAddrW-1:0] RegCntFound = 12'h028;
  localparam logic [ApbAddrW-1:0] RegCntCrcStops = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegCntMetricStops = 12'h030;
  localparam logic [ApbAddrW-1:0] RegCntSizesSkipped = 12'h034;
  localparam logic [ApbAddrW-1:0] RegCntReqErrors = 12'h038;
  localparam logic [ApbAddrW-1:0] RegCntLlrErrors = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegCntIdDiscards = 12'h040;
  localparam logic [31:0] IdValue = 32'h504F_4C52;

  localparam int unsigned NumCounters = 9;
  localparam int unsigned IrqReqError = 0;
  localparam int unsigned IrqLlrError = 1;
  localparam int unsigned NumIrqs = 2;

  // Clock-gated units, in the order of unit_clk_en
  localparam int unsigned UnitIntake = 0;
  localparam int unsigned UnitSearch = 1;
  localparam int unsigned UnitCore = 2;
  localparam int unsigned NumGatedUnits = 3;

  typedef enum logic [1:0] {
    StatusNotFound = 2'd0,
    StatusFound    = 2'd1,
    StatusReqError = 2'd2,
    StatusLlrError = 2'd3
  } status_e;

  typedef enum logic [1:0] {
    ModeRepetition = 2'd0,
    ModePuncturing = 2'd1,
    ModeShortening = 2'd2
  } rate_mode_e;

  typedef enum logic [1:0] {
    EndFound      = 2'd0,
    EndCrcStop    = 2'd1,
    EndMetricStop = 2'd2
  } decode_end_e;

  // Search to rate recovery: fill one channel buffer from one job buffer
  typedef struct packed {
    logic              job_buffer;
    logic              chan_buffer;
    logic [LogAlW-1:0] al_log2;
    logic [LogNW-1:0]  log_n;
    rate_mode_e        mode;
  } rate_req_t;

  // Role of one information bit, in index order of the information set
  typedef struct packed {
    logic                crc;
    logic [RoleIdxW-1:0] index;
  } role_t;

  // Request error rules of the specification, one flag each
  typedef struct packed {
    logic mask;
    logic a;
    logic sizes;
    logic al;
  } req_rules_t;

  // Records of the shipped build
  `CAL_POLAR_TYPEDEF_PORTS(PolarCfg)
  `CAL_POLAR_TYPEDEF_INTERNAL(PolarCfg, MaxLogN)

endpackage
