+incdir+rtl/polar
rtl/lib/cal_bits_pkg.sv
rtl/polar/cal_polar_pkg.sv
rtl/polar/output/cal_polar_regs.sv
dv/polar/tb_polar_regs.sv
