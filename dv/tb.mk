# top-level testbench of eul_top and the regression runner

HARNESS_DIR     := build/harness
HARNESS_BIN     := $(HARNESS_DIR)/Vtb
HARNESS_SELF    := $(HARNESS_DIR)/Vtb_model
HARNESS_TB_SRC  := $(filter-out dv/tb/dut_model.cpp dv/tb/dut_rtl.cpp,$(wildcard dv/tb/*.cpp))
HARNESS_HDR     := $(wildcard dv/tb/*.h) include/eul_regs.h dv/model/eul_model.h
# the model's library sources, without any file that has its own main()
HARNESS_MODEL_SRC = $(shell grep -L -E '^int main' $(wildcard dv/model/*.cpp) /dev/null | grep -v /dev/null)
HARNESS_RTL     := $(shell sed -n 's,^\(rtl/[^ ]*\.sv\)$$,\1,p' rtl/eul.f 2>/dev/null)
HARNESS_CFLAGS  := -std=c++17 -O2 -I$(CURDIR)/dv/model -I$(CURDIR)/include -I$(CURDIR)/dv/tb
HARNESS_JOBS    ?= 4
REGRESS_JOBS    ?= 2

.PHONY: test harness harness-self tb-selfrun tb-corrupt

harness: $(HARNESS_BIN)

# the Verilated design is a library of its own, so a harness change relinks only
HARNESS_LIB := $(HARNESS_DIR)/obj/Vdut__ALL.a
VERILATOR_ROOT_DIR = $(shell verilator --getenv VERILATOR_ROOT)

$(HARNESS_LIB): rtl/eul.f $(HARNESS_RTL) $(wildcard rtl/*.svh) dv/tb.mk
	@mkdir -p $(HARNESS_DIR)
	verilator --cc --build -j $(HARNESS_JOBS) --no-timing --assert \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module eul_top --prefix Vdut -Mdir $(HARNESS_DIR)/obj -f rtl/eul.f

$(HARNESS_BIN): $(HARNESS_LIB) $(HARNESS_TB_SRC) dv/tb/dut_rtl.cpp $(HARNESS_HDR) $(HARNESS_MODEL_SRC)
	g++ $(HARNESS_CFLAGS) -I$(HARNESS_DIR)/obj -I$(VERILATOR_ROOT_DIR)/include \
	  -I$(VERILATOR_ROOT_DIR)/include/vltstd -o $@ $(HARNESS_TB_SRC) dv/tb/dut_rtl.cpp $(HARNESS_MODEL_SRC) \
	  $(VERILATOR_ROOT_DIR)/include/verilated.cpp $(VERILATOR_ROOT_DIR)/include/verilated_threads.cpp \
	  $(HARNESS_LIB) -lpthread

# the same harness around a second model instance, for work on the harness alone
harness-self: $(HARNESS_SELF)

$(HARNESS_SELF): $(HARNESS_TB_SRC) dv/tb/dut_model.cpp $(HARNESS_HDR) $(HARNESS_MODEL_SRC) dv/tb.mk
	@mkdir -p $(HARNESS_DIR)
	g++ $(HARNESS_CFLAGS) -o $@ $(HARNESS_TB_SRC) dv/tb/dut_model.cpp $(HARNESS_MODEL_SRC)

tb-selfrun: $(HARNESS_SELF)
	python3 dv/tb/regress.py --binary $(HARNESS_SELF) --no-build --no-units --jobs $(REGRESS_JOBS)

test:
	python3 dv/tb/regress.py --binary $(HARNESS_BIN) --jobs $(REGRESS_JOBS)

# every deliberately corrupted observation must make the smoke test fail
HARNESS_CORRUPT := algo accept xnum latency beat tlast prdata payload

tb-corrupt: $(HARNESS_BIN)
	@fail=0; for k in $(HARNESS_CORRUPT); do \
	  if $(HARNESS_BIN) +test=smoke +seed=1 +tb_corrupt=$$k > $(HARNESS_DIR)/corrupt_$$k.log 2>&1; then \
	    echo "FAIL corruption $$k was not detected"; fail=1; \
	  else echo "PASS corruption $$k detected: $$(grep -m1 MISMATCH $(HARNESS_DIR)/corrupt_$$k.log | sed 's/.*field=//')"; fi; \
	done; exit $$fail
