# Tool commands of the flow, included by the top Makefile.

THREADS ?= 2

# SIMULATION
SIM_RUN = poppy sim --threads 1 --build-threads $(THREADS) --stop-after-errors 1
SIM_DEFINES = +define+LBO_SIM

# SYNTHESIS READ CHECK
ELAB_CHECK = gatesyn lint --rules chip --no-latches --check-all

# SYNTHESIS AND LAYOUT
SYNTH = gatesyn
PNR_EXE = /usr/local/bin/laypnr
EQUIV = eqcheck

# SYNTHESIS RUN
SYNTH_RUN = gatesyn tools/synth.tcl

# LAYOUT RUN
PNR_RUN = PNR_EXE=$(PNR_EXE) bash tools/pnr_unit.sh

# GATE-LEVEL CHECKS
GATES_RUN = THREADS=$(THREADS) bash tools/gates.sh
