# gate-level checks, outside CI. Without GLS_UNIT they take the netlist that
# make synth wrote for the whole block. With GLS_UNIT one unit is synthesized
# on its own and takes the place of its instance in eul_top, the rest staying
# RTL. The harness sources come from dv/tb.mk.
GLS_UNITS := eul_lnk eul_cal eul_egc eul_jet eul_tau eul_sum eul_srt_eg eul_srt_jet eul_srt_mu eul_srt_tau \
	eul_trk eul_muo eul_bdt eul_gdl eul_tcs eul_daq eul_csr eul_spy
GLS_UNIT ?=
GLS_TEST ?= smoke
GLS_SEED ?= 1
GLS_JOBS ?= 2
GLS_RESET_CYCLES ?= 60
# address space of each step, in KB, so that a run past the budget stops
GLS_MEM_KB ?= 6000000
# The Icarus steps of the whole netlist have a limit of their own, because
# the compile of the whole netlist peaks near 15 GB. The default fits a 24 GB
# machine.
GLS_RESET_MEM_KB ?= 20000000
GLS_MACROS := $(addprefix dv/gls/,$(addsuffix .v,$(MACROS))) dv/gls/gls_ram.v dv/gls/gls_regfile.v
STDCELL_DIR = $(PLATFORM_DIR)/verilog/stdcell
STDCELL_MODELS = $(wildcard $(STDCELL_DIR)/*RVT*.v) $(STDCELL_DIR)/empty.v
# the generated C++ of a netlist is large, so it is compiled without optimization
GLS_OPT ?= -O0
# Verilator inlines a module of one instance, so a netlist whose modules are
# all unique would be verilated as one flat module; the modules that
# gls_unit.py lists as blocks are verilated one at a time instead. The
# top is verilated again each time, since after a failed run Verilator would
# take its inputs as unchanged and skip it; the blocks are skipped if unchanged.
GLS_CXX_OPT = OPT_FAST=$(GLS_OPT) OPT_SLOW=$(GLS_OPT) OPT_GLOBAL=$(GLS_OPT)
GLS_VERILATOR_OPTS = --cc --no-timing --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
GLS_VERILATOR_BASE = $(GLS_VERILATOR_OPTS) --build -j $(GLS_JOBS) $(addprefix -MAKEFLAGS ,$(GLS_CXX_OPT))
GLS_VERILATOR_FLAGS = $(GLS_VERILATOR_BASE) --hierarchical --prefix Vdut
GLS_MEASURE = prlimit --as=$(GLS_MEM_KB)000 /usr/bin/time -v -o
GLS_RESET_MEASURE = prlimit --as=$(GLS_RESET_MEM_KB)000 /usr/bin/time -v -o
GLS_LIB_DIR := $(BUILD)/gls_lib
# the netlist's name in the result line of the harness
GLS_DUT_KIND = gate$(if $(GLS_UNIT),:$(GLS_UNIT))

.PHONY: gls gls-reset gls-units gls-reset-units

# the harness objects that do not see the design are compiled once for all builds
GLS_HARNESS_COMMON = $(HARNESS_TB_SRC) $(HARNESS_MODEL_SRC) \
	$(VERILATOR_ROOT_DIR)/include/verilated.cpp $(VERILATOR_ROOT_DIR)/include/verilated_threads.cpp
GLS_HARNESS_OBJS = $(addprefix $(GLS_LIB_DIR)/harness/,$(notdir $(GLS_HARNESS_COMMON:.cpp=.o)))

define gls_harness_object
$(GLS_LIB_DIR)/harness/$(notdir $(1:.cpp=.o)): $(1) $(HARNESS_HDR)
	@mkdir -p $$(dir $$@)
	g++ $(HARNESS_CFLAGS) -I$(VERILATOR_ROOT_DIR)/include -I$(VERILATOR_ROOT_DIR)/include/vltstd -c -o $$@ $(1)
endef
$(foreach source,$(GLS_HARNESS_COMMON),$(eval $(call gls_harness_object,$(source))))


ifeq ($(GLS_UNIT),)

GLS_DIR := $(BUILD)/gls
GLS_NETLIST := $(GLS_DIR)/netlist.v
GLS_CELLS := $(GLS_DIR)/cells.v
GLS_BUILD := blocks

# cell models for Verilator come from the Liberty functions of the same cells
$(GLS_DIR)/cells.v: $(SYN_DIR)/libs.done
	@mkdir -p $(GLS_DIR)
	$(YOSYS) -q -l $(GLS_DIR)/cells.log \
	  -p "$(foreach l,$(CELL_LIBS),read_liberty -ignore_miss_func $(l);) write_verilog -noattr $@"

# the netlist of make synth with plain module names, one copy of each module
# text, its blocks, and a file for each module
$(GLS_NETLIST): $(SYN_DIR)/netlist.v dv/gls/gls_unit.py
	@mkdir -p $(GLS_DIR)
	rm -rf $(GLS_MODULES)
	$(PYTHON) dv/gls/gls_unit.py netlist --netlist $< --top $(TOP) --module $(TOP) --out $@ --vlt $(GLS_DIR)/hier.vlt \
	  --modules $(GLS_MODULES)

# the whole netlist in Verilator's own hierarchical build read all sources in
# every block run and did not finish, so its blocks are built one at a time
$(GLS_DIR)/obj/Vdut__ALL.a: $(GLS_DIR)/blocks.done
	rm -f $(GLS_DIR)/obj/Vdut__verFiles.dat
	$(GLS_MEASURE) $(GLS_DIR)/verilate.time verilator $(GLS_VERILATOR_BASE) --prefix Vdut --top-module $(TOP) \
	  -Mdir $(GLS_DIR)/obj $(GLS_FIND) $(GLS_MODULES)/$(TOP).v \
	  > $(GLS_DIR)/verilate.log 2>&1 || { tail -n 20 $(GLS_DIR)/verilate.log; exit 1; }

# reset from x in Icarus with the PDK cell models
gls-reset: $(GLS_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at OpenROAD-flow-scripts" >&2; exit 1; }
	$(GLS_RESET_MEASURE) $(GLS_DIR)/reset_build.time iverilog -g2012 -s tb_reset -o $(GLS_DIR)/reset.vvp \
	  dv/gls/tb_reset.sv $(GLS_NETLIST) $(STDCELL_MODELS) $(GLS_MACROS) \
	  2> $(GLS_DIR)/reset_build.log || { cat $(GLS_DIR)/reset_build.log; exit 1; }
	$(GLS_RESET_MEASURE) $(GLS_DIR)/reset_run.time vvp -n $(GLS_DIR)/reset.vvp > $(GLS_DIR)/reset.log 2>&1 || true
	@cat $(GLS_DIR)/reset.log
	@grep -q '^PASS gls-reset' $(GLS_DIR)/reset.log

else

ifeq ($(filter $(GLS_UNIT),$(GLS_UNITS)),)
$(error GLS_UNIT must be one of $(GLS_UNITS))
endif

# a unit's instance in eul_top, and the module with its parameters there
GLS_INST := u_$(patsubst eul_%,%,$(GLS_UNIT))
GLS_MODULE := $(if $(filter eul_srt_%,$(GLS_UNIT)),eul_srt,$(GLS_UNIT))
# Verilator's hierarchical build, or the block by block build of the whole netlist
GLS_BUILD ?= hierarchical
GLS_DIR := $(BUILD)/gls_$(GLS_UNIT)$(if $(filter blocks,$(GLS_BUILD)),_blocks)
GLS_SYN_DIR := $(BUILD)/syn_$(GLS_UNIT)
GLS_CELL_LIBS = $(addprefix $(GLS_LIB_DIR)/lib/,$(notdir $(SS_LIBS:.gz=)))
GLS_AST := $(BUILD)/gls_lib/ast.json
GLS_CELLS := $(GLS_LIB_DIR)/cells.v
GLS_GATE_MODULE := gl_$(GLS_INST)
GLS_RTL := $(filter-out rtl/eul_top.sv,$(HARNESS_RTL))

$(GLS_LIB_DIR)/libs.done:
	$(MAKE) --no-print-directory GLS_UNIT= SYN_DIR=$(GLS_LIB_DIR) $@

$(GLS_LIB_DIR)/cells.v: $(GLS_LIB_DIR)/libs.done
	$(YOSYS) -q -l $(GLS_LIB_DIR)/cells.log \
	  -p "$(foreach l,$(GLS_CELL_LIBS),read_liberty -ignore_miss_func $(l);) write_verilog -noattr $@"

$(GLS_AST): rtl/eul.f $(HARNESS_RTL) $(wildcard rtl/*.svh)
	@mkdir -p $(dir $@)
	$(SLANG) -q -f $(FILELIST) --top eul_top --ast-json $@.$$$$ && mv $@.$$$$ $@

# the unit on its own, through the same scripts as make synth
$(GLS_SYN_DIR)/netlist.v: $(GLS_AST) $(GLS_LIB_DIR)/libs.done $(HARNESS_RTL) syn/synth.tcl syn/map.tcl
	@mkdir -p $(GLS_SYN_DIR)
	export TMPDIR=/tmp; \
	params="$$($(PYTHON) dv/gls/gls_unit.py params --ast $(GLS_AST) --inst $(GLS_INST))" || exit 1; \
	TOP=$(GLS_MODULE) FILELIST=$(FILELIST) SYN_DIR=$(GLS_SYN_DIR) MACRO_LIBS="$(MACRO_LIBS)" SYN_PARAMS="$$params" \
	  $(GLS_MEASURE) $(GLS_SYN_DIR)/synth.time $(YOSYS) -q -l $(GLS_SYN_DIR)/synth.log -c syn/synth.tcl && \
	TOP=$(GLS_MODULE) SYN_DIR=$(GLS_SYN_DIR) CLOCK_PS=$(CLOCK_PS) CELL_LIBS="$(GLS_CELL_LIBS)" MACRO_LIBS="$(MACRO_LIBS)" \
	  DFF_LIB=$(GLS_LIB_DIR)/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	  $(GLS_MEASURE) $(GLS_SYN_DIR)/map.time $(YOSYS) -q -l $(GLS_SYN_DIR)/map.log -c syn/map.tcl

$(GLS_DIR)/netlist.v: $(GLS_SYN_DIR)/netlist.v dv/gls/gls_unit.py
	@mkdir -p $(GLS_DIR)
	rm -rf $(GLS_MODULES)
	$(PYTHON) dv/gls/gls_unit.py netlist --netlist $< --top $(GLS_MODULE) --module $(GLS_GATE_MODULE) --out $@ \
	  --vlt $(GLS_DIR)/hier.vlt --top-block --modules $(GLS_MODULES)

$(GLS_DIR)/eul_top.sv: rtl/eul_top.sv dv/gls/gls_unit.py
	@mkdir -p $(GLS_DIR)
	$(PYTHON) dv/gls/gls_unit.py top --top-src $< --inst $(GLS_INST) --module $(GLS_GATE_MODULE) --out $@

ifeq ($(GLS_BUILD),blocks)
$(GLS_DIR)/obj/Vdut__ALL.a: $(GLS_DIR)/blocks.done $(GLS_DIR)/eul_top.sv $(GLS_RTL)
	rm -f $(GLS_DIR)/obj/Vdut__verFiles.dat
	$(GLS_MEASURE) $(GLS_DIR)/verilate.time verilator $(GLS_VERILATOR_BASE) --prefix Vdut --top-module eul_top --assert \
	  -Mdir $(GLS_DIR)/obj +incdir+rtl $(GLS_RTL) $(GLS_DIR)/eul_top.sv $(GLS_FIND) \
	  > $(GLS_DIR)/verilate.log 2>&1 || { tail -n 20 $(GLS_DIR)/verilate.log; exit 1; }
else
$(GLS_DIR)/obj/Vdut__ALL.a: $(GLS_DIR)/netlist.v $(GLS_DIR)/eul_top.sv $(GLS_LIB_DIR)/cells.v $(GLS_MACROS) $(GLS_RTL)
	rm -f $(GLS_DIR)/obj/Vdut__verFiles.dat
	$(GLS_MEASURE) $(GLS_DIR)/verilate.time verilator $(GLS_VERILATOR_FLAGS) --top-module eul_top --assert -Mdir $(GLS_DIR)/obj \
	  +incdir+rtl $(GLS_DIR)/hier.vlt $(GLS_RTL) $(GLS_DIR)/eul_top.sv $(GLS_DIR)/netlist.v $(GLS_LIB_DIR)/cells.v $(GLS_MACROS) \
	  > $(GLS_DIR)/verilate.log 2>&1 || { tail -n 20 $(GLS_DIR)/verilate.log; exit 1; }
endif

# the unit's netlist alone in Icarus, from x, with the PDK cell models
$(GLS_DIR)/tb_reset.sv: $(GLS_AST) dv/gls/gls_unit.py
	@mkdir -p $(GLS_DIR)
	$(PYTHON) dv/gls/gls_unit.py reset-tb --ast $(GLS_AST) --inst $(GLS_INST) --unit $(GLS_UNIT) \
	  --module $(GLS_GATE_MODULE) --cycles $(GLS_RESET_CYCLES) --out $@

gls-reset: $(GLS_DIR)/netlist.v $(GLS_DIR)/tb_reset.sv
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at OpenROAD-flow-scripts" >&2; exit 1; }
	$(GLS_MEASURE) $(GLS_DIR)/reset_build.time iverilog -g2012 -s tb_reset_unit -o $(GLS_DIR)/reset.vvp \
	  $(GLS_DIR)/tb_reset.sv $(GLS_DIR)/netlist.v $(STDCELL_MODELS) $(GLS_MACROS) \
	  2> $(GLS_DIR)/reset_build.log || { cat $(GLS_DIR)/reset_build.log; exit 1; }
	$(GLS_MEASURE) $(GLS_DIR)/reset_run.time vvp -n $(GLS_DIR)/reset.vvp > $(GLS_DIR)/reset.log 2>&1 || true
	@grep -v '^ERROR' $(GLS_DIR)/reset.log; grep -m 5 '^ERROR' $(GLS_DIR)/reset.log || true
	@grep -q '^PASS gls-reset' $(GLS_DIR)/reset.log

endif

# the smoke test, or GLS_TEST, with the netlist in the harness
gls: $(GLS_DIR)/Vtb
	$(GLS_MEASURE) $(GLS_DIR)/run.time $(GLS_DIR)/Vtb +test=$(GLS_TEST) +seed=$(GLS_SEED) \
	  > $(GLS_DIR)/$(GLS_TEST).log 2>&1 || true
	@tail -n 3 $(GLS_DIR)/$(GLS_TEST).log
	@grep -q '^PASS' $(GLS_DIR)/$(GLS_TEST).log

$(GLS_DIR)/Vtb: $(GLS_DIR)/obj/Vdut__ALL.a dv/tb/dut_rtl.cpp $(HARNESS_HDR) $(GLS_HARNESS_OBJS)
	$(GLS_MEASURE) $(GLS_DIR)/link.time g++ $(HARNESS_CFLAGS) -DEUL_DUT_KIND='"$(GLS_DUT_KIND)"' -I$(GLS_DIR)/obj \
	  $(HARNESS_VLT_INC) -o $@ dv/tb/dut_rtl.cpp $(GLS_HARNESS_OBJS) \
	  $(GLS_DIR)/obj/Vdut__ALL.a $(GLS_BLOCK_LIBS) -lpthread

# block by block: each block, children first, is verilated as a library of its
# own and read by its parent through the wrapper Verilator writes for it. A
# run reads only the files of the modules it instantiates, since -y finds a
# module or a built block's wrapper by its name. The C++ compile is a step of
# its own so that Verilator has ended before it, and it calls make by name
# because make -n would run a recipe line that holds $(MAKE). A block that
# fails leaves its parents unbuilt and the others are built, so a rerun with a
# larger GLS_MEM_KB starts from the blocks that did not fit.
GLS_MODULES = $(GLS_DIR)/modules
GLS_FIND = -y $(GLS_DIR)/wrappers -y $(GLS_MODULES) +libext+.sv+.v -v $(GLS_CELLS) $(addprefix -v ,$(GLS_MACROS))
GLS_BLOCK_LIBS = $(if $(filter blocks,$(GLS_BUILD)), \
	-Xlinker --start-group $$(sed 's,.*,$(GLS_DIR)/blocks/&/lib&.a,' $(GLS_MODULES)/blocks.txt) -Xlinker --end-group)

$(GLS_DIR)/blocks.done: $(GLS_DIR)/netlist.v $(GLS_CELLS) $(GLS_MACROS)
	rm -rf $(GLS_DIR)/wrappers
	@mkdir -p $(GLS_DIR)/blocks $(GLS_DIR)/wrappers
	@failed=; for block in $$(cat $(GLS_MODULES)/blocks.txt); do \
	  dir=$(GLS_DIR)/blocks/$$block; \
	  if ! test -f $$dir/lib$$block.a || test -n "$$(find $^ -newer $$dir/lib$$block.a)"; then \
	    echo "verilate $$block"; \
	    rm -f $$dir/lib$$block.a; \
	    $(GLS_MEASURE) $$dir.time verilator $(GLS_VERILATOR_OPTS) --lib-create $$block \
	      --top-module $$block -Mdir $$dir $(GLS_FIND) $(GLS_MODULES)/blocks/$$block.v > $$dir.log 2>&1 && \
	    classes=$$(ls $$dir/*_classes.mk) && \
	    $(GLS_MEASURE) $$dir.compile.time make -C $$dir -f $$(basename $${classes%_classes.mk}).mk -j $(GLS_JOBS) \
	      $(GLS_CXX_OPT) lib$$block.a >> $$dir.log 2>&1 || \
	    { tail -n 5 $$dir.log; failed="$$failed $$block"; continue; }; \
	  fi; \
	  cp $$dir/$$block.sv $(GLS_DIR)/wrappers/; \
	done; \
	test -z "$$failed" || { echo "blocks not built:$$failed"; exit 1; }
	touch $@

# every unit in turn, one result line each with the peak memory of the
# largest step and the time of all steps
define gls_loop
	@status=0; for unit in $(GLS_UNITS); do \
	  mkdir -p $(BUILD)/gls_$$unit; \
	  if $(MAKE) --no-print-directory $(1) GLS_UNIT=$$unit > $(BUILD)/gls_$$unit/$(1).out 2>&1; then \
	    result=PASS; else result=FAIL; status=1; fi; \
	  echo "$$result $(1) $$unit $$($(PYTHON) dv/gls/gls_unit.py figures --step $(1) \
	    --syn-dir $(BUILD)/syn_$$unit --gls-dir $(BUILD)/gls_$$unit)"; \
	done; exit $$status
endef

gls-units:
	$(call gls_loop,gls)

gls-reset-units:
	$(call gls_loop,gls-reset)
