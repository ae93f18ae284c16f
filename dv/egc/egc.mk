EGC_BUILD := build/egc
EGC_RTL := rtl/eul_pkg.sv rtl/eul_egc_blk.sv rtl/eul_egc.sv
EGC_SEED ?= 1

$(EGC_BUILD)/Veul_egc: $(EGC_RTL) rtl/eul_assert.svh dv/egc/egc_tb.cpp dv/egc/egc.mk \
    dv/model/eul_model.h dv/model/eul_calc.cpp
	@mkdir -p $(EGC_BUILD)
	verilator --cc --exe --build -j 4 --assert --x-assign unique --x-initial unique -Wno-fatal -Irtl rtl/eul_lint.vlt \
	  --top-module eul_egc -Mdir $(EGC_BUILD) -o Veul_egc \
	  -CFLAGS "-O1 -std=c++17 -I$(abspath dv/model)" \
	  $(EGC_RTL) $(abspath dv/egc/egc_tb.cpp) $(abspath dv/model/eul_calc.cpp) \
	  > $(EGC_BUILD)/build.log 2>&1 || (cat $(EGC_BUILD)/build.log; exit 1)

.PHONY: test-egc
test-egc: $(EGC_BUILD)/Veul_egc
	$(EGC_BUILD)/Veul_egc +seed=$(EGC_SEED)
