+incdir+rtl/polar
rtl/lib/cal_bits_pkg.sv
rtl/polar/cal_polar_pkg.sv
rtl/polar/cal_polar_tables_pkg.sv
rtl/lib/cal_fifo.sv
rtl/lib/cal_ram_1p.sv
rtl/lib/cal_clock_gate.sv
rtl/lib/cal_reset_sync.sv
rtl/polar/intake/cal_polar_req_check.sv
rtl/polar/intake/cal_polar_intake.sv
rtl/polar/search/cal_polar_chan_buffer.sv
rtl/polar/search/cal_polar_rate.sv
rtl/polar/search/cal_polar_code_params.sv
rtl/polar/search/cal_polar_setup.sv
rtl/polar/search/cal_polar_search.sv
rtl/polar/core/cal_polar_select.sv
rtl/polar/core/cal_polar_paths.sv
rtl/polar/core/cal_polar_core_pkg.sv
rtl/polar/core/cal_polar_sched.sv
rtl/polar/core/cal_polar_pe.sv
rtl/polar/core/cal_polar_llr_mem.sv
rtl/polar/core/cal_polar_psum.sv
rtl/polar/core/cal_polar_metric.sv
rtl/polar/core/cal_polar_core.sv
rtl/polar/output/cal_polar_output.sv
rtl/polar/output/cal_polar_regs.sv
rtl/polar/cal_polar_decoder.sv
