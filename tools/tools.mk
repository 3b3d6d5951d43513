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

# Elaboration check: refuses latches, combinational loops, undriven and multiply driven nets.
# The clock-gate wrapper holds the one intended latch, so it is a black box here.
ELAB_RUN = $(SYNTH) lint --rules chip --no-latches --blackbox cal_clock_gate
