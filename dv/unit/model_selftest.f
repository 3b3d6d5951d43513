+incdir+dv/model
dv/model/cal_ref_pkg.sv
dv/model/tb_model_selftest.sv
