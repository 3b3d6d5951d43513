`verilator_config
// The clock-gate model is a latch open while the clock is low, which is the intended cell behaviour
lint_off -rule LATCH -file "*rtl/lib/cal_clock_gate.sv"
lint_off -rule COMBDLY -file "*rtl/lib/cal_clock_gate.sv"
// Assertions sample the synchronized reset synchronously while the flops use it asynchronously
lint_off -rule SYNCASYNCNET -file "*rtl/cal_top.sv"
