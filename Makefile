# xt build targets
include tools/tools.mk

PYTHON ?= python3
FILTER ?=
JOBS ?= $(shell nproc)
SIMS ?= verilator,alt
MUTANT_UNITS ?= fft,wipe,xmul,peak,verify,csr,ingress,mem,seq,codegen,fold,trk

.PHONY: all ci lint test elab mutants formal coverage loss sweep ranging synth synth-units clean

all: ci

ci: lint elab test coverage formal mutants

lint:
	@echo "lint: Verilator -Wall on xt_top"
	verilator --lint-only -Wall $(wildcard rtl/lint/*.vlt) -f rtl/xt.f -f dv/macros/macros.f --top-module xt_top
	@echo "lint: slang on xt_top"
	slang --quiet -f rtl/xt.f -f dv/macros/macros.f --top xt_top

elab:
	@echo "elab: synthesis read of xt_top (latches, loops, undriven and multiply driven nets)"
	$(ELAB_CMD)

# The Verilator pass carries coverage, so the coverage target only reads its data
test:
	$(PYTHON) dv/run_tests.py --sim $(SIMS) --coverage --jobs $(JOBS) --timeout 1800 --filter '$(FILTER)'

mutants:
	$(PYTHON) dv/mutants/run.py --units '$(MUTANT_UNITS)'

formal:
	$(PYTHON) dv/formal/run.py --jobs $(JOBS)

# Needs the data of make test with the same FILTER and fails without it
coverage:
	$(PYTHON) dv/coverage/report.py --strict --filter '$(FILTER)'

# Whole-design synthesis, setup at the slow corner and hold at the fast one, outside CI
synth:
	$(SYNTH_CMD)

# Unit synthesis at the slow corner, outside CI
SYNTH_UNITS = xt_fft xt_wipe xt_xmul xt_specwr xt_peak xt_verify xt_csr xt_ingress xt_mem \
	xt_codegen_gen xt_codegen_jump xt_fold xt_seq xt_trk

synth-units:
	for unit in $(SYNTH_UNITS); do tools/synth_unit.sh $$unit || exit 1; done

# Studies on the models, outside CI
loss:
	$(PYTHON) dv/model/loss_study.py loss --trials 1000 --low -19 --high -13 --step 0.5

sweep:
	$(PYTHON) dv/model/loss_study.py sweep --cases 200

ranging:
	$(PYTHON) dv/model/ranging_study.py --jobs $(JOBS)

clean:
	rm -rf build
