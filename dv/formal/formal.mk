# proofs of dv/formal, one PASS or FAIL line each

FORMAL_DIR    := build/formal
# the longest proofs start first
FORMAL_LONG   := swap_cal_copy csr_copy daq_order_cover daq_order swap_gdl_copy rate_wrap
FORMAL_PROOFS := $(FORMAL_LONG) $(filter-out $(FORMAL_LONG),$(sort $(basename $(notdir $(wildcard dv/formal/*.sby)))))
FORMAL_TOOLS  := sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla
SBY           ?= sby
FORMAL_JOBS   ?= 2

.PHONY: formal formal-all formal-tools $(addprefix formal-,$(FORMAL_PROOFS))

formal-tools:
	@status=0; for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "FAIL formal: $$tool is not on PATH"; status=1; }; \
	done; exit $$status

# a proof target never fails by itself, so that every proof runs and reports
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%: formal-tools
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); \
	$(SBY) -f -d $(FORMAL_DIR)/$* dv/formal/$*.sby > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' $(FORMAL_DIR)/$*.log; then \
	  echo "PASS $* ($$(grep -m1 -E '^mode ' dv/formal/$*.sby | cut -d' ' -f2), $${secs} s)" > $(FORMAL_DIR)/$*.result; \
	else \
	  echo "FAIL $* (sby rc=$$rc, $${secs} s, see $(FORMAL_DIR)/$*.log)" > $(FORMAL_DIR)/$*.result; \
	fi; cat $(FORMAL_DIR)/$*.result

# each proof runs on one core, so the proofs run side by side
formal:
	@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) formal-all

formal-all: $(addprefix formal-,$(FORMAL_PROOFS))
	@n=$$(cat $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS))) | grep -c '^PASS'); \
	echo "formal: $$n of $(words $(FORMAL_PROOFS)) proofs passed"; \
	test $$n -eq $(words $(FORMAL_PROOFS))
