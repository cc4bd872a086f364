# xt build targets
include tools/tools.mk

PYTHON ?= python3
FILTER ?=
JOBS ?= $(shell nproc)
SIMS ?= verilator,alt
MUTANT_UNITS ?= fft,wipe,xmul,peak,verify,csr,ingress,mem,seq,codegen,fold,trk,excise
SWEEP_CASES ?= 200

# ci leaves out the regress-only tests and proofs, full runs everything
SUITE ?= ci

.PHONY: all ci regress lint test elab mutants formal coverage loss sweep ranging synth synth-units pnr equiv gates clean

all: ci

# The stages run side by side and share JOBS processor slots, the longest work first
ci:
	$(PYTHON) dv/ci.py --jobs $(JOBS) --suite ci

# Every test in both simulators, every proof and every mutant row, before a release
regress:
	$(PYTHON) dv/ci.py --jobs $(JOBS) --suite full

lint:
	@echo "lint: Verilator -Wall on xt_top"
	verilator --lint-only -Wall $(wildcard rtl/lint/*.vlt) -f rtl/xt.f -f dv/macros/macros.f --top-module xt_top
	@echo "lint: slang on xt_top"
	slang --quiet -f rtl/xt.f -f dv/macros/macros.f --top xt_top

elab:
	@echo "elab: synthesis read of xt_top (latches, loops, undriven and multiply driven nets, reads past an end)"
	$(ELAB_CMD)

# The Verilator pass carries coverage, so the coverage target only reads its data
test:
	$(PYTHON) dv/run_tests.py --sim $(SIMS) --suite $(SUITE) --coverage --jobs $(JOBS) --timeout 1800 \
	  --filter '$(FILTER)'

mutants:
	$(PYTHON) dv/mutants/run.py --units '$(MUTANT_UNITS)'

formal:
	$(PYTHON) dv/formal/run.py --suite $(SUITE) --jobs $(JOBS)

# Needs the data of make test with the same FILTER and SUITE and fails without it
coverage:
	$(PYTHON) dv/coverage/report.py --strict --suite $(SUITE) --filter '$(FILTER)'

# Whole-design synthesis, setup at the slow corner and hold at the fast one, outside CI
synth:
	$(SYNTH_CMD)

# Ports of the block that each unit carries
# The unit constraints (syn/unit.sdc, syn/layout/constraint.sdc) time these
# ports at the block's budgets of syn/xt.sdc and every other port at the
# budget between units. Every unit takes the block's reset.
BLOCK_PORTS_xt_ingress = s_axis_sample_*
BLOCK_PORTS_xt_csr = s_axil_* m_axis_meas_* irq
BLOCK_PORTS_xt_trk = time_strobe
BLOCK_PORTS_xt_trk_strobe = time_strobe
BLOCK_PORTS_xt_trk_top_logic = time_strobe
block_ports = rst_n $(BLOCK_PORTS_$(1))

# Unit synthesis at the slow corner, outside CI
SYNTH_UNITS = xt_fft xt_wipe xt_xmul xt_specwr xt_peak xt_verify xt_csr xt_ingress xt_mem \
	xt_codegen_gen xt_codegen_jump xt_fold xt_seq xt_trk xt_excise

synth-units:
	@failed=; \
	$(foreach unit,$(SYNTH_UNITS),BLOCK_PORTS='$(call block_ports,$(unit))' \
	  tools/synth_unit.sh $(unit) || failed="$$failed $(unit)"; ) \
	test -z "$$failed" || { echo "synth-units: failed or missed the clock:$$failed"; exit 1; }; \
	echo "synth-units: every unit meets the clock"

# Unit layouts and their report, outside CI
# The engine and the peak search are laid out at reduced sizes, set by module
# parameters, and the tracker by its modules at full size. A unit can name
# another top module (PNR_TOP_<unit>), such as the pass lane, and keep child
# modules as black boxes (PNR_BOXES_<unit>), as the tracker's own logic does.
# UNIT=<name> lays out one unit, PNR_BUILD moves the products.
TRK_UNITS = xt_trk_fifo xt_trk_ctx xt_trk_loop xt_trk_live xt_trk_handoff xt_trk_lane \
	xt_trk_lane_pass xt_trk_prop xt_trk_strobe xt_trk_top_logic
PNR_UNITS = xt_frame_mux xt_specwr xt_codegen_gen xt_ingress xt_wipe xt_codegen_jump \
	xt_xmul xt_fold xt_csr xt_mem xt_seq xt_verify xt_peak xt_excise $(TRK_UNITS) xt_fft
PNR_PARAMS_xt_fft = LOG2_MAX=8 FLOP_LINE_BITS=512
PNR_PARAMS_xt_peak = LOG2N_MAX=10 LOG2_BLOCKS=6
PNR_TOP_xt_trk_lane_pass = xt_trk_lane
PNR_PARAMS_xt_trk_lane_pass = LANE=1
PNR_TOP_xt_trk_top_logic = xt_trk
PNR_BOXES_xt_trk_top_logic = xt_trk_fifo xt_trk_ctx xt_trk_loop xt_trk_live xt_trk_handoff \
	xt_trk_lane xt_trk_prop xt_trk_strobe
PNR_BUILD ?= build/pnr
UNIT ?=

pnr:
ifneq ($(UNIT),)
	PARAMS='$(PNR_PARAMS_$(UNIT))' TOP='$(PNR_TOP_$(UNIT))' BOXES='$(PNR_BOXES_$(UNIT))' \
	  BLOCK_PORTS='$(call block_ports,$(UNIT))' PNR_BUILD=$(PNR_BUILD) $(PNR_CMD) $(UNIT)
	$(PYTHON) syn/layout/report.py --build $(PNR_BUILD) $(UNIT)
else
	@failed=; \
	$(foreach unit,$(PNR_UNITS),PARAMS='$(PNR_PARAMS_$(unit))' TOP='$(PNR_TOP_$(unit))' \
	  BOXES='$(PNR_BOXES_$(unit))' BLOCK_PORTS='$(call block_ports,$(unit))' \
	  PNR_BUILD=$(PNR_BUILD) $(PNR_CMD) $(unit) || failed="$$failed $(unit)"; ) \
	$(PYTHON) syn/layout/report.py --build $(PNR_BUILD) $(PNR_UNITS) && test -z "$$failed" || \
	  { echo "pnr: layout failed:$$failed"; exit 1; }
endif

# Equivalence of each routed unit to its RTL, outside CI
# It reads the products of make pnr under the same PNR_BUILD. UNIT=<name>
# proves one unit.
EQ_UNITS ?= $(PNR_UNITS)

equiv:
	@failed=; \
	$(foreach unit,$(or $(UNIT),$(EQ_UNITS)),TOP='$(PNR_TOP_$(unit))' PNR_BUILD=$(PNR_BUILD) \
	  $(EQUIV_CMD) $(unit) || failed="$$failed $(unit)"; ) \
	test -z "$$failed" || { echo "equiv: not proved:$$failed"; exit 1; }; \
	echo "equiv: every unit proved equivalent"

# Gate-level simulation of the synthesized whole design, outside CI
# It synthesizes into GATES_BUILD, then runs the tests of dv/gate/runs.txt.
GATES_BUILD ?= build/gates

gates:
	GATES_BUILD=$(GATES_BUILD) $(GATES_CMD)

# Studies on the models, outside CI
loss:
	$(PYTHON) dv/model/loss_study.py loss --trials 1000 --low -19 --high -13 --step 0.5
	$(PYTHON) dv/model/loss_study.py excision --trials 1000 --low -17 --high -9 --step 1
	$(PYTHON) dv/model/fold_study.py loss --trials 1000 --processes $(JOBS)

sweep:
	$(PYTHON) dv/model/loss_study.py sweep --cases $(SWEEP_CASES) --processes $(JOBS)

ranging:
	$(PYTHON) dv/model/ranging_study.py --jobs $(JOBS)

clean:
	rm -rf build
