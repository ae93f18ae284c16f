# OpenROAD flow configuration for one unit of the block, chosen with UNIT
UNIT ?= eul_daq
EUL_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export VERILOG_FILES = $(addprefix $(EUL_ROOT)/,$(filter-out +%,$(shell sed -e 's,//.*,,' $(EUL_ROOT)/rtl/eul.f)))
# a layout top under syn/ is a unit of its own name
VERILOG_FILES += $(wildcard $(EUL_ROOT)/syn/$(UNIT).sv)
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
# The condition table of eul_gdl (eul_gdl_tbl, Width 2944) places 64
# register files and the reduced eul_cal 36. With 2 um halos the channels
# between them are 4 um wide, and global routing of the nets through them
# did not converge, so these units get wider halos.
HALO_eul_gdl_tbl = 6 6
HALO_eul_gdl = 6 6
HALO_eul_cal = 4 4
export MACRO_PLACE_HALO = $(or $(HALO_$(UNIT)),2 2)
# Rows end 2 um from a macro. In eul_cal and eul_gdl they end at the macro
# halo instead, so that no channel between macros holds a row. With 2 um,
# the 8 um channels of eul_cal kept 4 um row pieces that no M5 power strap
# crossed, and the power-grid check of the final report found them
# unconnected. In the 12 um channels of the 6 um halos the row pieces are
# 8 um wide, more than the 5.4 um strap pitch.
ROWS_AT_HALO = eul_cal eul_gdl
ROWS_HALO = $(if $(filter $(UNIT),$(ROWS_AT_HALO)),$(HALO_$(UNIT)),2 2)
export MACRO_ROWS_HALO_X = $(word 1,$(ROWS_HALO))
export MACRO_ROWS_HALO_Y = $(word 2,$(ROWS_HALO))
export GDS_ALLOW_EMPTY = fake.*

# The M1 and M2 rails of the power grid lie on top of each other, and the
# platform joins them with a V1 cut every 36 nm, about 95 cuts per um2 of
# core. Detailed routing keeps every fixed shape of the die in memory, so on
# the largest dies these cuts alone take most of the build machine's 24 GB
# (12.8 GB when the kernel stopped the route of the reduced eul_sum, 17.6 GB
# for the reduced eul_lnk, 21.9 GB for eul_trk). Those units join the rails
# every 432 nm (syn/pdn.tcl).
SPARSE_RAIL_UNITS = eul_gdl eul_gdl_tbl eul_lnk eul_lnk_layout eul_sum eul_csr eul_cal eul_spy eul_trk
RAIL_CUT_PITCH = 0.432
ifneq ($(filter $(UNIT),$(SPARSE_RAIL_UNITS)),)
export EUL_RAIL_CUT_PITCH = $(RAIL_CUT_PITCH)
export PDN_TCL = $(EUL_ROOT)/syn/pdn.tcl
endif

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the platform adder map is not used
export ADDER_MAP_FILE :=

# Units with many ports get a lower core utilization, because the pin slots
# around a die at 40 percent do not hold their pins. The reduced runs of
# eul_lnk, eul_cal, eul_sum, eul_muo and eul_gdl_pair keep every port of the
# full unit.
#   eul_csr       6,258 ports (6,044 pin slots at 18 percent after the
#                 review of the RTL made its logic smaller)
#   eul_gdl_eng   4,284 ports, one condition engine
#   eul_gdl_tbl   8,853 ports, the condition table (Width 2944)
#   eul_lnk       7,201 ports, a die perimeter of 691 um
#   eul_cal       5,786 ports, a die perimeter of 555 um
#   eul_sum       5,316 ports, about 520 um
#   eul_muo       3,588 ports, about 350 um
#   eul_gdl_pair  4,039 ports, about 390 um
# The layout top of eul_lnk brings out the 16 built lanes alone, 2,681
# ports, and its die of 428 um at 40 percent (4,396 pin slots) holds them
# at about 6 pins per um, against the 10 per um of the units above.
UTILIZATION_eul_csr = 16
UTILIZATION_eul_gdl_eng = 10
UTILIZATION_eul_gdl_tbl = 15
UTILIZATION_eul_lnk = 15
UTILIZATION_eul_cal = 30
UTILIZATION_eul_sum = 20
UTILIZATION_eul_muo = 30
UTILIZATION_eul_gdl_pair = 30
UTILIZATION_eul_lnk_layout = 40
# the reduced eul_gdl was given room for the 80 register files of its two
# tables (6.08 x 16.8 um each, with 6 um halos, about 41,600 um2); its flat
# netlist keeps 24 of them, those whose read data is used
UTILIZATION_eul_gdl = 20

# eul_spy places 42 tall register files with every pin on one long side, and
# the lane words, the played words and the read data of every tile leave
# through the channel beside the pins. Placed by the macro placer, the tiles
# left the channels too narrow for detailed routing even at 20 percent and
# 20 um across the pin sides, so its own floorplan gives every facing pair a
# 28 um channel that is open at both ends. The die holds two rows of 11
# slots 45.7 um apart with 12 um of margin, and a 27 um band between the
# rows.
DIE_AREA_eul_spy = 0 0 530.496 125.28
CORE_AREA_eul_spy = 2.16 2.16 528.336 123.12
FLOORPLAN_TCL_eul_spy = $(EUL_ROOT)/syn/eul_spy_floorplan.tcl

