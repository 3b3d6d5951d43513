rtl/lib/cal_bits_pkg.sv
rtl/cal_pkg.sv
rtl/lib/cal_fifo.sv
rtl/lib/cal_ram_1p.sv
rtl/lib/cal_ram_1r1w.sv
rtl/lib/cal_clock_gate.sv
rtl/tracker/cal_tracker.sv
rtl/budget/cal_budget_order.sv
rtl/budget/cal_budget_fetch.sv
rtl/budget/cal_budget_emit.sv
rtl/budget/cal_budget_pending.sv
rtl/budget/cal_budget.sv
dv/unit/tb_budget_env.sv
dv/unit/tb_budget.sv
