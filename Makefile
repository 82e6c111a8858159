TOP := bfa_top
DESIGN := rtl/bfa.f
WAIVERS := rtl/lint_waivers.vlt
MACROS := fakeregfile_64x64 fakeregfile_128x64
MACRO_MODELS := $(sort $(wildcard $(MACROS:%=dv/models/%.sv) $(MACROS:%=dv/models/%.v)))

include tools/tools.mk

VERILATOR ?= verilator
SLANG ?= slang
FORMAT ?= verible-verilog-format
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 600
# A coverage build of the top-level bench takes several minutes of compiler time on a loaded machine
BUILD_TIMEOUT ?= 1800

# SHIPPED BUILDS
BUILDS := full
full_TOP := $(TOP)
full_FILES := $(DESIGN)

# The small formal configuration joins lint once its top and file list exist
FORMAL_TOP ?=
FORMAL_FILES ?=
ifneq ($(FORMAL_TOP),)
BUILDS += formal
formal_TOP := $(FORMAL_TOP)
formal_FILES := $(FORMAL_FILES)
endif

# The layout wrappers hold reduced configurations and are linted as builds of their own.
# A build's own waiver file, with a reason for each waiver, is read after the design's.
BUILDS += layout_lock layout_lock_dual layout_link layout_issue layout_regs dual_die
dual_die_TOP := bfa_dual_die_top
dual_die_FILES := $(DESIGN) syn/bfa_dual_die_top.sv
layout_lock_TOP := bfa_layout_lock
layout_lock_FILES := $(DESIGN) syn/bfa_layout_lock.sv
layout_lock_dual_TOP := bfa_layout_lock_dual
layout_lock_dual_FILES := $(DESIGN) syn/bfa_layout_lock_dual.sv
layout_link_TOP := bfa_layout_link
layout_link_FILES := $(DESIGN) syn/bfa_layout_link.sv
layout_issue_TOP := bfa_layout_issue
layout_issue_FILES := $(DESIGN) syn/bfa_layout_issue.sv
layout_regs_TOP := bfa_layout_regs
layout_regs_FILES := $(DESIGN) syn/bfa_layout_regs.sv
layout_regs_WAIVERS := syn/bfa_layout_regs.vlt

