export PLATFORM = asap7

# The whole block, or one unit for the runs unit by unit
export DESIGN_NAME ?= bfa_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

project_dir := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# NETLIST AND CONSTRAINTS
# Synthesis runs ahead of the flow and leaves one netlist for each top.
export SYNTH_NETLIST_FILES ?= $(project_dir)/build/synth/$(DESIGN_NAME)/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(project_dir)/syn/bfa.sdc

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# The register files have one Liberty view, which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60

# PINS
# Units have thousands of ports, so pins go on two layers in each direction and
# one track apart to fit the edge of a die sized for the cells.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# REPORTS
export POST_FINAL_REPORT_TCL = $(project_dir)/syn/final_report.tcl
