+incdir+rtl/polar
rtl/lib/cal_bits_pkg.sv
rtl/polar/cal_polar_pkg.sv
rtl/polar/cal_polar_tables_pkg.sv
dv/formal/polar/cal_polar_formal_pkg.sv
rtl/lib/cal_fifo.sv
rtl/lib/cal_ram_1p.sv
rtl/polar/intake/cal_polar_req_check.sv
rtl/polar/intake/cal_polar_intake.sv
rtl/polar/search/cal_polar_chan_buffer.sv
rtl/polar/search/cal_polar_rate.sv
rtl/polar/search/cal_polar_code_params.sv
rtl/polar/search/cal_polar_setup.sv
rtl/polar/search/cal_polar_search.sv
rtl/polar/output/cal_polar_output.sv
dv/formal/polar/cal_polar_formal_order.sv
dv/formal/polar/cal_polar_formal_flow.sv
