# xt build targets
include tools/tools.mk

PYTHON ?= python3
FILTER ?=
JOBS ?= $(shell nproc)
SIMS ?= verilator,alt

.PHONY: all ci lint test elab clean

all: ci

ci: lint elab test

lint:
	@echo "lint: Verilator -Wall on xt_top"
	verilator --lint-only -Wall $(wildcard rtl/lint/*.vlt) -f rtl/xt.f -f dv/macros/macros.f --top-module xt_top
	@echo "lint: slang on xt_top"
	slang --quiet -f rtl/xt.f -f dv/macros/macros.f --top xt_top

elab:
	@echo "elab: synthesis read of xt_top (latches, loops, undriven and multiply driven nets)"
	$(ELAB_CMD)

test:
	$(PYTHON) dv/run_tests.py --sim $(SIMS) --jobs $(JOBS) --filter '$(FILTER)'

clean:
	rm -rf build
