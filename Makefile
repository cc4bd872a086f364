# xt build targets
include tools/tools.mk

PYTHON ?= python3
FILTER ?=
JOBS ?= $(shell nproc)

.PHONY: all lint test test-verilator test-alt elab clean

all: lint elab test

lint:
	verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/xt.f -f dv/macros/macros.f --top-module xt_top
	slang --quiet -f rtl/xt.f -f dv/macros/macros.f --top xt_top

test: test-verilator test-alt

test-verilator:
	$(PYTHON) dv/run_tests.py --sim verilator --jobs $(JOBS) --filter '$(FILTER)'

test-alt:
	$(PYTHON) dv/run_tests.py --sim alt --jobs $(JOBS) --filter '$(FILTER)'

elab:
	$(ELAB_CMD)

clean:
	rm -rf build
