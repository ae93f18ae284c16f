SRT_BUILD := build/srt
SRT_RTL := rtl/eul_pkg.sv rtl/eul_srt_row.sv rtl/eul_srt_merge.sv rtl/eul_srt_final.sv rtl/eul_srt.sv
SRT_CONFIGS := eg jet mu tau
SRT_JOBS ?= 4

# name, NumIn, NumOut, NumInRows, ItemW, KeyW, OutCycle
SRT_PARAMS_eg := eg 32 12 10 24 12 22
SRT_PARAMS_jet := jet 16 12 10 26 16 23
SRT_PARAMS_mu := mu 16 8 1 34 9 8
SRT_PARAMS_tau := tau 16 8 10 25 14 23

srt_word = $(word $(2),$(SRT_PARAMS_$(1)))

define SRT_BUILD_RULE
$(SRT_BUILD)/$(1)/Vsrt_$(1): $(SRT_RTL) rtl/eul_assert.svh dv/srt/srt_tb.cpp dv/srt/srt.mk
	@mkdir -p $(SRT_BUILD)
	verilator --cc --exe --build -j $(SRT_JOBS) --assert --x-assign unique --x-initial unique -Wno-fatal -Irtl rtl/eul_lint.vlt \
	  --top-module eul_srt --prefix Vsrt_$(1) -Mdir $(SRT_BUILD)/$(1) -o Vsrt_$(1) \
	  -GNumIn=$(call srt_word,$(1),2) -GNumOut=$(call srt_word,$(1),3) \
	  -GNumInRows=$(call srt_word,$(1),4) -GItemW=$(call srt_word,$(1),5) \
	  -GKeyW=$(call srt_word,$(1),6) -GOutCycle=$(call srt_word,$(1),7) \
	  -CFLAGS "-O1 -DSRT_HEADER='\"Vsrt_$(1).h\"' -DSRT_TOP=Vsrt_$(1) -DSRT_NAME='\"srt_$(1)\"' \
	    -DSRT_NUM_IN=$(call srt_word,$(1),2) -DSRT_NUM_OUT=$(call srt_word,$(1),3) \
	    -DSRT_NUM_ROWS=$(call srt_word,$(1),4) -DSRT_ITEM_W=$(call srt_word,$(1),5) \
	    -DSRT_KEY_W=$(call srt_word,$(1),6) -DSRT_OUT_CYCLE=$(call srt_word,$(1),7)" \
	  $(SRT_RTL) $(abspath dv/srt/srt_tb.cpp) > $(SRT_BUILD)/$(1).build.log 2>&1 \
	  || (cat $(SRT_BUILD)/$(1).build.log; exit 1)
endef

SRT_SEED ?= 1

$(foreach c,$(SRT_CONFIGS),$(eval $(call SRT_BUILD_RULE,$(c))))

.PHONY: test-srt
test-srt: $(foreach c,$(SRT_CONFIGS),$(SRT_BUILD)/$(c)/Vsrt_$(c))
	@status=0; for c in $(SRT_CONFIGS); do $(SRT_BUILD)/$$c/Vsrt_$$c +seed=$(SRT_SEED) || status=1; done; exit $$status
