// Second configuration of the polar decoder, checked by lint and elaboration only
`include "cal_polar_typedef.svh"

package cal_polar_l4_pkg;

  localparam cal_polar_pkg::cal_polar_cfg_t Cfg = '{
      ListSize: 4,
      PePerPath: 8,
      Sizes: cal_polar_pkg::PolarCfg.Sizes,
      Rntis: cal_polar_pkg::PolarCfg.Rntis,
      LlrBits: cal_polar_pkg::PolarCfg.LlrBits,
      ChanBits: cal_polar_pkg::PolarCfg.ChanBits,
      IntBits: cal_polar_pkg::PolarCfg.IntBits,
      MetricBits: cal_polar_pkg::PolarCfg.MetricBits,
      LimitBits: cal_polar_pkg::PolarCfg.LimitBits
  };

  `CAL_POLAR_TYPEDEF_PORTS(Cfg)

endpackage
