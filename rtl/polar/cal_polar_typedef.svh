// Records of the polar decoder whose widths follow a configuration
`ifndef CAL_POLAR_TYPEDEF_SVH
`define CAL_POLAR_TYPEDEF_SVH

// Width of an index over count items, at least one bit
`define CAL_POLAR_INDEX_W(count) (((count) > 1) ? $clog2(count) : 1)

// Request and response at the ports
`define CAL_POLAR_TYPEDEF_PORTS(cfg) \
  typedef struct packed { \
    logic [cal_polar_pkg::JobIdW-1:0]                               job_id; \
    logic [cal_polar_pkg::LogAlW-1:0]                               al_log2; \
    logic [cal_polar_pkg::NumSizesW-1:0]                            num_sizes; \
    logic [(cfg.Sizes)-1:0][cal_polar_pkg::AW-1:0]                  size_a; \
    logic [(cfg.Sizes)-1:0][(cfg.Rntis)-1:0]                        rnti_mask; \
    logic [(cfg.Rntis)-1:0][cal_polar_pkg::RntiW-1:0]               rnti; \
    logic [(cfg.LimitBits)-1:0]                                     metric_limit; \
  } req_t; \
  typedef struct packed { \
    logic [cal_polar_pkg::JobIdW-1:0]                               job_id; \
    cal_polar_pkg::status_e                                         status; \
    logic [`CAL_POLAR_INDEX_W(cfg.Sizes)-1:0]                       size_index; \
    logic [`CAL_POLAR_INDEX_W(cfg.Rntis)-1:0]                       rnti_index; \
    logic [cal_polar_pkg::AW-1:0]                                   a; \
    logic [cal_polar_pkg::MaxA-1:0]                                 payload; \
    logic [(cfg.MetricBits)-1:0]                                    metric; \
    logic [(cfg.Sizes)-1:0]                                         sizes_skipped; \
    logic [(cfg.Sizes)-1:0]                                         sizes_decoded; \
  } rsp_t;

// Records between the units. The code table's zero map is the all-frozen tree as a heap: bit
// 2^log_max_n + i is leaf i, bit h is the AND of bits 2h and 2h + 1, and the root of a code of size
// 2^n is bit 2^(log_max_n - n). A table holds a role for at most min(MaxK, 2^log_max_n) bits.
`define CAL_POLAR_TYPEDEF_INTERNAL(cfg, log_max_n) \
  typedef struct packed { \
    logic                                                           table_set; \
    logic                                                           chan_buffer; \
    logic [cal_polar_pkg::LogNW-1:0]                                log_n; \
    logic [cal_polar_pkg::AW-1:0]                                   a; \
    logic [cal_polar_pkg::KW-1:0]                                   k; \
    logic [cal_polar_pkg::CrcW-1:0]                                 crc_start; \
    logic [(cfg.Rntis)-1:0][cal_polar_pkg::RntiW-1:0]               rnti; \
    logic [(cfg.Rntis)-1:0]                                         rnti_mask; \
    logic [(cfg.LimitBits)-1:0]                                     metric_limit; \
  } decode_req_t; \
  typedef struct packed { \
    cal_polar_pkg::decode_end_e                                     end_kind; \
    logic [cal_polar_pkg::InfoIdxW-1:0]                             stop_bit; \
    logic [`CAL_POLAR_INDEX_W(cfg.Rntis)-1:0]                       rnti_index; \
    logic [(cfg.MetricBits)-1:0]                                    metric; \
    logic [cal_polar_pkg::MaxA-1:0]                                 payload; \
  } decode_rsp_t; \
  typedef struct packed { \
    logic [2*(2**(log_max_n))-1:0]                                  zero; \
    cal_polar_pkg::role_t [((cal_polar_pkg::MaxK < 2**(log_max_n)) \
        ? cal_polar_pkg::MaxK : 2**(log_max_n))-1:0]                role; \
  } code_table_t; \
  typedef struct packed { \
    logic                                                           job; \
    logic                                                           decode; \
    logic                                                           found; \
    logic                                                           crc_stop; \
    logic                                                           metric_stop; \
    logic [`CAL_POLAR_INDEX_W(cfg.Sizes):0]                         sizes_skipped; \
    logic                                                           req_error; \
    logic                                                           llr_error; \
    logic                                                           id_discard; \
  } events_t;

`endif
