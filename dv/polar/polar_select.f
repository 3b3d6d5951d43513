+incdir+rtl/polar
rtl/polar/cal_polar_pkg.sv
rtl/polar/core/cal_polar_select.sv
dv/polar/tb_polar_select.sv
