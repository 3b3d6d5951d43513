// Budget engine and tracker unit testbench, at the full bitmap width and at 16 CCEs per occasion
`timescale 1ns / 1ps

module tb_budget;
  import cal_pkg::*;

  localparam cal_cfg_t CfgNarrow = '{
      NumCells: 8,
      NumLanes: 2,
      JobWidth: 128,
      CrossCarrier: 1'b1,
      IdsPerLane: 8192,
      CcesPerOccasion: 16,
      PendingDepth: 1024
  };

  // The env whose width matches +CCES runs, and the other one stays without a clock
  tb_budget_env #(.Cfg(CfgFlagship)) u_full ();
  tb_budget_env #(.Cfg(CfgNarrow)) u_narrow ();

  initial begin
    int unsigned cces_arg;
    cces_arg = 256;
    void'($value$plusargs("CCES=%d", cces_arg));
    if (cces_arg != CfgFlagship.CcesPerOccasion && cces_arg != CfgNarrow.CcesPerOccasion)
      $fatal(1, "no bench for %0d CCEs per occasion", cces_arg);
  end

endmodule
