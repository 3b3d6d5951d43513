-f rtl/polar_decoder.f
dv/polar/model/cal_polar_ref_pkg.sv
dv/polar/tb_polar_core.sv
