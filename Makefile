# Callington-PDCCH build and check targets
include tools/tools.mk
include syn/asap7.mk

BUILDS := flagship reduced
# Tops checked by lint, elaboration and synthesis: both planner builds and the polar decoder
TOPS := $(BUILDS) polar_decoder
# Lint and elaboration also check the polar decoder at a second configuration, whose wrapper and
# file list sit in lint/ because it is no shipped build
CHECK_TOPS := $(TOPS) polar_decoder_l4
BUILD_DIR := build
JOBS ?= $(shell nproc)

export SIM_RUN SIM_DEFINE SIM_RANDOM_START SIM_SEED JOBS

.PHONY: all ci check-tools lint elab test test-unit test-top coverage formal mutants synth pnr clean \
  polar-sweep

all: ci

# Every step of CI at once, each in its own folder and log, with all their jobs sharing the JOBS
# job slots of one make. Steps are listed by their longest job, longest first. A failed step does
# not stop the others, and the closing table gives each step's result and closing line.
CI_DIR := $(BUILD_DIR)/ci
CI_STEPS := coverage formal test-top mutants test-unit lint elab

ci:
	@rm -rf $(CI_DIR) $(BUILD_DIR)/coverage
	@mkdir -p $(CI_DIR)
	@date +%s > $(CI_DIR)/start
	+@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix ci-,$(CI_STEPS)) || true
	@echo
	@printf '%-10s %-7s %7s  %s\n' Step Result Seconds "Closing line"
	@passed=0; failed=0; failed_steps=; \
	for step in $(CI_STEPS); do \
	  result=FAIL; seconds=-; \
	  [ -f $(CI_DIR)/$$step.status ] && read -r result seconds < $(CI_DIR)/$$step.status; \
	  closing=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CI_DIR)/$$step.log 2>/dev/null | tail -n 1); \
	  [ -n "$$closing" ] || result=FAIL; \
	  set -- $${closing:-0 passed, 0 failed}; \
	  passed=$$((passed + $$1)); failed=$$((failed + $$3)); \
	  if [ "$$result" != pass ]; then failed_steps="$$failed_steps $$step"; [ "$$3" -gt 0 ] || failed=$$((failed + 1)); fi; \
	  printf '%-10s %-7s %7s  %s\n' $$step $$result $$seconds "$${closing:-none, see $(CI_DIR)/$$step.log}"; \
	done; \
	for step in $$failed_steps; do \
	  echo; echo "Last lines of $(CI_DIR)/$$step.log:"; tail -n 15 $(CI_DIR)/$$step.log 2>/dev/null; \
	done; \
	echo; echo "Wall time $$(( $$(date +%s) - $$(cat $(CI_DIR)/start) )) s, logs in $(CI_DIR)"; \
	echo "$$passed passed, $$failed failed"; \
	[ -z "$$failed_steps" ]

