# Callington-PDCCH build and check targets
include tools/tools.mk
include syn/asap7.mk

BUILDS := flagship reduced
BUILD_DIR := build
JOBS ?= $(shell nproc)

export SIM_RUN SIM_DEFINE SIM_RANDOM_START SIM_SEED JOBS

.PHONY: all ci check-tools lint elab test test-unit test-top coverage formal mutants synth pnr clean

all: ci

ci: lint elab test mutants coverage formal

# A missing tool fails the run instead of skipping a check
check-tools:
	@for tool in $(SIM) $(SYNTH) verilator slang timeout xargs; do \
	  command -v $$tool >/dev/null 2>&1 || { echo "missing tool: $$tool"; exit 1; }; \
	done

lint:
	@for build in $(BUILDS); do \
	  echo "lint $$build"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f rtl/$$build.f --top-module cal_$$build || exit 1; \
	  slang -q -f rtl/$$build.f --top cal_$$build || exit 1; \
	done

elab:
	@for build in $(BUILDS); do \
	  echo "elab $$build"; \
	  $(ELAB_RUN) --top cal_$$build -f rtl/$$build.f || exit 1; \
	done

test: test-unit test-top

test-unit:
	OUT=$(BUILD_DIR)/unit dv/run_tests.sh dv/unit_tests.list dv/known_failures.list

test-top:
	OUT=$(BUILD_DIR)/test dv/run_tests.sh dv/tests.list dv/known_failures.list

# RTL line and branch coverage and the test plan's cover points, measured under Verilator because
# the simulator counts no coverage. The long tests run shortened, see dv/coverage/plusargs.list.
# Every point of dv/coverage/cover_points.list must be hit.
coverage:
	OUT=$(BUILD_DIR)/coverage dv/coverage/run.sh

# Synthesis of every build at the slow corner. A build fails on a tool error, on a log message of
# SYNTH_LOG_STOP or on negative setup slack, and the other builds still run.
SYNTH_DIR := $(BUILD_DIR)/synth

synth:
	@status=0; \
	for build in $(BUILDS); do \
	  out=$(SYNTH_DIR)/$$build; \
	  rm -rf $$out; \
	  mkdir -p $$out; \
	  echo "synth $$build"; \
	  if ! $(call SYNTH_BUILD,cal_$$build,rtl/$$build.f,$$out) > $$out/synth.log 2>&1; then \
	    echo "synth $$build: synthesis failed, see $$out/synth.log"; \
	    status=1; \
	    continue; \
	  fi; \
	  if grep -E '$(SYNTH_LOG_STOP)' $$out/synth.log > $$out/log_findings.txt; then \
	    echo "synth $$build: log findings"; \
	    cat $$out/log_findings.txt; \
	    status=1; \
	  fi; \
	  if ! awk '/^(worst|estimate)_slack_ps / { n++; bad += !($$2 ~ /^-?[0-9.]+$$/ && $$2 >= 0) } \
	      END { exit bad || n != 2 }' $$out/summary.txt; then \
	    echo "synth $$build: negative or missing setup slack"; \
	    status=1; \
	  fi; \
	  sed 's/^/  /' $$out/summary.txt; \
	done; \
	exit $$status

# Layout of every unit of both builds at both corners, equivalence of each routed netlist to its
# RTL, and the gate-level tests of each synthesized build. Runs outside CI. pnr/README.rst has more.
PNR_DIR := $(BUILD_DIR)/pnr
PNR_JOBS ?= 3
PNR_UNITS := cal_cfg_store cal_calendar cal_hash cal_tracker cal_budget cal_emitter cal_feedback

pnr:
	@PNR_DIR=$(PNR_DIR) PNR_REV=$(PNR_REV) BUILDS="$(BUILDS)" PNR_UNITS="$(PNR_UNITS)" PNR_JOBS=$(PNR_JOBS) \
	  PNR_SYNTH_RUN='$(PNR_SYNTH_RUN)' PNR_FLOW_RUN='$(PNR_FLOW_RUN)' \
	  PNR_EQUIV_RUN='$(PNR_EQUIV_RUN)' PNR_EQUIV_LIBS='$(PNR_EQUIV_LIBS)' \
	  SYNTH_LOG_STOP='$(SYNTH_LOG_STOP)' GATE_SIM_RUN='$(GATE_SIM_RUN)' \
	  ASAP7_CELL_MODELS='$(ASAP7_CELL_MODELS)' pnr/run.sh

# One-line RTL faults of dv/mutants/mutants.tsv, each run against its test on a copy of the tree.
# A unit's rows run here once that unit's own tests pass.
MUTANT_UNITS ?= store calendar hash tracker budget emitter feedback

mutants:
	OUT=$(BUILD_DIR)/mutants dv/mutants/run.sh $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD_DIR)

# Bounded proofs of admission and rollback, and the same properties in simulation with random
# stimulus. Depths and sizes are in dv/formal/README.rst.
formal:
	OUT=$(BUILD_DIR)/formal dv/formal/run_formal.sh
