rtl/lib/cal_bits_pkg.sv
rtl/cal_pkg.sv
rtl/lib/cal_fifo.sv
rtl/lib/cal_ram_1r1w.sv
rtl/tracker/cal_tracker.sv
rtl/budget/cal_budget_order.sv
rtl/budget/cal_budget_fetch.sv
rtl/budget/cal_budget_emit.sv
rtl/budget/cal_budget_pending.sv
rtl/budget/cal_budget.sv
dv/formal/cal_formal_node.sv
dv/formal/cal_formal_cce.sv
dv/formal/cal_formal_harness.sv
