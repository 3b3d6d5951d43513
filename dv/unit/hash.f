rtl/lib/cal_bits_pkg.sv
rtl/cal_pkg.sv
rtl/hash/cal_hash_pkg.sv
rtl/lib/cal_fifo.sv
rtl/lib/cal_ram_1p.sv
rtl/lib/cal_ram_1r1w.sv
rtl/lib/cal_clock_gate.sv
rtl/hash/cal_level_setup.sv
rtl/hash/cal_cand_setup.sv
rtl/hash/cal_cand_stream.sv
rtl/hash/cal_mod_mult.sv
rtl/hash/cal_y_datapath.sv
rtl/hash/cal_y_unit.sv
rtl/hash/cal_hash.sv
dv/unit/tb_hash.sv
