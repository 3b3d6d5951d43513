+incdir+rtl/polar
rtl/polar/cal_polar_pkg.sv
rtl/polar/cal_polar_tables_pkg.sv
rtl/polar/core/cal_polar_core_pkg.sv
rtl/polar/core/cal_polar_select.sv
rtl/polar/core/cal_polar_paths.sv
rtl/polar/core/cal_polar_sched.sv
rtl/polar/core/cal_polar_pe.sv
rtl/polar/core/cal_polar_llr_mem.sv
rtl/polar/core/cal_polar_psum.sv
rtl/polar/core/cal_polar_metric.sv
rtl/polar/core/cal_polar_core.sv
dv/polar/cal_polar_core_small.sv
