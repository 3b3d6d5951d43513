-f rtl/polar_decoder.f
lint/cal_polar_l4_pkg.sv
lint/cal_polar_decoder_l4.sv
