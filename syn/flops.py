"""Flip-flop count per unit from a Yosys 'stat -json -hierarchy' report."""

import json
import sys


def flops(cells):
    return sum(int(c["count"]) for t, c in cells.items() if "DFF" in t or "DLATCH" in t)


def main():
    report, top, limit = sys.argv[1], sys.argv[2], int(sys.argv[3])
    with open(report) as f:
        modules = json.load(f)["modules"]
    names = {name.lstrip("\\"): stats for name, stats in modules.items()}
    if top not in names:
        sys.exit(f"error: module {top} not found in {report}")
    rows = []
    for child, inst in names[top].get("num_submodules_by_type", {}).items():
        child = child.lstrip("\\")
        if child not in names:
            sys.exit(f"error: submodule {child} not found in {report}")
        count = int(inst["count"]) if isinstance(inst, dict) else int(inst)
        module, _, path = child.partition("$")
        label = f"{module} ({path.split('.')[-1]})" if path else module
        rows.append((label, count * flops(names[child]["num_cells_by_type"])))
    total = flops(names[top]["num_cells_by_type"])
    rows.append((f"{top} (own flops)", total - sum(r[1] for r in rows)))
    for unit, count in sorted(rows):
        print(f"{unit:32s} {count:8d}")
    print(f"{'total':32s} {total:8d}   limit {limit}")
    if total > limit:
        sys.exit(f"error: {total} flip-flops exceed the limit of {limit}")


if __name__ == "__main__":
    main()
