`verilator_config
// The core alone uses only the CRC columns of the constant tables
lint_off -rule UNUSEDPARAM -file "*rtl/polar/cal_polar_tables_pkg.sv"
