# Admission and rollback of the budget engine with the tracker at 16 CCEs per occasion, two cells.
# Every bmc task is a bounded proof from reset, and its depth is the number of cycles checked with
# the reset cycle included. The sizes of the deep, roll and wide configurations are listed in
# README.rst. Only the roll tasks reach a rollback (first undo in cycle 36, check after the last
# undo in cycle 41, next carrier start in cycle 43).
# The prove tasks are the unbounded attempts, which time out. Tasks are listed longest first, so
# that the parallel run ends soonest.

[tasks]
cover_roll roll cover
cover_deep deep cover
cover_wide wide cover
roll_p3_node roll bmc
roll_p3_cce roll bmc
deep_p4_node deep bmc
roll_p3_harness roll bmc
deep_p4_pend deep bmc
deep_p4_cce deep bmc
deep_p1 deep bmc
deep_p2 deep bmc
deep_p3_node deep bmc
deep_p3_cce deep bmc
wide_harness wide bmc
wide_items wide bmc
prove_roll_pdr roll prove pdr
prove_roll_kind roll prove kind

[options]
~prove: timeout 1200
bmc: mode bmc
cover: mode cover
prove: mode prove
prove: timeout 900
kind: depth 24
deep_p1: depth 32
deep_p2: depth 33
deep_p3_node: depth 32
deep_p3_cce: depth 32
deep_p4_node: depth 32
deep_p4_pend: depth 32
deep_p4_cce: depth 32
roll_p3_node: depth 39
roll_p3_cce: depth 42
roll_p3_harness: depth 44
wide_harness: depth 30
wide_items: depth 30
cover_deep: depth 33
cover_wide: depth 33
cover_roll: depth 44

[engines]
bmc: abc bmc3
cover: smtbmc --stbv yices
pdr: abc pdr
kind: smtbmc yices

[script]
deep: read_slang -DFORMAL -G MaxNCce=4 -G MaxPlanSets=2 -G MaxSymbols=1 -G UsedSets=2 -G MaxPlans=1 -G ReadyStore=1 -G Eager=1 -G AllItems=1 -G ItemOccasions=2 -G ItemVids=4 -G SingleSize=1 --top cal_formal_top cal_bits_pkg.sv cal_pkg.sv cal_fifo.sv cal_ram_1r1w.sv cal_tracker.sv cal_budget_order.sv cal_budget_fetch.sv cal_budget_emit.sv cal_budget_pending.sv cal_budget.sv cal_formal_node.sv cal_formal_cce.sv cal_formal_harness.sv cal_formal_top.sv
roll: read_slang -DFORMAL -G MaxNCce=4 -G MaxPlanSets=2 -G MaxSymbols=1 -G UsedSets=1 -G MaxPlans=1 -G ReadyStore=1 -G Eager=1 -G AllItems=1 -G ItemOccasions=1 -G ItemVids=2 -G SingleSize=1 --top cal_formal_top cal_bits_pkg.sv cal_pkg.sv cal_fifo.sv cal_ram_1r1w.sv cal_tracker.sv cal_budget_order.sv cal_budget_fetch.sv cal_budget_emit.sv cal_budget_pending.sv cal_budget.sv cal_formal_node.sv cal_formal_cce.sv cal_formal_harness.sv cal_formal_top.sv
wide: read_slang -DFORMAL -G MaxNCce=16 -G MaxPlanSets=3 -G MaxSymbols=2 -G UsedSets=3 -G MaxPlans=4 --top cal_formal_top cal_bits_pkg.sv cal_pkg.sv cal_fifo.sv cal_ram_1r1w.sv cal_tracker.sv cal_budget_order.sv cal_budget_fetch.sv cal_budget_emit.sv cal_budget_pending.sv cal_budget.sv cal_formal_node.sv cal_formal_cce.sv cal_formal_harness.sv cal_formal_top.sv
prep -top cal_formal_top

# Each task keeps its own group of assertions
deep_p1: select -set keep n:u_harness.p1_*
deep_p2: select -set keep n:u_harness.p2_*
deep_p3_node: select -set keep n:*u_node.p3_*
deep_p3_cce: select -set keep n:*u_cce.p3_* n:u_harness.p3_*
deep_p4_node: select -set keep n:*u_node.p4_* n:*u_node.p4_pend_* %d
deep_p4_pend: select -set keep n:*u_node.p4_pend_*
deep_p4_cce: select -set keep n:*u_cce.p4_* n:u_harness.p4_*
roll_p3_node: select -set keep n:*u_node.p3_*
roll_p3_cce: select -set keep n:*u_cce.p3_* n:*u_cce.p3_map_* %d
roll_p3_harness: select -set keep n:u_harness.p3_*
wide_harness: select -set keep n:u_harness.p*
wide_items: select -set keep n:*u_node.p* n:*u_cce.p*
prove: select -set keep n:*u_node.p3_* n:*u_cce.p3_* n:u_harness.p3_* n:u_harness.i_*
~cover: select -assert-min 1 @keep
~cover: chformal -assert -remove t:$check @keep %d
cover: chformal -assert -remove
# Events past the cover depth of a configuration are left out, see README.rst
cover_deep: chformal -cover -remove n:u_harness.c_undo n:u_harness.c_drop_after_admit n:u_harness.c_replay_end n:u_harness.c_rollback n:u_harness.c_carrier_after_rollback n:u_harness.c_overflow_other_fits n:u_harness.c_second_plan
cover_wide: chformal -cover -remove n:u_harness.c_undo n:u_harness.c_drop_after_admit n:u_harness.c_replay_end n:u_harness.c_rollback n:u_harness.c_carrier_after_rollback n:u_harness.c_overflow_other_fits n:u_harness.c_second_plan
cover_roll: chformal -cover -remove n:u_harness.c_drop_after_admit n:u_harness.c_common_overflow n:u_harness.c_overflow_other_fits n:u_harness.c_second_plan

[files]
../../rtl/lib/cal_bits_pkg.sv
../../rtl/cal_pkg.sv
../../rtl/lib/cal_fifo.sv
../../rtl/lib/cal_ram_1r1w.sv
../../rtl/tracker/cal_tracker.sv
../../rtl/budget/cal_budget_order.sv
../../rtl/budget/cal_budget_fetch.sv
../../rtl/budget/cal_budget_emit.sv
../../rtl/budget/cal_budget_pending.sv
../../rtl/budget/cal_budget.sv
cal_formal_node.sv
cal_formal_cce.sv
cal_formal_harness.sv
cal_formal_top.sv
