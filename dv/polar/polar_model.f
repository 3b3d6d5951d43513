+incdir+rtl/polar
rtl/polar/cal_polar_pkg.sv
rtl/polar/cal_polar_tables_pkg.sv
lint/cal_polar_l4_pkg.sv
dv/polar/model/cal_polar_ref_pkg.sv
dv/polar/tb_polar_model.sv
