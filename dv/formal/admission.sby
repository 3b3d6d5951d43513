# Admission and rollback of the budget engine with the tracker at 16 CCEs per occasion.
# Every task is a bounded proof from reset, and its depth is the number of cycles checked with
# the reset cycle included. The sizes of the deep, roll and wide configurations are listed in
# README.rst. Only the roll tasks reach the check after a rollback with entries (cycle 37).

[tasks]
deep_p1 deep
deep_p2 deep
deep_p3_node deep
deep_p3_cce deep
deep_p4_node deep
deep_p4_pend deep
deep_p4_cce deep
roll_p3_node roll
roll_p3_cce roll
roll_p3_totals roll
wide_harness wide
wide_items wide
cover_deep deep cover
cover_wide wide cover
cover_roll roll cover

[options]
timeout 1200
~cover: mode bmc
cover: mode cover
deep_p1: depth 32
deep_p2: depth 40
deep_p3_node: depth 36
deep_p3_cce: depth 33
deep_p4_node: depth 33
deep_p4_pend: depth 36
deep_p4_cce: depth 35
roll_p3_node: depth 40
roll_p3_cce: depth 40
roll_p3_totals: depth 40
wide_harness: depth 30
wide_items: depth 31
cover_deep: depth 38
cover_wide: depth 38
cover_roll: depth 38

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
deep: read_slang -DFORMAL -G MaxNCce=4 -G MaxPlanSets=2 -G MaxSymbols=1 -G UsedSets=2 -G MaxPlans=1 -G ReadyStore=1 -G Eager=1 -G AllItems=1 -G ItemOccasions=2 -G ItemVids=4 --top cal_formal_top cal_pkg.sv cal_fifo.sv cal_ram_1r1w.sv cal_tracker.sv cal_budget_setup.sv cal_budget_pending.sv cal_budget.sv cal_formal_node.sv cal_formal_cce.sv cal_formal_harness.sv cal_formal_top.sv
roll: read_slang -DFORMAL -G MaxNCce=4 -G MaxPlanSets=1 -G MaxSymbols=1 -G UsedSets=1 -G MaxPlans=1 -G ReadyStore=1 -G Eager=1 -G AllItems=1 -G ItemOccasions=1 -G ItemVids=2 --top cal_formal_top cal_pkg.sv cal_fifo.sv cal_ram_1r1w.sv cal_tracker.sv cal_budget_setup.sv cal_budget_pending.sv cal_budget.sv cal_formal_node.sv cal_formal_cce.sv cal_formal_harness.sv cal_formal_top.sv
wide: read_slang -DFORMAL -G MaxNCce=16 -G MaxPlanSets=3 -G MaxSymbols=2 -G UsedSets=3 -G MaxPlans=4 --top cal_formal_top cal_pkg.sv cal_fifo.sv cal_ram_1r1w.sv cal_tracker.sv cal_budget_setup.sv cal_budget_pending.sv cal_budget.sv cal_formal_node.sv cal_formal_cce.sv cal_formal_harness.sv cal_formal_top.sv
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
roll_p3_totals: select -set keep n:u_harness.p3_*
wide_harness: select -set keep n:u_harness.p*
wide_items: select -set keep n:*u_node.p* n:*u_cce.p*
~cover: select -assert-min 1 @keep
~cover: chformal -assert -remove t:$check @keep %d
cover: chformal -assert -remove
cover_deep: chformal -cover -remove n:u_harness.c_second_plan
cover_roll: chformal -cover -remove n:u_harness.c_second_plan n:u_harness.c_drop_after_admit

[files]
../../rtl/cal_pkg.sv
../../rtl/lib/cal_fifo.sv
../../rtl/lib/cal_ram_1r1w.sv
../../rtl/tracker/cal_tracker.sv
../../rtl/budget/cal_budget_setup.sv
../../rtl/budget/cal_budget_pending.sv
../../rtl/budget/cal_budget.sv
cal_formal_node.sv
cal_formal_cce.sv
cal_formal_harness.sv
cal_formal_top.sv
