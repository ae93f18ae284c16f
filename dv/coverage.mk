# line and branch coverage of eul_top over the regression list, outside CI

COVERAGE_DIR    := build/coverage
COVERAGE_BIN    := $(COVERAGE_DIR)/Vtb
COVERAGE_LIB    := $(COVERAGE_DIR)/obj/Vdut__ALL.a
COVERAGE_DATA   := $(COVERAGE_DIR)/dat
COVERAGE_MERGED := $(COVERAGE_DIR)/merged.dat
COVERAGE_INFO   := $(COVERAGE_DIR)/coverage.info
COVERAGE_TARGET := 90
COVERAGE_JOBS   ?= 4

.PHONY: coverage coverage-harness

coverage-harness: $(COVERAGE_BIN)

$(COVERAGE_LIB): rtl/eul.f $(HARNESS_RTL) $(wildcard rtl/*.svh) dv/tb.mk dv/coverage.mk
	@mkdir -p $(COVERAGE_DIR)
	verilator --cc --build -j $(COVERAGE_JOBS) --no-timing --assert \
	  --coverage-line --coverage-user \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module eul_top --prefix Vdut -Mdir $(COVERAGE_DIR)/obj -f rtl/eul.f

$(COVERAGE_BIN): $(COVERAGE_LIB) $(HARNESS_TB_SRC) dv/tb/dut_rtl.cpp $(HARNESS_HDR) $(HARNESS_MODEL_SRC)
	g++ $(HARNESS_CFLAGS) -DVM_COVERAGE=1 -I$(COVERAGE_DIR)/obj -I$(VERILATOR_ROOT_DIR)/include \
	  -I$(VERILATOR_ROOT_DIR)/include/vltstd -o $@ $(HARNESS_TB_SRC) dv/tb/dut_rtl.cpp $(HARNESS_MODEL_SRC) \
	  $(VERILATOR_ROOT_DIR)/include/verilated.cpp $(VERILATOR_ROOT_DIR)/include/verilated_threads.cpp \
	  $(VERILATOR_ROOT_DIR)/include/verilated_cov.cpp $(COVERAGE_LIB) -lpthread

coverage: $(COVERAGE_BIN)
	rm -rf $(COVERAGE_DATA) $(COVERAGE_DIR)/annotated
	python3 dv/tb/regress.py --binary $(COVERAGE_BIN) --no-build --no-units --jobs $(COVERAGE_JOBS)
	verilator_coverage --write $(COVERAGE_MERGED) $(COVERAGE_DATA)/*.dat
	verilator_coverage --write-info $(COVERAGE_INFO) $(COVERAGE_MERGED)
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_MERGED) \
	  | tee $(COVERAGE_DIR)/summary.txt
	python3 -c "$$COVERAGE_REPORT" $(COVERAGE_MERGED) $(COVERAGE_DIR)/summary.txt $(COVERAGE_DATA) \
	  dv/tests/cases/regression.txt rtl/eul.f $(COVERAGE_TARGET) | tee $(COVERAGE_DIR)/report.txt

# points left out of the figure: file | source line | arm | instance | reason
define COVERAGE_EXCLUDE
rtl/eul_csr.sv | function automatic logic [NumBankWords-1:0] mapped_words(); | * | * | constant function, run during elaboration for BankMapped and never at run time
rtl/eul_csr.sv | for (int w = 0; w < NumBankWords; w++) begin | * | * | constant function, run during elaboration for BankMapped and never at run time
rtl/eul_csr.sv | default: swap_state_q <= SwapIdle; | * | * | the four states fill the 2-bit encoding, so no value reaches the default arm
rtl/eul_cal_tbl.sv | default: acc_state_q <= AccIdle; | * | * | the four states fill the 2-bit encoding, so no value reaches the default arm
rtl/eul_gdl.sv | for (int k = 1; k < SumHold; k++) begin | * | * | SumHold is 1 with the package timing, so the loop body is empty
rtl/eul_gdl_eng.sv | if (i < NumEgSorted) begin | else | * | NumObjSlots equals NumEgSorted, so the bound always holds
rtl/eul_gdl_eng.sv | if (i < NumJetSorted) begin | else | * | NumObjSlots equals NumJetSorted, so the bound always holds
rtl/eul_daq.sv | err_lo_q <= (err_cnt_q != '0) ? err_head.err[NumCalLanes-1:0] : '0; | cond_else | * | a vector always finds its lane-error entry queued, as assertion VectorHasLaneErrors checks
rtl/eul_ram_1r1w.sv | if (we_i) begin | else | u_lane.u_buf | the lane buffer ties we_i high
rtl/eul_ram_1r1w.sv | if (re_i) begin | else | u_lane.u_buf | the lane buffer ties re_i high
endef
export COVERAGE_EXCLUDE

define COVERAGE_REPORT
import os, re, sys

merged, summary, data_dir, cases, filelist, target = sys.argv[1:7]
target = float(target)

def fail(message):
    sys.exit("coverage: " + message)

# one data file per test and seed
expected = set()
for line in open(cases):
    words = line.split("#", 1)[0].split()
    expected.update(words[0] + "." + seed + ".dat" for seed in words[1:])
found = set(name for name in os.listdir(data_dir) if name.endswith(".dat"))
if found != expected:
    fail("data files do not match the regression list, missing %s, extra %s"
         % (sorted(expected - found), sorted(found - expected)))

# coverage points
points = []
for number, line in enumerate(open(merged, encoding="latin-1"), 1):
    line = line.rstrip("\n")
    if line.startswith("# SystemC::Coverage"):
        continue
    match = re.fullmatch(r"C '(.*)' (\d+)", line)
    if not match:
        fail("%s:%d: unparsed line" % (merged, number))
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
    if fields.get("t") not in ("line", "branch", "user"):
        fail("%s:%d: unexpected point type %r" % (merged, number, fields.get("t")))
    fields["count"] = int(match.group(2))
    fields["excluded"] = ""
    points.append(fields)

# exclusions, each tied to one source line
for entry in os.environ["COVERAGE_EXCLUDE"].strip().splitlines():
    path, text, arm, instance, reason = [word.strip() for word in entry.split("|", 4)]
    lines = [n for n, source in enumerate(open(path), 1) if source.strip() == text]
    if len(lines) != 1:
        fail("exclusion in %s matches %d source lines: %s" % (path, len(lines), text))
    hits = [p for p in points if p["f"] == path and int(p["l"]) == lines[0]
            and arm in ("*", p["o"]) and (instance == "*" or p["h"].endswith(instance))]
    if not hits:
        fail("exclusion in %s:%d matches no point: %s" % (path, lines[0], text))
    for p in hits:
        p["excluded"] = reason

# assertion-only code: ifndef SYNTHESIS blocks and the assertion macros
macros = set(re.findall(r"^`define\s+(\w+)", open("rtl/eul_assert.svh").read(), re.M))
for path in sorted(set(p["f"] for p in points)):
    only = set()
    stack = []
    for n, source in enumerate(open(path), 1):
        words = source.split()
        directive = words[0] if words else ""
        if directive in ("`ifdef", "`ifndef"):
            stack.append(directive == "`ifndef" and words[1:2] == ["SYNTHESIS"])
        elif directive in ("`else", "`elsif") and stack:
            stack[-1] = False
        elif directive == "`endif" and stack:
            stack.pop()
        macro = re.match(r"`(\w+)", directive)
        if any(stack) or (macro and macro.group(1) in macros):
            only.add(n)
    for p in points:
        if p["f"] == path and int(p["l"]) in only and not p["excluded"]:
            p["excluded"] = "assertion-only code, absent from the netlist"

# units in file list order
units = [line.strip() for line in open(filelist)
         if line.strip().startswith("rtl/") and line.strip().endswith(".sv")]
units += sorted(set(p["f"] for p in points) - set(units))

def tally(selected, kind):
    chosen = [p for p in selected if p["t"] == kind]
    return sum(1 for p in chosen if p["count"]), len(chosen)

def percent(hit, total):
    return "%6.1f%%" % (100.0 * hit / total) if total else "      -"

# totals against the tool summary
for kind in ("line", "branch"):
    match = re.search(r"^\s*%s\s*:.*\(\s*(\d+)/\s*(\d+)\)" % kind, open(summary).read(), re.M)
    if not match:
        fail("no %s total in %s" % (kind, summary))
    if tally(points, kind) != (int(match.group(1)), int(match.group(2))):
        fail("%s points %d/%d differ from the summary %s/%s"
             % ((kind,) + tally(points, kind) + match.groups()))

print()
print("%-18s %15s %8s %15s %8s %9s" % ("unit", "lines", "", "branches", "", "excluded"))
counted = [p for p in points if not p["excluded"]]
shortfall = []
for path in units:
    mine = [p for p in counted if p["f"] == path]
    line_hit, line_total = tally(mine, "line")
    branch_hit, branch_total = tally(mine, "branch")
    excluded = sum(1 for p in points if p["f"] == path and p["excluded"])
    name = os.path.splitext(os.path.basename(path))[0]
    note = ""
    if not line_total and not branch_total:
        note = "no points"
    elif (line_total and line_hit < target / 100 * line_total) or \
            (branch_total and branch_hit < target / 100 * branch_total):
        note = "below target"
    print("%-18s %7d/%-7d %8s %7d/%-7d %8s %9d  %s" % (name, line_hit, line_total, percent(line_hit, line_total),
          branch_hit, branch_total, percent(branch_hit, branch_total), excluded, note))

line_hit, line_total = tally(counted, "line")
branch_hit, branch_total = tally(counted, "branch")
print("%-18s %7d/%-7d %8s %7d/%-7d %8s %9d" % ("total", line_hit, line_total, percent(line_hit, line_total),
      branch_hit, branch_total, percent(branch_hit, branch_total), len(points) - len(counted)))
print()

for kind, hit, total in (("line", line_hit, line_total), ("branch", branch_hit, branch_total)):
    figure = "%s coverage %.1f%%" % (kind, 100.0 * hit / total if total else 0.0)
    if total and hit >= target / 100 * total:
        print("%s meets the %g%% target" % (figure, target))
    else:
        print("%s is below target (%g%%), which does not fail the run yet" % (figure, target))
user_hit, user_total = tally(points, "user")
print("cover points %d of %d hit" % (user_hit, user_total) if user_total else "cover points: none in the design")

print()
for p in sorted(points, key=lambda p: (units.index(p["f"]), int(p["l"]))):
    if not p["count"]:
        print("%s %s:%s %s %s%s" % ("excluded" if p["excluded"] else "uncovered", p["f"], p["l"], p["o"], p["h"],
              " (" + p["excluded"] + ")" if p["excluded"] else ""))
endef
export COVERAGE_REPORT