# The coverage builds lead the longest chain of make ci (the budget bench's build, then its runs),
# and a parent make hands free job slots to whichever step asks first. So the other steps start
# only once every build has a slot (at most JOBS - 2 of them), coverage has ended, or two minutes
# have passed.
ci-coverage-builds:
	@for second in $$(seq 120); do \
	  builds=$$(grep -cs '^build ' $(BUILD_DIR)/coverage/jobs.txt); \
	  started=$$(ls $(BUILD_DIR)/coverage/build/*.started 2>/dev/null | wc -l); \
	  [ -n "$$builds" ] && [ $$((started + 2)) -ge $$(( builds < $(JOBS) ? builds + 2 : $(JOBS) )) ] && break; \
	  [ -f $(CI_DIR)/coverage.status ] && break; \
	  sleep 1; \
	done

$(addprefix ci-,$(filter-out coverage,$(CI_STEPS))): | ci-coverage-builds

# One step of make ci, with its output in its own log. The closing table reports a failure.
ci-%:
	+@began=$$(date +%s); \
	if $(MAKE) --no-print-directory $* > $(CI_DIR)/$*.log 2>&1; then result=pass; else result=FAIL; fi; \
	seconds=$$(( $$(date +%s) - began )); \
	echo "$$result $$seconds" > $(CI_DIR)/$*.status; \
	echo "$* $$result after $$seconds s"

# A missing tool fails the run instead of skipping a check
check-tools:
	@for tool in $(SIM) $(SYNTH) verilator verilator_coverage slang sby yosys yosys-abc yices-smt2 \
	    python3 timeout stdbuf xargs; do \
	  command -v $$tool >/dev/null 2>&1 || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Lint also elaborates the decoder builds of lint/cal_polar_refusals.sv, each of which must fail
# with the message on its "refuse" line
REFUSALS := lint/cal_polar_refusals.sv

lint:
	@passed=0; failed=0; \
	for build in $(CHECK_TOPS); do \
	  echo "lint $$build"; \
	  list=rtl/$$build.f; [ -f $$list ] || list=lint/$$build.f; \
	  if verilator --lint-only -Wall lint/verilator.vlt -f $$list --top-module cal_$$build \
	     && slang -q -f $$list --top cal_$$build; then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	mkdir -p $(BUILD_DIR)/lint; \
	sed -n 's/^\/\/ refuse \([a-z0-9_]*\): \(.*\)$$/\1 \2/p' $(REFUSALS) > $(BUILD_DIR)/lint/refusals.txt; \
	[ -s $(BUILD_DIR)/lint/refusals.txt ] || { echo "no refuse lines in $(REFUSALS)"; failed=$$((failed + 1)); }; \
	while read -r top message; do \
	  echo "refuse $$top"; \
	  if ! slang -q -f lint/polar_decoder_l4.f $(REFUSALS) --top $$top > $(BUILD_DIR)/lint/$$top.log 2>&1 \
	     && grep -qF "$$message" $(BUILD_DIR)/lint/$$top.log; then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); cat $(BUILD_DIR)/lint/$$top.log; fi; \
	done < $(BUILD_DIR)/lint/refusals.txt; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

elab:
	@passed=0; failed=0; \
	for build in $(CHECK_TOPS); do \
	  echo "elab $$build"; \
	  list=rtl/$$build.f; [ -f $$list ] || list=lint/$$build.f; \
	  if $(ELAB_RUN) --top cal_$$build -f $$list; then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The runners below start their jobs through a make of their own, which takes its job slots from
# a parent make when there is one (make ci) and JOBS of them otherwise
test: test-unit test-top

test-unit:
	+OUT=$(BUILD_DIR)/unit dv/run_tests.sh dv/unit_tests.list,dv/polar/unit_tests.list dv/known_failures.list

test-top:
	+OUT=$(BUILD_DIR)/test dv/run_tests.sh dv/tests.list,dv/polar/tests.list dv/known_failures.list

# RTL line and branch coverage and the test plans' cover points of the planner and of the polar
# decoder, each block with its own figure, measured under Verilator because the simulator counts no
# coverage. The long tests run shortened or in part, see dv/coverage/plusargs.list and skip.list.
# Every point of dv/coverage/cover_points.list must be hit.
coverage:
	+OUT=$(BUILD_DIR)/coverage dv/coverage/run.sh

# Synthesis of every top at the slow corner. A build fails on a tool error, on a log message of
# SYNTH_LOG_STOP or on negative setup slack, and the other builds still run.
SYNTH_DIR := $(BUILD_DIR)/synth

synth:
	@status=0; \
	for build in $(TOPS); do \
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
	  if ! awk '/^(worst|estimate|crossing)_slack_ps / { n++; bad += !($$2 ~ /^-?[0-9.]+$$/ && $$2 >= 0) } \
	      END { exit bad || n != 3 }' $$out/summary.txt; then \
	    echo "synth $$build: negative or missing setup slack"; \
	    status=1; \
	  fi; \
	  sed 's/^/  /' $$out/summary.txt; \
	done; \
	exit $$status

# Layout of each top whole, the polar decoder and both planner builds, at both corners, equivalence
# of each routed netlist to its RTL, and the gate-level tests of each synthesized top. Runs outside
# CI. pnr/README.rst has more.
PNR_DIR := $(BUILD_DIR)/pnr
PNR_JOBS ?= 3
PNR_BUILDS ?= polar_decoder $(BUILDS)
# Units to lay out alone in place of their whole top, such as cal_tracker or cal_polar_core
PNR_UNITS ?=
PNR_POLAR_UNITS ?=
# Synthesis parameters of a decoder unit in place of its defaults, as unit=Name=Value
PNR_PARAMETERS ?=
PNR_GATE ?= 1

pnr:
	@PNR_DIR=$(PNR_DIR) PNR_REV=$(PNR_REV) BUILDS="$(PNR_BUILDS)" PNR_UNITS="$(PNR_UNITS)" \
	  PNR_POLAR_UNITS="$(PNR_POLAR_UNITS)" PNR_PARAMETERS="$(PNR_PARAMETERS)" PNR_GATE=$(PNR_GATE) \
	  PNR_JOBS=$(PNR_JOBS) PNR_SYNTH_RUN='$(PNR_SYNTH_RUN)' PNR_FLOW_RUN='$(PNR_FLOW_RUN)' \
	  PNR_EQUIV_RUN='$(PNR_EQUIV_RUN)' PNR_EQUIV_LIBS='$(PNR_EQUIV_LIBS)' \
	  SYNTH_LOG_STOP='$(SYNTH_LOG_STOP)' GATE_SIM_RUN='$(GATE_SIM_RUN)' \
	  ASAP7_CELL_MODELS='$(ASAP7_CELL_MODELS)' pnr/run.sh

# One-line RTL faults of dv/mutants/mutants.tsv, each run against its test on a copy of the tree.
# A unit's rows run here once that unit's own tests pass.
MUTANT_UNITS ?= store calendar hash tracker budget emitter feedback polar/intake polar/search polar/output \
  polar/core

mutants:
	+OUT=$(BUILD_DIR)/mutants SIM_RUN='$(MUTANT_SIM_RUN)' dv/mutants/run.sh $(MUTANT_UNITS)

# Equivalence proofs of the mutants that no test can kill, outside CI because each takes several
# CPU minutes. make mutants counts the rows of dv/mutants/proofs.tsv as proved by this target.
.PHONY: mutant-proofs

mutant-proofs:
	+OUT=$(BUILD_DIR)/mutant_proofs MUTANT_PROOF_RUN='$(MUTANT_PROOF_RUN)' MUTANT_PROOF_LIBS='$(SYN_LIBS)' \
	  dv/mutants/run.sh --proofs

clean:
	rm -rf $(BUILD_DIR)

# Bounded proofs of the planner's admission and rollback and of the polar decoder's lazy copy,
# list, progress, order and buffer ownership, and the same properties in simulation with random
# stimulus. Depths and sizes are in dv/formal/README.rst.
formal:
	+OUT=$(BUILD_DIR)/formal dv/formal/run_formal.sh

# Fixed-point loss and early-stop sweep of the polar decoder's reference model, outside CI. The
# settings are fixed in doc/polar/test_plan.rst.
polar-sweep:
	+OUT=$(BUILD_DIR)/polar_sweep dv/polar/sweep/run_sweep.sh
