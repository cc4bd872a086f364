# Team tool commands, included by the Makefile
XT_ALT_SIM ?= tools/sim_alt.sh
export XT_ALT_SIM

ELAB_CMD = gatesyn lint --top xt_top --rules chip --no-latches -f rtl/xt.f