# SYNTHESIS
# Units are read from the packages with every module file and layout wrapper as a
# library, so a unit builds before the file list names it.
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIBERTY_DIR := $(PLATFORM_DIR)/lib/NLDM
SLOW_LIBERTY := $(addprefix $(LIBERTY_DIR)/, \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(MACROS:%=%.lib))
SDC := syn/bfa.sdc
SYNTH_DIR := build/synth
RTL_PACKAGES := rtl/bfa_pkg.sv $(filter-out rtl/bfa_pkg.sv,$(sort $(wildcard rtl/*_pkg.sv)))
RTL_MODULES := $(filter-out %_pkg.sv,$(sort $(wildcard rtl/*.sv)))
LAYOUT_WRAPPERS := $(sort $(wildcard syn/*.sv))
UNIT ?=

SLANG_WAIVERS := $(wildcard rtl/lint_waivers.slang)
SV_FILES = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

export SIM VERILATOR JOBS TEST_TIMEOUT BUILD_TIMEOUT

.PHONY: lint $(BUILDS:%=lint-%) test elab coverage synth synth-dual synth-unit pnr pnr-unit $(LAYOUTS:%=pnr-%) equiv gates model formal mutants format format-check check-tools clean

lint: $(BUILDS:%=lint-%)

$(BUILDS:%=lint-%): lint-%:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) $($*_WAIVERS) --top-module $($*_TOP) -f $($*_FILES) $(MACRO_MODELS)
	$(SLANG) -q -Werror --top $($*_TOP) $(SLANG_WAIVERS:%=-f %) -f $($*_FILES) $(MACRO_MODELS:%=-v %)

test:
	dv/run_tests.sh

elab:
	$(SYNTH_LINT) $(DESIGN)

# COVERAGE
# Reads the data that the Verilator runs of make test leave in build/test, so make
# test must run first. A missing or failed run fails the target.
COVERAGE_LEAST := 90
COVER_GROUPS := access_cg operation_cg atomic_cg compare_cg snoop_cg memory_race_cg design_review_cg \
	command_cg error_cg handoff_cg race_cg cv_race_cg sync_review_cg w_offer_cg \
	forward_cg link_state_cg link_event_cg peer_race_cg

coverage:
	python3 dv/coverage/check.py --registry dv/tests.txt --runs build/test \
		--exclusions dv/coverage/exclusions.txt --out build/coverage --design $(DESIGN) \
		--groups "$(COVER_GROUPS)" \
		--lines $(COVERAGE_LEAST) --branches $(COVERAGE_LEAST)

synth:
	$(SYNTH) $(TOP) $(SYNTH_DIR)/$(TOP) "$(SLOW_LIBERTY)" "$(DESIGN)" $(SDC)

# The dual-die configuration, with the link live, behind a wrapper of its own
DUAL_TOP := bfa_dual_die_top

synth-dual:
	$(SYNTH) $(DUAL_TOP) $(SYNTH_DIR)/$(DUAL_TOP) "$(SLOW_LIBERTY)" \
		"$(RTL_PACKAGES) syn/bfa_dual_die_top.sv $(addprefix -v ,$(RTL_MODULES))" $(SDC)

synth-unit:
	$(if $(UNIT),,$(error UNIT names the module to synthesize))
	$(SYNTH) $(UNIT) $(SYNTH_DIR)/$(UNIT) "$(SLOW_LIBERTY)" \
		"$(RTL_PACKAGES) $(addprefix -v ,$(RTL_MODULES) $(LAYOUT_WRAPPERS))" $(SDC)

# LAYOUT
# Each line of the layout list names a layout, its top and any wrapper sources
# that set a reduced configuration. A layout is synthesized on its own, taken
# through the flow into build/pnr/NAME and then checked from the flow's reports.
# The layouts run one after another on PNR_CORES cores, and make -k pnr goes on
# past a layout that fails.
LAYOUT_LIST := syn/layouts.txt
LAYOUTS := $(shell awk '!/^\#/ && NF { print $$1 }' $(LAYOUT_LIST))
PNR_DIR := build/pnr
PNR_CORES ?= 3
layout_line = $(shell awk '$$1 == "$(1)"' $(LAYOUT_LIST))
layout_top = $(word 2,$(call layout_line,$(1)))
layout_sources = $(wordlist 3,$(words $(call layout_line,$(1))),$(call layout_line,$(1)))

.PHONY: $(LAYOUTS:%=pnr-%)

pnr: $(LAYOUTS:%=pnr-%)

$(LAYOUTS:%=pnr-%): SYNTH_THREADS = $(PNR_CORES)

pnr-unit:
	$(if $(LAYOUT),,$(error LAYOUT names a line of $(LAYOUT_LIST)))
	$(MAKE) pnr-$(LAYOUT)

$(LAYOUTS:%=pnr-%): pnr-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@date +%s > $(PNR_DIR)/$*/start.txt
	$(SYNTH) $(call layout_top,$*) $(PNR_DIR)/$*/synth "$(SLOW_LIBERTY)" \
		"$(RTL_PACKAGES) $(call layout_sources,$*) $(addprefix -v ,$(RTL_MODULES))" $(SDC)
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* \
		DESIGN_NAME=$(call layout_top,$*) DESIGN_NICKNAME=$* NUM_CORES=$(PNR_CORES) \
		SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/$*/synth/$(call layout_top,$*).v \
		finish > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/flow.log; exit 1; }
	@date +%s > $(PNR_DIR)/$*/end.txt
	python3 syn/check_layout.py $(PNR_DIR)/$* $*

# EQUIVALENCE
# The routed netlist of every layout is proved equal to its RTL at the layout's
# own configuration, with the register files compared at their pins. A missing
# netlist, a difference or no answer within EQUIV_WALL seconds and EQUIV_MEMORY
# GB fails.
EQUIV_DIR := build/equiv
EQUIV_WALL ?= 1800
EQUIV_MEMORY ?= 8
EQUIV_THREADS ?= 2
CLOCKS := clk_i
routed_netlist = $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v

.PHONY: equiv $(LAYOUTS:%=equiv-%)

equiv: $(LAYOUTS:%=equiv-%)
	$(if $(LAYOUTS),,$(error $(LAYOUT_LIST) lists no layout))

$(LAYOUTS:%=equiv-%): equiv-%:
	@start=$$(date +%s); \
	EQUIV_WALL=$(EQUIV_WALL) EQUIV_MEMORY=$(EQUIV_MEMORY) EQUIV_THREADS=$(EQUIV_THREADS) \
	SYNTH_THREADS=$(EQUIV_THREADS) \
	$(EQUIV) $(call layout_top,$*) $(call routed_netlist,$*) $(EQUIV_DIR)/$* "$(SLOW_LIBERTY)" \
		"$(RTL_PACKAGES) $(call layout_sources,$*) $(addprefix -v ,$(RTL_MODULES))" \
		"$(MACRO_MODELS)" "$(CLOCKS)" $(SDC); \
	status=$$?; \
	echo "$*: $$(($$(date +%s) - start)) s"; \
	exit $$status

# GATE LEVEL
# The netlists of make synth and make synth-dual stand in for rtl/ in benches that
# read only the ports: a short test with the scoreboard on, and the check that every
# control output is known after a reset from unknown registers. The dual-die test
# builds two instances of its netlist.
GATE_NETLIST ?= $(SYNTH_DIR)/$(TOP)/$(TOP).v
DUAL_GATE_NETLIST ?= $(SYNTH_DIR)/$(DUAL_TOP)/$(DUAL_TOP).v
GATE_DIR := build/gate
DUAL_GATE_DIR := $(GATE_DIR)/dual
GATE_TESTS := gate_smoke_ports reset_x
DUAL_GATE_TESTS := dual_smoke_ports reset_x_dual
CELL_MODELS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) \
	$(wildcard $(PLATFORM_DIR)/verilog/stdcell/empty.v)

# Called as $(call gate_run,NETLIST,FOLDER,TESTS,SOURCES,SYNTH_TARGET,BENCH_FILES).
# A netlist older than any of its sources fails, so a result never stands for older
# RTL. The bench files join the netlist's file list.
define gate_run
( $(GATE_LIST) $(2)/rtl $(1) "$(RTL_PACKAGES)" "$(CELL_MODELS)" || exit 1; \
  for file in $(6); do realpath $$file >> $(2)/rtl/bfa.f; done; \
  newer=$$(find $(4) -name '*.sv' -newer $(1) | head -n 1); \
  [ -z "$$newer" ] || { echo "$(1) is older than $$newer; run make $(5)" >&2; exit 1; }; \
  status=0; \
  for test in $(3); do \
    start=$$(date +%s); \
    dv/run_test.sh -r $(2)/rtl -o $(CURDIR)/$(2)/$$test sim $$test || status=1; \
    echo "$$test: $$(cat $(2)/$$test/result) in $$(($$(date +%s) - start)) s"; \
  done; \
  exit $$status )
endef

# The dual-die netlist takes the RTL top's name and parameter in its benches
gates:
	@status=0; \
	$(call gate_run,$(GATE_NETLIST),$(GATE_DIR),$(GATE_TESTS),rtl,synth,) || status=1; \
	$(call gate_run,$(DUAL_GATE_NETLIST),$(DUAL_GATE_DIR),$(DUAL_GATE_TESTS),rtl syn/bfa_dual_die_top.sv,synth-dual,dv/gate/bfa_top_dual_netlist.sv) || status=1; \
	exit $$status

model:
	$(MAKE) -C model

# Proof runs in parallel, each a single solver process
FORMAL_JOBS ?= 2

formal:
	$(MAKE) -C formal -j$(FORMAL_JOBS)

mutants:
	dv/mutants/run.sh

format:
	$(if $(SV_FILES),$(FORMAT) --inplace $(SV_FILES))

format-check:
	$(if $(SV_FILES),$(FORMAT) --inplace --verify $(SV_FILES))

check-tools:
	@for tool in $(VERILATOR) verilator_coverage $(SLANG) $(FORMAT) $(TEAM_TOOLS) sby eqy yosys g++ python3 perl timeout xargs flock; do \
		command -v $$tool > /dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done

clean:
	rm -rf build/test build/coverage build/mutants obj_dir logs
