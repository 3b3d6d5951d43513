// Small configuration of the decoder's units for the proofs of order and ownership
`include "cal_polar_typedef.svh"

package cal_polar_formal_pkg;

  // Two sizes and two RNTIs, the rest as shipped
  localparam cal_polar_pkg::cal_polar_cfg_t FlowCfg = '{
      ListSize: cal_polar_pkg::PolarCfg.ListSize,
      PePerPath: cal_polar_pkg::PolarCfg.PePerPath,
      Sizes: 2,
      Rntis: 2,
      LlrBits: cal_polar_pkg::PolarCfg.LlrBits,
      ChanBits: cal_polar_pkg::PolarCfg.ChanBits,
      IntBits: cal_polar_pkg::PolarCfg.IntBits,
      MetricBits: cal_polar_pkg::PolarCfg.MetricBits,
      LimitBits: cal_polar_pkg::PolarCfg.LimitBits
  };

  `CAL_POLAR_TYPEDEF_PORTS(FlowCfg)
  `CAL_POLAR_TYPEDEF_INTERNAL(FlowCfg, cal_polar_pkg::MaxLogN)

endpackage
