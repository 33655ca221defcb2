# tool commands used by the Makefile; the only place that names them

SIM_RUN       = poppy sim
SIM_SEED_OPT  = --seed
SIM_TOP_OPT   = --top
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module thb_top

SYNTH         = gatesyn
SYNTH_RUN     = $(SYNTH) tools/synth.tcl
SYNTH_LINT    = gatesyn lint --rules chip --no-latches --portable
SYNTH_LINT_OURS = --ours

EQUIV         = eqcheck
EQUIV_RTL     = bash tools/equiv_rtl.sh
PNR_EXE       = /usr/local/bin/laypnr

# a line of a simulation log that reports a failure while running, not while building
SIM_FAIL_PATTERN = ^(ERROR|FATAL):

# layout: the stock flow scripts run the router on the netlist of synthesis
PNR_FLOW      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_EXE)
EQUIV_RUN     = bash tools/equiv.sh
SIM_GATE_OPTS = -nospecify
