// Second configuration of the polar decoder, for lint, elaboration and the top-level bench. It
// differs from the shipped one in list size, elements per path, sizes, RNTIs, and channel and
// metric widths.
`include "cal_polar_typedef.svh"

package cal_polar_l4_pkg;

  localparam cal_polar_pkg::cal_polar_cfg_t Cfg = '{
      ListSize: 4,
      PePerPath: 8,
      Sizes: 2,
      Rntis: 4,
      LlrBits: 8,
      ChanBits: 6,
      IntBits: 8,
      MetricBits: 11,
      LimitBits: 10
  };

  `CAL_POLAR_TYPEDEF_PORTS(Cfg)

endpackage
