# Team tool commands, included by the Makefile
XT_ALT_SIM ?= tools/sim_alt.sh
export XT_ALT_SIM

MACRO_MODELS = dv/macros/fakeram7_2048x39.v dv/macros/fakeram7_256x32.v

ELAB_CMD = tools/elab.sh --top xt_top --rules chip --no-latches \
	$(addprefix --ours ,$(MACRO_MODELS)) -f rtl/xt.f

SYNTH_CMD = tools/synth_top.sh

PNR_CMD = tools/pnr_unit.sh

EQUIV_CMD = tools/eqcheck_unit.sh

GATES_CMD = tools/gate_sim.sh
