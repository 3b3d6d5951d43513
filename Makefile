# Callington-PDCCH build and check targets
include tools/tools.mk

BUILDS := flagship reduced
BUILD_DIR := build
JOBS ?= $(shell nproc)

export SIM_RUN SIM_DEFINE SIM_RANDOM_START SIM_SEED JOBS

.PHONY: all ci lint elab test test-unit test-top coverage formal mutants synth pnr clean

all: ci

ci: lint elab test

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

clean:
	rm -rf $(BUILD_DIR)
