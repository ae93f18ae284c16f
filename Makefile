SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

TOP ?= eul_top
UNIT ?= eul_daq
FILELIST := rtl/eul.f
WAIVERS := rtl/eul_lint.vlt
# layout tops of reduced units, read with their own file list
LAYOUT_TOPS := eul_lnk_layout
LAYOUT_FILELIST := syn/layout.f
LAYOUT_WAIVERS := syn/layout_lint.vlt
BUILD := build
SYN_DIR := $(BUILD)/syn
PNR_DIR := $(BUILD)/pnr
FLOP_LIMIT := 150000
CLOCK_PS := 2500

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
STA ?= sta
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3

RTL_FILES := $(filter-out +%,$(shell sed -e 's,//.*,,' $(FILELIST)))
FORMAT_FILES := $(wildcard rtl/*.sv rtl/*.svh) $(LAYOUT_TOPS:%=syn/%.sv)

# ASAP7 views, taken from the OpenROAD flow installation
PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
MACROS := fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
	fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
MACRO_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
SS_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib)
CELL_LIBS = $(addprefix $(SYN_DIR)/lib/,$(notdir $(SS_LIBS:.gz=)))

.DEFAULT_GOAL := all
.PHONY: all lint lint-verilator lint-slang lint-format elab synth synth-unit pnr pnr-report test

all: lint elab test

lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(FILELIST) --top-module $(TOP)
	for top in $(LAYOUT_TOPS); do \
	  $(VERILATOR) --lint-only -Wall $(WAIVERS) $(LAYOUT_WAIVERS) -f $(LAYOUT_FILELIST) --top-module $$top || exit 1; \
	done

lint-slang:
	$(SLANG) --quiet -Werror -f $(FILELIST) --top $(TOP)
	for top in $(LAYOUT_TOPS); do $(SLANG) --quiet -Werror -f $(LAYOUT_FILELIST) --top $$top || exit 1; done

lint-format:
	@status=0; for f in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$f >/dev/null 2>&1 || { echo "needs formatting: $$f"; status=1; }; \
	done; exit $$status

elab:
	@mkdir -p $(BUILD)/elab
	TOP=$(TOP) FILELIST=$(FILELIST) ELAB_DIR=$(BUILD)/elab $(YOSYS) -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# flop count, area and a timing run of the synthesized netlist, outside CI
synth: $(SYN_DIR)/libs.done
	TOP=$(TOP) FILELIST=$(FILELIST) SYN_DIR=$(SYN_DIR) MACRO_LIBS="$(MACRO_LIBS)" \
	  $(YOSYS) -q -l $(SYN_DIR)/synth.log -c syn/synth.tcl
	TOP=$(TOP) SYN_DIR=$(SYN_DIR) CLOCK_PS=$(CLOCK_PS) CELL_LIBS="$(CELL_LIBS)" MACRO_LIBS="$(MACRO_LIBS)" \
	  DFF_LIB=$(SYN_DIR)/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	  $(YOSYS) -q -l $(SYN_DIR)/map.log -c syn/map.tcl
	TOP=$(TOP) SYN_DIR=$(SYN_DIR) LIBS="$(CELL_LIBS) $(MACRO_LIBS)" \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $(SYN_DIR)/timing.txt
	$(PYTHON) syn/report.py --generic $(SYN_DIR)/stat.json --mapped $(SYN_DIR)/mapped.json \
	  --timing $(SYN_DIR)/timing_summary.txt --top $(TOP) --limit $(FLOP_LIMIT) $(CELL_LIBS) $(MACRO_LIBS) \
	  | tee $(SYN_DIR)/report.txt

$(SYN_DIR)/libs.done:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at OpenROAD-flow-scripts" >&2; exit 1; }
	@mkdir -p $(SYN_DIR)/lib
	for f in $(SS_LIBS); do zcat -f $$f > $(SYN_DIR)/lib/$$(basename $$f .gz) || exit 1; done
	touch $@

# one unit at a time through the OpenROAD flow, outside CI; RUN names the
# run folder and PARAMS gives top-level parameters for a reduced size
RUN ?= $(UNIT)
PARAMS ?=
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at OpenROAD-flow-scripts" >&2; exit 1; }
	@mkdir -p $(PNR_DIR)/$(RUN)
	printf 'unit %s\nparams %s\n' '$(UNIT)' '$(PARAMS)' > $(PNR_DIR)/$(RUN)/run.txt
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  EUL_ROOT=$(CURDIR) UNIT=$(UNIT) PARAMS='$(PARAMS)' WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(RUN)

# routed figures of every run folder, failing on a miss or a missing report
pnr-report:
	$(PYTHON) syn/pnr_report.py $(PNR_DIR)

# cells and flip-flops of one unit after synthesis with the scripts of make
# synth, whole or at the reduced size of PARAMS, outside CI; FLAT=1 reads
# the unit flat, as the OpenROAD flow does
FLAT ?=
UNIT_SYN_DIR = $(BUILD)/syn_unit/$(RUN)
UNIT_FILELIST = $(if $(wildcard syn/$(UNIT).sv),$(LAYOUT_FILELIST),$(FILELIST))
synth-unit: $(SYN_DIR)/libs.done
	@mkdir -p $(UNIT_SYN_DIR)
	params="$$($(PYTHON) syn/unit_cells.py params $(PARAMS))" || exit 1; \
	TOP=$(UNIT) FILELIST=$(UNIT_FILELIST) SYN_DIR=$(UNIT_SYN_DIR) MACRO_LIBS="$(MACRO_LIBS)" SYN_PARAMS="$$params" \
	  SYN_FLAT=$(FLAT) $(YOSYS) -q -l $(UNIT_SYN_DIR)/synth.log -c syn/synth.tcl
	TOP=$(UNIT) SYN_DIR=$(UNIT_SYN_DIR) CLOCK_PS=$(CLOCK_PS) CELL_LIBS="$(CELL_LIBS)" MACRO_LIBS="$(MACRO_LIBS)" \
	  DFF_LIB=$(SYN_DIR)/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	  $(YOSYS) -q -l $(UNIT_SYN_DIR)/map.log -c syn/map.tcl
	$(PYTHON) syn/unit_cells.py cells $(UNIT_SYN_DIR)/mapped.json | tee $(UNIT_SYN_DIR)/cells.txt

# tests: the runner comes from dv/tb.mk, unit testbenches from dv/<unit>/<unit>.mk
-include dv/tb.mk
-include dv/coverage.mk
-include $(wildcard dv/*/*.mk)

ifeq ($(wildcard dv/tb.mk),)
test:
	@echo "error: dv/tb.mk is missing, so no test runner is defined" >&2
	@exit 1
endif
