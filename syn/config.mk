# OpenROAD flow configuration for one unit of the block, chosen with UNIT
UNIT ?= eul_daq
EUL_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export VERILOG_FILES = $(addprefix $(EUL_ROOT)/,$(filter-out +%,$(shell sed -e 's,//.*,,' $(EUL_ROOT)/rtl/eul.f)))
export VERILOG_INCLUDE_DIRS = $(EUL_ROOT)/rtl
export VERILOG_DEFINES = -DEUL_ASAP7
export SDC_FILE = $(EUL_ROOT)/syn/constraints.sdc

# a reduced size is set by top-level parameters, given as name and value pairs
PARAMS ?=
ifneq ($(strip $(PARAMS)),)
export VERILOG_TOP_PARAMS = $(PARAMS)
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export TMPDIR = /tmp

# RAM macros
EUL_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
	fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(EUL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(EUL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the platform adder map is not used
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 40

# eul_csr has 5,821 ports, more than the pin slots around a die at 40 percent
# utilization, so its die is made larger
ifeq ($(UNIT),eul_csr)
export CORE_UTILIZATION = 20
endif

# one condition engine of eul_gdl has 4,284 ports, run alone with a die of the
# same kind
ifeq ($(UNIT),eul_gdl_eng)
export CORE_UTILIZATION = 10
endif

# the condition table of eul_gdl (Width 2944) has 8,853 ports
ifeq ($(UNIT),eul_gdl_tbl)
export CORE_UTILIZATION = 15
endif

# the reduced runs of eul_lnk and eul_cal keep every port of the full unit,
# which needs a die perimeter of 691 um and 555 um
ifeq ($(UNIT),eul_lnk)
export CORE_UTILIZATION = 15
endif
ifeq ($(UNIT),eul_cal)
export CORE_UTILIZATION = 30
endif

# the same holds for the reduced runs of eul_sum, eul_muo and eul_gdl_pair,
# with 5,316, 3,588 and 4,039 pins and die perimeters of about 520 um,
# 350 um and 390 um
ifeq ($(UNIT),eul_sum)
export CORE_UTILIZATION = 20
endif
ifeq ($(UNIT),eul_muo)
export CORE_UTILIZATION = 30
endif
ifeq ($(UNIT),eul_gdl_pair)
export CORE_UTILIZATION = 30
endif

# The platform keeps every xp cell out, the hold buffers HB1xp67 to HB4xp67
# too, and the hold repair then runs out of buffers, so the xp families are
# named one by one without HB. DFFHQx4 stays out as in make synth. The
# platform sets this list after the design config is read, hence the override.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HAxp*_ASAP7* \
	INVxp*_ASAP7* MAJIxp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* \
	SDF* ICG* DFFHQx4*

# hold is repaired with a margin, because routed wires move the hold slack
# of paths that placement left at zero
export HOLD_SLACK_MARGIN ?= 15

export PLACE_DENSITY = 0.60
export NUM_CORES := $(shell nproc)
