# SIMULATION
SIM := $(CURDIR)/tools/simulate.sh

# ELABORATION CHECK
# The macro models are read as trusted declarations and the macros stay black boxes.
CLOCK_GATE_MODULE ?=
SYNTH_LINT = gatesyn lint --top $(TOP) --rules chip --no-latches \
	$(addprefix --ours ,$(MACRO_MODELS)) \
	$(addprefix --blackbox ,$(MACROS) $(CLOCK_GATE_MODULE)) \
	-f

# SYNTHESIS
# Called as $(SYNTH) TOP OUTDIR "LIBERTY" "SOURCES" SDC. The standard cells come
# first in LIBERTY, because the first file sets the units.
SYNTH_THREADS ?= 4
SYNTH = SYNTH_THREADS=$(SYNTH_THREADS) PLATFORM_DIR=$(PLATFORM_DIR) tools/synth.sh

# TOOL CHECK
TEAM_TOOLS := poppy gatesyn eqcheck

# PLACE AND ROUTE
# The stock flow runs with the router in place of OpenROAD and takes the netlist
# of synthesis as it is.
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v laypnr)

# GATE LEVEL
# Writes the file list that takes the place of rtl/bfa.f in a run on a netlist
GATE_LIST = tools/gate_list.sh

# EQUIVALENCE
# Called as $(EQUIV) TOP NETLIST OUTDIR "LIBERTY" "SOURCES" "MACRO_MODELS" "CLOCKS" SDC
EQUIV = PLATFORM_DIR=$(PLATFORM_DIR) tools/equiv.sh
