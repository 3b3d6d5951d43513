`verilator_config
// The clock-gate model is a latch open while the clock is low, which is the intended cell behaviour
lint_off -rule LATCH -file "*rtl/lib/cal_clock_gate.sv"
lint_off -rule COMBDLY -file "*rtl/lib/cal_clock_gate.sv"
// Assertions name the reset in disable iff, which Verilator counts as a synchronous use of an asynchronous reset
lint_off -rule SYNCASYNCNET
// The packages hold the constants of both builds and the whole register map, not all used by one build
lint_off -rule UNUSEDPARAM -file "*rtl/cal_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cal_regs_pkg.sv"
// The polar package keeps the sizes of the shipped build for the testbenches and the model, while the units take theirs from the configuration
lint_off -rule UNUSEDPARAM -file "*rtl/polar/cal_polar_pkg.sv"
// The reduced job record drops fields on purpose, and the address decode looks only at the upper bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/cal_pkg.sv" -match "*pack_job_reduced*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cal_pkg.sv" -match "*'info'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cal_regs_pkg.sv" -match "*'addr'*"
// The core's execute stage keeps the whole row record of its schedule, and the core leaves the RNTI masks to the paths unit
lint_off -rule UNUSEDSIGNAL -file "*rtl/polar/core/cal_polar_core.sv" -match "*'exec_op'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/polar/core/cal_polar_core.sv" -match "*'rnti_left'*"
// The core takes its sizes from its configuration parameter, and the package keeps the shipped ones for the testbenches
lint_off -rule UNUSEDPARAM -file "*rtl/polar/cal_polar_pkg.sv" -match "*'NumPe'*"
lint_off -rule UNUSEDPARAM -file "*rtl/polar/cal_polar_pkg.sv" -match "*'IntW'*"
lint_off -rule UNUSEDPARAM -file "*rtl/polar/cal_polar_pkg.sv" -match "*'PathW'*"