# The condition table at Width 2976 has 65 tiles. Placed by the macro
# placer at 15 percent, global routing did not converge, and at 12 percent
# the longer clock tree left hold at the write data beyond the repair. Its
# own floorplan keeps the die of the 15 percent run, which holds about 9,400
# pin slots for its 8,949 ports, and packs the tiles into a grid of facing
# pairs with a 16 um channel in front of every pair (152 pins per tile). The
# grid stands near the lower edge with the clock pin below its middle: with
# the grid spread over the die and the pin where the pin placer put it, the
# write data of the tiles missed hold by up to 146 ps at BC and 220 ps at WC
# after clock tree synthesis, and hold repair stopped at its buffer limit.
# The algorithm table (Width 728) is the same unit and keeps the utilization.
DIE_AREA_eul_gdl_tbl_cond = 0 0 229.824 228.96
CORE_AREA_eul_gdl_tbl_cond = 2.16 2.16 227.664 226.8
FLOORPLAN_TCL_eul_gdl_tbl_cond = $(EUL_ROOT)/syn/eul_gdl_tbl_floorplan.tcl
EUL_FLOORPLAN = $(UNIT)$(if $(and $(filter eul_gdl_tbl,$(UNIT)),$(filter 2976,$(PARAMS))),_cond)

# The clock pin of eul_spy is held to the middle of its long edge
# (syn/eul_spy_pins.tcl), and its clock tree gets a buffer every 40 um, which
# left 24 ps less hold to repair at the worst tile input in a trial of the
# clock tree on the same placement.
IO_CONSTRAINTS_eul_spy = $(EUL_ROOT)/syn/eul_spy_pins.tcl
CTS_BUF_DISTANCE_eul_spy = 40
ifneq ($(IO_CONSTRAINTS_$(UNIT)),)
export IO_CONSTRAINTS = $(IO_CONSTRAINTS_$(UNIT))
endif
ifneq ($(CTS_BUF_DISTANCE_$(UNIT)),)
export CTS_BUF_DISTANCE = $(CTS_BUF_DISTANCE_$(UNIT))
endif
ifneq ($(DIE_AREA_$(EUL_FLOORPLAN)),)
export DIE_AREA = $(DIE_AREA_$(EUL_FLOORPLAN))
export CORE_AREA = $(CORE_AREA_$(EUL_FLOORPLAN))
export MACRO_PLACEMENT_TCL = $(FLOORPLAN_TCL_$(EUL_FLOORPLAN))
else
export CORE_UTILIZATION := $(or $(UTILIZATION_$(UNIT)),40)
endif

# The reduced eul_lnk keeps the 12,521 ports of the full unit, the lane
# words and playback words of the spy buffer included, and 5,460 of them are
# the constant outputs of the lanes not built. Global routing did not
# converge in any of four pin settings (doc/timing.rst); these, two tracks
# apart on two layers each way, left the least overflow.
IO_LAYERS_H_eul_lnk = M4 M6
IO_LAYERS_V_eul_lnk = M5 M7
ifneq ($(IO_LAYERS_H_$(UNIT)),)
export IO_PLACER_H = $(IO_LAYERS_H_$(UNIT))
export IO_PLACER_V = $(IO_LAYERS_V_$(UNIT))
endif

# The platform keeps every xp cell out, the hold buffers HB1xp67 to HB4xp67
# too, and the hold repair then runs out of buffers, so the xp families are
# named one by one without HB. DFFHQx4 stays out as in make synth. The
# platform sets this list after the design config is read, hence the override.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HAxp*_ASAP7* \
	INVxp*_ASAP7* MAJIxp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* \
	SDF* ICG* DFFHQx4*

# hold is repaired with a margin, because routed wires move the hold slack
# of paths that placement left at zero. In the reduced eul_lnk the leaf
# clock buffers of the register files drive long wires, and its routed
# write-data paths lost 30 ps of hold slack against the global-route
# estimate, so it is repaired with 45 ps. The reduced eul_cal missed hold
# routed on the same kind of path into its table register files, and the
# condition table is made of such paths, so both take the same margin.
# The write data of the RAM macros of eul_daq missed hold at BC by 1.7 ps
# routed with the default margin. With 45 ps the repair reached its buffer
# limit at clock tree synthesis, so it takes 25 ps.
HOLD_MARGIN_eul_lnk = 45
HOLD_MARGIN_eul_lnk_layout = 45
HOLD_MARGIN_eul_cal = 45
HOLD_MARGIN_eul_gdl_tbl = 45
HOLD_MARGIN_eul_daq = 25
export HOLD_SLACK_MARGIN ?= $(or $(HOLD_MARGIN_$(UNIT)),15)

export PLACE_DENSITY = 0.60
# a run beside other builds can set fewer in the environment
export NUM_CORES ?= $(shell nproc)
