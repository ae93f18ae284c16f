LNK_BUILD := build/lnk
LNK_RTL := rtl/eul_pkg.sv rtl/eul_lnk_pkg.sv rtl/eul_lnk_time.sv rtl/eul_lnk_lane.sv rtl/eul_lnk.sv
LNK_SEED ?= 1

$(LNK_BUILD)/Veul_lnk: $(LNK_RTL) rtl/eul_assert.svh dv/lnk/lnk_tb.cpp dv/lnk/lnk_ref.cpp dv/lnk/lnk_ref.h dv/lnk/lnk.mk
	@mkdir -p $(LNK_BUILD)
	verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal -Irtl rtl/eul_lint.vlt \
	  --top-module eul_lnk -Mdir $(LNK_BUILD)/obj -o ../Veul_lnk \
	  -CFLAGS "-O0 -std=c++17 -I$(abspath dv/lnk)" \
	  $(LNK_RTL) $(abspath dv/lnk/lnk_tb.cpp) $(abspath dv/lnk/lnk_ref.cpp) \
	  > $(LNK_BUILD)/build.log 2>&1 || (cat $(LNK_BUILD)/build.log; exit 1)

.PHONY: test-lnk
test-lnk: $(LNK_BUILD)/Veul_lnk
	@$(LNK_BUILD)/Veul_lnk +seed=$(LNK_SEED) || (echo "FAIL lnk seed $(LNK_SEED): testbench exit code $$?"; exit 1)
