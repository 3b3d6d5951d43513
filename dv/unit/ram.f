rtl/lib/cal_ram_1r1w.sv
dv/gate/cal_macro_models.sv
dv/unit/tb_ram.sv
