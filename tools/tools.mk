# Commands of the simulator, synthesis and equivalence tools, included by the Makefile

SIM ?= poppy
SYNTH ?= gatesyn
EQUIV ?= eqcheck
ROUTER ?= laypnr

# Simulation: compile and run in one call, four-state, exits non-zero on an error or a failed assertion
SIM_RUN = $(SIM) sim --timescale 1ns/1ps
SIM_DEFINE = -D
# Random start state of every flop and memory of the design under test
SIM_RANDOM_START = --two-state=random:SEED --two-state-module MODULE
SIM_SEED = --seed
# Mutant runs stop at the first failed assertion or $$error, because the test has failed by then
MUTANT_SIM_RUN = $(SIM_RUN) --stop-after-errors 1

# Elaboration check: refuses latches, combinational loops, undriven and multiply driven nets.
# The clock-gate wrapper holds the one intended latch, so it is a black box here.
ELAB_RUN = $(SYNTH) lint --rules chip --no-latches --blackbox cal_clock_gate

# Synthesis and timing of one build at the slow corner, with its run record:
# $(call SYNTH_BUILD,top,file list,out folder). The libraries, LEFs and SDC come from syn/asap7.mk.
SYNTH_BUILD = $(SYNTH) --run-record $(3)/run.json tools/synth.tcl top $(1) files $(2) \
  sdc $(SYN_SDC) out $(3) libs "$(SYN_LIBS)" lefs "$(SYN_LEFS)" dont_use "$(SYN_DONT_USE)" \
  threads $(JOBS)
# Log messages that fail make synth: latches, undriven nets and open inputs, several drivers,
# combinational loops, a clock out of reach, and constraints that failed or left flops untimed
SYNTH_LOG_STOP = \[(SV-22[67]|SV-248|WIR-00[1-5]|SV-23[23]|SV-249|FLOW-042|SDC-00[236])\]

# Commands of make pnr, which pnr/run.sh completes with its own arguments:
# synthesis (pairs of words as for tools/synth.tcl), the stock layout flow with the router in place
# of OpenROAD, the equivalence check of a routed unit, and the simulator for gate-level tests.
PNR_SYNTH_RUN = $(SYNTH) $(CURDIR)/tools/synth.tcl sdc $(CURDIR)/$(SYN_SDC) libs "$(SYN_LIBS)" \
  lefs "$(SYN_LEFS)" dont_use "$(SYN_DONT_USE)" threads $(PNR_JOBS)
PNR_FLOW_RUN = make -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v $(ROUTER)) \
  NUM_CORES=$(PNR_JOBS)
PNR_EQUIV_RUN = $(CURDIR)/tools/equiv.sh
PNR_EQUIV_LIBS = $(SYN_LIBS)
GATE_SIM_RUN = $(SIM) sim --timescale 1ns/1ps -nospecify

# Equivalence of a mutated unit to the unchanged RTL for dv/mutants/run.sh, which adds its own
# arguments: the unit, file list, both trees, the mode, the output folder, threads and libraries
MUTANT_PROOF_RUN = $(CURDIR)/tools/mutant_equiv.sh
