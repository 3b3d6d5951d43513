rtl/lib/cal_bits_pkg.sv
rtl/polar/cal_polar_pkg.sv
rtl/polar/cal_polar_tables_pkg.sv
rtl/lib/cal_fifo.sv
rtl/lib/cal_ram_1p.sv
rtl/lib/cal_clock_gate.sv
rtl/lib/cal_reset_sync.sv
rtl/polar/intake/cal_polar_intake.sv
rtl/polar/search/cal_polar_rate.sv
rtl/polar/search/cal_polar_search.sv
rtl/polar/core/cal_polar_select.sv
rtl/polar/core/cal_polar_paths.sv
rtl/polar/core/cal_polar_core.sv
rtl/polar/output/cal_polar_output.sv
rtl/polar/output/cal_polar_regs.sv
rtl/polar/cal_polar_decoder.sv
