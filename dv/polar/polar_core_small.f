-f dv/polar/cal_polar_core_small.f
dv/polar/model/cal_polar_ref_pkg.sv
dv/polar/tb_polar_core_small.sv
