+define+CAL_POLAR_CFG_L4
-f lint/polar_decoder_l4.f
+incdir+dv/polar
dv/polar/model/cal_polar_ref_pkg.sv
dv/polar/cal_polar_tb_pkg.sv
dv/polar/cal_polar_tb_apb.sv
dv/polar/cal_polar_tb_req.sv
dv/polar/cal_polar_tb_llr.sv
dv/polar/cal_polar_tb_rsp.sv
dv/polar/cal_polar_tb_scoreboard.sv
dv/polar/tb_polar_decoder.sv
