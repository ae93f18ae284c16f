"""Flip-flops, area and worst setup path per unit of the synthesized block.

Reads the Yosys 'stat -json -hierarchy' reports of the generic and the mapped
netlist, the Liberty files for cell areas and the per-unit lines written by
syn/sta.tcl. Any missing unit, cell area or report line is an error.
"""

import argparse
import gzip
import json
import re
import sys


def fail(message):
    sys.exit(f"error: {message}")


def read_modules(path):
    try:
        with open(path) as f:
            modules = json.load(f)["modules"]
    except (OSError, ValueError, KeyError) as e:
        fail(f"cannot read {path}: {e}")
    return {name.lstrip("\\"): stats for name, stats in modules.items()}


def cells(stats):
    """Cell counts of a module including its submodules."""
    return {t.lstrip("\\"): int(c["count"]) for t, c in stats.get("num_cells_by_type", {}).items()}


def is_flop(cell_type):
    return "DFF" in cell_type or "DLATCH" in cell_type or cell_type.startswith("SDF")


def read_areas(paths):
    areas = {}
    macros = set()
    cell_re = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
    area_re = re.compile(r"^\s*area\s*:\s*([0-9.eE+-]+)\s*;?\s*$")
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        name = None
        with opener(path, "rt") as f:
            for line in f:
                m = cell_re.match(line)
                if m:
                    name = m.group(1)
                    continue
                m = area_re.match(line)
                if m and name is not None and name not in areas:
                    areas[name] = float(m.group(1))
                    if "fakeram" in path or "fakeregfile" in path:
                        macros.add(name)
    return areas, macros


def unit_rows(modules, top):
    if top not in modules:
        fail(f"module {top} not in the report")
    rows = []
    for child, inst in modules[top].get("num_submodules_by_type", {}).items():
        child = child.lstrip("\\")
        if child not in modules:
            fail(f"submodule {child} not in the report")
        count = int(inst["count"]) if isinstance(inst, dict) else int(inst)
        if count != 1:
            fail(f"{child} is instantiated {count} times; units are expected once each")
        rows.append(child)
    if not rows:
        fail(f"{top} has no units")
    return sorted(rows)


def label(module):
    name, _, path = module.partition("$")
    return f"{name} ({path.split('.')[-1]})" if path else name


def read_timing(path):
    """Lines 'unit <instance> <module> <slack> <startpoint> <endpoint>' and the block totals."""
    units = {}
    totals = {}
    unit_re = re.compile(r"^unit (\S+) (\S+) (-?[0-9.]+|none) (\S+) (\S+)$")
    total_re = re.compile(r"^(worst setup|worst hold|setup tns|capped nets|fanout limit) (-?[0-9.]+)$")
    try:
        with open(path) as f:
            lines = f.read().splitlines()
    except OSError as e:
        fail(f"cannot read {path}: {e}")
    for line in lines:
        m = unit_re.match(line)
        if m:
            inst, module, slack, start, end = m.groups()
            if slack == "none":
                fail(f"no constrained path ends in {inst}")
            units[module.lstrip("\\")] = (inst, float(slack), start, end)
            continue
        m = total_re.match(line)
        if m:
            totals[m.group(1)] = float(m.group(2))
            continue
        fail(f"unparsed timing line: {line}")
    for key in ("worst setup", "worst hold", "setup tns", "capped nets", "fanout limit"):
        if key not in totals:
            fail(f"timing report has no '{key}' line")
    return units, totals


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--generic", required=True)
    parser.add_argument("--mapped", required=True)
    parser.add_argument("--timing", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--limit", type=int, required=True)
    parser.add_argument("libs", nargs="+")
    args = parser.parse_args()

    generic = read_modules(args.generic)
    mapped = read_modules(args.mapped)
    areas, macros = read_areas(args.libs)
    timing, totals = read_timing(args.timing)
    units = unit_rows(mapped, args.top)
    if units != unit_rows(generic, args.top):
        fail("the generic and the mapped netlist have different units")

    # flops, area and timing per unit
    table = []
    for unit in units:
        mapped_cells = cells(mapped[unit])
        flops = sum(n for t, n in mapped_cells.items() if is_flop(t))
        generic_flops = sum(n for t, n in cells(generic[unit]).items() if is_flop(t))
        if flops != generic_flops:
            fail(f"{unit}: {flops} mapped flip-flops against {generic_flops} before mapping")
        missing = [t for t in mapped_cells if t not in areas]
        if missing:
            fail(f"{unit}: no Liberty area for {', '.join(sorted(missing))}")
        macro_area = sum(areas[t] * n for t, n in mapped_cells.items() if t in macros)
        cell_area = sum(areas[t] * n for t, n in mapped_cells.items() if t not in macros)
        macro_count = sum(n for t, n in mapped_cells.items() if t in macros)
        if unit not in timing:
            fail(f"no timing line for {unit}")
        table.append((label(unit), flops, cell_area, macro_count, macro_area, timing[unit]))

    top_cells = cells(mapped[args.top])
    missing = [t for t in top_cells if t not in areas]
    if missing:
        fail(f"{args.top}: no Liberty area for {', '.join(sorted(missing))}")
    total_flops = sum(n for t, n in top_cells.items() if is_flop(t))
    total_cell = sum(areas[t] * n for t, n in top_cells.items() if t not in macros)
    total_macro = sum(areas[t] * n for t, n in top_cells.items() if t in macros)
    total_macros = sum(n for t, n in top_cells.items() if t in macros)
    own = (
        total_flops - sum(r[1] for r in table),
        total_cell - sum(r[2] for r in table),
        total_macros - sum(r[3] for r in table),
        total_macro - sum(r[4] for r in table),
    )

    print("flip-flops and area (um2) per unit")
    print(f"{'unit':32s} {'flops':>8s} {'cell area':>11s} {'macros':>7s} {'macro area':>11s} {'total':>11s}")
    for name, flops, cell_area, count, macro_area, _ in table:
        print(f"{name:32s} {flops:8d} {cell_area:11.1f} {count:7d} {macro_area:11.1f} {cell_area + macro_area:11.1f}")
    print(f"{args.top + ' (own cells)':32s} {own[0]:8d} {own[1]:11.1f} {own[2]:7d} {own[3]:11.1f} {own[1] + own[3]:11.1f}")
    print(f"{'total':32s} {total_flops:8d} {total_cell:11.1f} {total_macros:7d} {total_macro:11.1f} {total_cell + total_macro:11.1f}")
    print(f"flip-flops outside RAM macros: {total_flops} against the limit of {args.limit}")
    print()

    print(f"worst setup path per unit (ps), data pins only, nets over {totals['fanout limit']:.0f} loads capped")
    print(f"{'unit':32s} {'slack':>8s}  startpoint -> endpoint")
    for name, _, _, _, _, (inst, slack, start, end) in sorted(table, key=lambda r: r[5][1]):
        print(f"{name:32s} {slack:8.1f}  {start} -> {end}")
    print(f"worst setup slack {totals['worst setup']:.1f} ps, total negative slack {totals['setup tns']:.1f} ps")
    print(f"worst hold slack {totals['worst hold']:.1f} ps with ideal clocks")
    print(f"nets driving more than {totals['fanout limit']:.0f} pins, given the load of that many: {totals['capped nets']:.0f}")

    if total_flops > args.limit:
        fail(f"{total_flops} flip-flops exceed the limit of {args.limit}")


if __name__ == "__main__":
    main()
