GDL_BUILD := build/gdl
GDL_SEED ?= 1
GDL_RTL := rtl/eul_pkg.sv rtl/eul_ram_1r1w.sv rtl/eul_gdl_pkg.sv rtl/eul_gdl_trig_pkg.sv \
  rtl/eul_gdl_tbl.sv rtl/eul_gdl_word.sv rtl/eul_gdl_pair.sv rtl/eul_gdl_eng.sv rtl/eul_gdl_algo.sv rtl/eul_gdl.sv

$(GDL_BUILD)/Vtb_gdl: $(GDL_RTL) rtl/eul_assert.svh rtl/eul_lint.vlt dv/gdl/tb_gdl.sv dv/gdl/gdl.mk
	@mkdir -p $(GDL_BUILD)
	verilator --binary --timing -j 4 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Irtl \
	  rtl/eul_lint.vlt $(GDL_RTL) dv/gdl/tb_gdl.sv --top-module tb_gdl \
	  -Mdir $(GDL_BUILD) -o Vtb_gdl > $(GDL_BUILD)/build.log 2>&1 \
	  || (cat $(GDL_BUILD)/build.log; exit 1)

.PHONY: test-gdl
test-gdl: $(GDL_BUILD)/Vtb_gdl
	$(GDL_BUILD)/Vtb_gdl +verilator+seed+$(GDL_SEED) +verilator+rand+reset+2
