TCS_BUILD := build/tcs
TCS_SEEDS ?= 1 2 3 4
TCS_RTL := rtl/eul_pkg.sv rtl/eul_ram_1r1w.sv rtl/eul_tcs_rate.sv

$(TCS_BUILD)/Vtb_tcs_rate: $(TCS_RTL) rtl/eul_assert.svh rtl/eul_lint.vlt dv/tcs/tb_tcs_rate.sv dv/tcs/tcs.mk
	@mkdir -p $(TCS_BUILD)
	verilator --binary --timing -j 2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Irtl \
	  rtl/eul_lint.vlt $(TCS_RTL) dv/tcs/tb_tcs_rate.sv --top-module tb_tcs_rate \
	  -Mdir $(TCS_BUILD) -o Vtb_tcs_rate > $(TCS_BUILD)/build.log 2>&1 \
	  || (cat $(TCS_BUILD)/build.log; exit 1)

.PHONY: test-tcs
test-tcs: $(TCS_BUILD)/Vtb_tcs_rate
	@for s in $(TCS_SEEDS); do \
	  echo "seed $$s"; \
	  $(TCS_BUILD)/Vtb_tcs_rate +verilator+seed+$$s +verilator+rand+reset+2 || exit 1; \
	done
