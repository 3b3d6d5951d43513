# Lazy copy, list and progress of the list decoder core at N = 8: the n8 and n8l4 configurations
# have four paths, the n8l2 configuration two, each of four elements.
# Every bmc task is bounded from reset, and its depth counts the reset cycle. Depths and the
# decode bound are explained in README.rst.

[tasks]
n8l2_p1 n8l2 bmc
n8l4_p1 n8l4 bmc
n8_p2 n8 bmc
n8_p5 n8 bmc
cover_n8l2 n8l2 cover
cover_n8 n8 cover
reach_crc_stop n8 reach
reach_longest n8 reach

[options]
bmc: mode bmc
cover: mode cover
reach: mode bmc
reach: expect fail
~n8l2_p1: timeout 900
n8l2_p1: timeout 1800
n8l2_p1: depth 45
n8l4_p1: depth 24
n8_p2: depth 48
n8_p5: depth 48
cover_n8l2: depth 12
cover_n8: depth 16
reach_crc_stop: depth 24
reach_longest: depth 48

[engines]
bmc: abc bmc3
reach: abc bmc3
cover: smtbmc yices

[script]
n8l2: read_slang -DFORMAL -G LogMaxN=3 -G ListSize=2 -G PePerPath=4 -G IntBits=8 -G MetricBits=9 -G TagWrites=1 -G DecodeBound=45 --top cal_polar_formal_core cal_bits_pkg.sv cal_polar_pkg.sv cal_polar_tables_pkg.sv cal_polar_core_pkg.sv cal_polar_select.sv cal_polar_paths.sv cal_polar_sched.sv cal_polar_pe.sv cal_polar_llr_mem.sv cal_polar_psum.sv cal_polar_metric.sv cal_polar_core.sv cal_polar_formal_core.sv
n8l4: read_slang -DFORMAL -G LogMaxN=3 -G ListSize=4 -G PePerPath=4 -G IntBits=8 -G MetricBits=9 -G TagWrites=1 -G DecodeBound=45 --top cal_polar_formal_core cal_bits_pkg.sv cal_polar_pkg.sv cal_polar_tables_pkg.sv cal_polar_core_pkg.sv cal_polar_select.sv cal_polar_paths.sv cal_polar_sched.sv cal_polar_pe.sv cal_polar_llr_mem.sv cal_polar_psum.sv cal_polar_metric.sv cal_polar_core.sv cal_polar_formal_core.sv
n8: read_slang -DFORMAL -G LogMaxN=3 -G ListSize=4 -G PePerPath=4 -G DecodeBound=45 --top cal_polar_formal_core cal_bits_pkg.sv cal_polar_pkg.sv cal_polar_tables_pkg.sv cal_polar_core_pkg.sv cal_polar_select.sv cal_polar_paths.sv cal_polar_sched.sv cal_polar_pe.sv cal_polar_llr_mem.sv cal_polar_psum.sv cal_polar_metric.sv cal_polar_core.sv cal_polar_formal_core.sv
prep -top cal_polar_formal_core

# The proofs take any result of the processing elements, which stands for any channel LLRs and
# leaves the min-sum arithmetic out of the solver's work. The cover and reach tasks of n8 keep it,
# and cover_n8l2 shows the events of the model that n8l2_p1 proves, with the tags.
bmc: cutpoint w:u_core.g_path*.u_pe.result
cover_n8l2: cutpoint w:u_core.g_path*.u_pe.result

# Each task keeps its own group of assertions
n8l2_p1: select -set keep n:p1_*
n8l4_p1: select -set keep n:p1_*
n8_p2: select -set keep n:p2_*
n8_p5: select -set keep n:p5_*
reach_crc_stop: select -set keep n:r_crc_stop
reach_longest: select -set keep n:r_longest
~cover: select -assert-min 1 @keep
~cover: chformal -assert -remove t:$check @keep %d
cover: chformal -assert -remove
# The CRC stop and the longest decode lie past the cover depth, and reach tasks show them
cover: chformal -cover -remove n:c_crc_stop n:c_longest
cover_n8l2: chformal -cover -remove n:c_found n:c_crc_stop n:c_metric_stop n:c_mask_lost n:c_pass_cleared

[files]
../../../rtl/polar/cal_polar_typedef.svh
../../../rtl/lib/cal_bits_pkg.sv
../../../rtl/polar/cal_polar_pkg.sv
../../../rtl/polar/cal_polar_tables_pkg.sv
../../../rtl/polar/core/cal_polar_core_pkg.sv
../../../rtl/polar/core/cal_polar_select.sv
../../../rtl/polar/core/cal_polar_paths.sv
../../../rtl/polar/core/cal_polar_sched.sv
../../../rtl/polar/core/cal_polar_pe.sv
../../../rtl/polar/core/cal_polar_llr_mem.sv
../../../rtl/polar/core/cal_polar_psum.sv
../../../rtl/polar/core/cal_polar_metric.sv
../../../rtl/polar/core/cal_polar_core.sv
cal_polar_formal_core.sv
