#!/usr/bin/env python3
"""Routed figures of every run folder under build/pnr."""

import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

MEASURE_TCL = r"""
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set count 0
set std_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "CORE_SPACER" } {
    continue
  }
  incr count
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    set macro_area [expr { $macro_area + $area }]
  } else {
    set std_area [expr { $std_area + $area }]
  }
}

# a signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [lsearch {SIGNAL CLOCK RESET} [$net getSigType]] < 0 } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}

puts "pnr_report instances $count"
puts "pnr_report std_area [format %.1f $std_area]"
puts "pnr_report macro_area [format %.1f $macro_area]"
puts "pnr_report setup_wc [format %.2f [sta::worst_slack -corner WC -max]]"
puts "pnr_report hold_bc [format %.2f [sta::worst_slack -corner BC -min]]"
puts "pnr_report hold_wc [format %.2f [sta::worst_slack -corner WC -min]]"
puts "pnr_report unrouted $unrouted"
"""

FIGURES = ("instances", "std_area", "macro_area", "setup_wc", "hold_bc",
           "hold_wc", "unrouted")


class Missing(Exception):
    pass


def run_info(folder):
    path = os.path.join(folder, "run.txt")
    if not os.path.exists(path):
        raise Missing(f"{path} is missing")
    info = {}
    with open(path) as handle:
        for line in handle:
            key, _, value = line.rstrip("\n").partition(" ")
            info[key] = value.strip()
    if not info.get("unit"):
        raise Missing(f"{path} names no unit")
    return info


def router_drc(folder, unit):
    path = os.path.join(folder, "logs", "asap7", unit, "base", "5_2_route.log")
    if not os.path.exists(path):
        raise Missing(f"{path} is missing")
    with open(path) as handle:
        counts = re.findall(r"Number of violations = (\d+)\.", handle.read())
    if not counts:
        raise Missing(f"{path} gives no violation count")
    return int(counts[-1])


def measure(folder, unit, flow_home):
    results = os.path.join(folder, "results", "asap7", unit, "base")
    for name in ("6_final.odb", "6_final.sdc", "6_final.spef"):
        if not os.path.exists(os.path.join(results, name)):
            raise Missing(f"{os.path.join(results, name)} is missing")
    with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False) as script:
        script.write(MEASURE_TCL)
    try:
        command = ["make", "-C", flow_home, "--no-print-directory",
                   f"DESIGN_CONFIG={ROOT}/syn/config.mk", f"EUL_ROOT={ROOT}",
                   f"UNIT={unit}", f"WORK_HOME={folder}", "run",
                   f"RUN_SCRIPT={script.name}", "RUN_LOG_NAME_STEM=pnr_report"]
        done = subprocess.run(command, capture_output=True, text=True)
    finally:
        os.unlink(script.name)
    figures = dict(re.findall(r"^pnr_report (\w+) (\S+)$", done.stdout, re.M))
    lost = [name for name in FIGURES if name not in figures]
    if done.returncode != 0 or lost:
        raise Missing(f"openroad on {results} failed or left out {lost}")
    try:
        return {name: float(figures[name]) for name in FIGURES}
    except ValueError as error:
        raise Missing(f"unparsed figure in {results}: {error}") from None


def main():
    flow_home = os.environ.get("FLOW_HOME")
    base = os.path.abspath(sys.argv[1] if len(sys.argv) > 1 else
                           os.path.join(ROOT, "build", "pnr"))
    if not flow_home:
        sys.exit("FLOW_HOME must point at OpenROAD-flow-scripts")
    folders = sorted(os.path.join(base, name) for name in os.listdir(base)
                     if os.path.isdir(os.path.join(base, name)))
    if not folders:
        sys.exit(f"no run folder under {base}")

    failed = 0
    for folder in folders:
        name = os.path.basename(folder)
        try:
            info = run_info(folder)
            unit = info["unit"]
            figures = measure(folder, unit, flow_home)
            figures["drc"] = router_drc(folder, unit)
        except Missing as error:
            print(f"{name}: FAIL {error}")
            failed += 1
            continue
        misses = [label for label, value in
                  (("setup WC", figures["setup_wc"]), ("hold BC", figures["hold_bc"]),
                   ("hold WC", figures["hold_wc"]))
                  if not -1e20 < value < 1e20 or value < 0]
        if figures["drc"]:
            misses.append("DRC")
        if figures["unrouted"]:
            misses.append("unrouted")
        failed += bool(misses)
        size = info.get("params") or "full"
        print(f"{name}: unit {unit}, size {size}, "
              f"instances {figures['instances']:,.0f}, "
              f"std cell area {figures['std_area']:,.1f} um2, "
              f"macro area {figures['macro_area']:,.1f} um2, "
              f"setup WC {figures['setup_wc']:+.2f} ps, "
              f"hold BC {figures['hold_bc']:+.2f} ps, "
              f"hold WC {figures['hold_wc']:+.2f} ps, "
              f"DRC {figures['drc']}, unrouted {figures['unrouted']:.0f}: "
              + (f"FAIL {', '.join(misses)}" if misses else "met"))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
