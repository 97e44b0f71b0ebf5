# Tool commands of the flow, included by the top Makefile.

THREADS ?= 2

# SIMULATION
SIM_RUN = poppy sim --threads 1 --build-threads $(THREADS) --stop-after-errors 1
SIM_DEFINES = +define+LBO_SIM

# SYNTHESIS READ CHECK
# The RAM macros are read as black boxes, as synthesis takes them, because
# their simulation models drive x on an idle read port on purpose. Run in rtl/
# with the build's file list last.
ELAB_MACROS = $(RAM_MACROS)
ELAB_CHECK = gatesyn lint --rules chip --no-latches --check-all --top lbo_top \
  $(addprefix --blackbox ,$(ELAB_MACROS)) $(addprefix models/,$(addsuffix .sv,$(ELAB_MACROS))) -f

# SYNTHESIS AND LAYOUT
SYNTH = gatesyn
PNR_EXE = /usr/local/bin/laypnr
EQUIV = eqcheck

# SYNTHESIS RUN
SYNTH_RUN = MACROS='$(RAM_MACROS)' gatesyn tools/synth.tcl

# LAYOUT RUN
PNR_RUN = PNR_EXE=$(PNR_EXE) MACROS='$(RAM_MACROS)' bash tools/pnr_unit.sh

# GATE-LEVEL CHECKS
GATES_RUN = THREADS=$(THREADS) MACROS='$(RAM_MACROS)' bash tools/gates.sh
