`verilator_config
// The clock-gate model is a latch open while the clock is low, which is the intended cell behaviour
lint_off -rule LATCH -file "*rtl/lib/cal_clock_gate.sv"
lint_off -rule COMBDLY -file "*rtl/lib/cal_clock_gate.sv"
// Assertions name the reset in disable iff, which Verilator counts as a synchronous use of an asynchronous reset
lint_off -rule SYNCASYNCNET
