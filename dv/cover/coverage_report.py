#!/usr/bin/env python3

import argparse
import os
import re
import sys


ASSERTION_ONLY = "assertion-only code, absent from the netlist"


def fail(message):
    sys.exit("coverage: " + message)


def read_cases(path):
    runs = []
    for line in open(path):
        words = line.split("#", 1)[0].split()
        runs.extend((words[0], seed) for seed in words[1:])
    return runs


def read_known(path):
    known = set()
    if os.path.exists(path):
        for line in open(path):
            words = line.split()
            if words and not words[0].startswith("#"):
                known.add(words[0])
    return known


def read_table(text, fields, what):
    rows = []
    for entry in text.strip().splitlines():
        row = [word.strip() for word in entry.split("|", fields - 1)]
        if len(row) != fields or not all(row):
            fail("%s entry needs %d fields, each filled in: %s" % (what, fields, entry))
        rows.append(row)
    return rows


# the units are the module files of the file list, packages carry no points
def read_units(path):
    units = []
    for number, line in enumerate(open(path), 1):
        entry = line.strip()
        if not entry or entry.startswith("//") or entry.startswith("+incdir+"):
            continue
        if not entry.endswith(".sv") or not os.path.isfile(entry):
            fail("%s:%d: not a source file: %s" % (path, number, entry))
        source = open(entry).read()
        if re.search(r"^\s*module\s+\w+", source, re.M):
            units.append(entry)
        elif not re.search(r"^\s*package\s+\w+", source, re.M):
            fail("%s:%d: %s holds neither a module nor a package" % (path, number, entry))
    if not units:
        fail("%s lists no module file" % path)
    return units


# data files of the passing runs, for the merge
def runs(args):
    expected = {"%s.%s.dat" % run: run for run in read_cases(args.cases)}
    found = set(name for name in os.listdir(args.data) if name.endswith(".dat")) if os.path.isdir(args.data) else set()
    if found != set(expected):
        fail("data files do not match the regression list, missing %s, extra %s"
             % (sorted(set(expected) - found), sorted(found - set(expected))))
    known = read_known(args.known)
    kept = []
    for name, (test, seed) in sorted(expected.items()):
        if test in known or "%s/%s" % (test, seed) in known:
            print("coverage: %s/%s is a known failure and is left out of the merge" % (test, seed), file=sys.stderr)
        else:
            kept.append(os.path.join(args.data, name))
    if not kept:
        fail("no data file left to merge")
    print("\n".join(kept))


def read_points(merged):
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
        for key in ("f", "l", "h"):
            if key not in fields:
                fail("%s:%d: point without field %s" % (merged, number, key))
        fields["count"] = int(match.group(2))
        fields["excluded"] = ""
        points.append(fields)
    if not points:
        fail("%s holds no points" % merged)
    return points


def exclude(points):
    for path, text, arm, instance, reason in read_table(os.environ["COVERAGE_EXCLUDE"], 5, "exclusion"):
        lines = [n for n, source in enumerate(open(path), 1) if source.strip() == text]
        if len(lines) != 1:
            fail("exclusion in %s matches %d source lines: %s" % (path, len(lines), text))
        hits = [p for p in points if p["t"] != "user" and p["f"] == path and int(p["l"]) == lines[0]
                and arm in ("*", p.get("o")) and (instance == "*" or p["h"].endswith(instance))]
        if not hits:
            fail("exclusion in %s:%d matches no point: %s" % (path, lines[0], text))
        for p in hits:
            p["excluded"] = reason

    # assertion-only code: ifndef SYNTHESIS blocks and the assertion macros
    macros = set(re.findall(r"^`define\s+(\w+)", open("rtl/eul_assert.svh").read(), re.M))
    for path in sorted(set(p["f"] for p in points if p["t"] != "user")):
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
            if p["t"] != "user" and p["f"] == path and int(p["l"]) in only and not p["excluded"]:
                p["excluded"] = ASSERTION_ONLY


def tally(selected, kind):
    chosen = [p for p in selected if p["t"] == kind]
    return sum(1 for p in chosen if p["count"]), len(chosen)


def percent(hit, total):
    return "%6.1f%%" % (100.0 * hit / total) if total else "      -"


def report(args):
    target = float(args.target)
    points = read_points(args.merged)

    # totals against the tool summary, before anything is left out
    summary = open(args.summary).read()
    for kind in ("line", "branch"):
        match = re.search(r"^\s*%s\s*:.*\(\s*(\d+)/\s*(\d+)\)" % kind, summary, re.M)
        if not match:
            fail("no %s total in %s" % (kind, args.summary))
        if tally(points, kind) != (int(match.group(1)), int(match.group(2))):
            fail("%s points %d/%d differ from the summary %s/%s" % ((kind,) + tally(points, kind) + match.groups()))

    # line and branch points belong to the design only
    outside = sorted(set(p["f"] for p in points if p["t"] != "user" and not p["f"].startswith("rtl/")))
    if outside:
        fail("line or branch points outside rtl/: %s" % ", ".join(outside))
    exclude(points)

    units = read_units(args.filelist)
    units += sorted(set(p["f"] for p in points if p["t"] != "user") - set(units))

    # every unit is held to the target on its own, and a unit must have points counted
    problems = []
    unmeasured = []
    print()
    print("%-18s %15s %8s %15s %8s %9s" % ("unit", "lines", "", "branches", "", "excluded"))
    counted = [p for p in points if p["t"] != "user" and not p["excluded"]]
    for path in units:
        mine = [p for p in counted if p["f"] == path]
        line_hit, line_total = tally(mine, "line")
        branch_hit, branch_total = tally(mine, "branch")
        present = [p for p in points if p["t"] != "user" and p["f"] == path]
        excluded = sum(1 for p in present if p["excluded"])
        name = os.path.splitext(os.path.basename(path))[0]
        note = ""
        if not line_total and not branch_total:
            if present and all(p["excluded"] == ASSERTION_ONLY for p in present):
                note = "not measured"
                unmeasured.append(name)
            else:
                note = "FAIL no points counted"
                problems.append("unit %s has no points counted (%d in the data, %d excluded)"
                                % (name, len(present), excluded))
        else:
            for kind, hit, total in (("line", line_hit, line_total), ("branch", branch_hit, branch_total)):
                if total and hit < target / 100 * total:
                    note = "FAIL below target"
                    problems.append("unit %s %s coverage %.1f%% (%d/%d) below the %g%% target"
                                    % (name, kind, 100.0 * hit / total, hit, total, target))
        print("%-18s %7d/%-7d %8s %7d/%-7d %8s %9d  %s" % (name, line_hit, line_total, percent(line_hit, line_total),
              branch_hit, branch_total, percent(branch_hit, branch_total), excluded, note))
    line_hit, line_total = tally(counted, "line")
    branch_hit, branch_total = tally(counted, "branch")
    print("%-18s %7d/%-7d %8s %7d/%-7d %8s %9d" % ("total", line_hit, line_total, percent(line_hit, line_total),
          branch_hit, branch_total, percent(branch_hit, branch_total),
          sum(1 for p in points if p["excluded"])))
    print()
    for name in unmeasured:
        print("unit %s is not measured, because every point it has is assertion-only code" % name)

    for kind, hit, total in (("line", line_hit, line_total), ("branch", branch_hit, branch_total)):
        if not total:
            problems.append("no %s points in the design" % kind)
            continue
        figure = "%s coverage %.1f%% (%d/%d)" % (kind, 100.0 * hit / total, hit, total)
        if hit >= target / 100 * total:
            print("%s meets the %g%% target" % (figure, target))
        else:
            print("%s is below the %g%% target" % (figure, target))
            problems.append("%s below the %g%% target" % (figure, target))

    # cover points by name, summed over the instances that share a module
    counts = {}
    for p in points:
        if p["t"] == "user":
            name = p["h"].rsplit(".", 1)[-1]
            counts[name] = counts.get(name, 0) + p["count"]
    required = read_table(os.environ["COVERAGE_COVERS"], 2, "cover point")
    pending = read_table(os.environ["COVERAGE_COVERS_PENDING"], 2, "pending cover point")
    listed = [name for name, _ in required + pending]
    for name in sorted(set(listed)):
        if listed.count(name) > 1:
            problems.append("cover point %s listed twice" % name)
    for name in sorted(set(counts) - set(listed)):
        problems.append("cover point %s is in the design but not in the list" % name)

    print()
    print("%-20s %12s  %s" % ("cover point", "count", ""))
    for name, text in required:
        if name not in counts:
            print("%-20s %12s  %s" % (name, "not found", text))
            problems.append("cover point %s not found in the data" % name)
        elif not counts[name]:
            print("%-20s %12d  %s" % (name, 0, text))
            problems.append("cover point %s never hit" % name)
        else:
            print("%-20s %12d  %s" % (name, counts[name], text))
    for name, reason in pending:
        if name not in counts:
            print("%-20s %12s  not required: %s" % (name, "not found", reason))
            problems.append("pending cover point %s not found in the data" % name)
        else:
            print("%-20s %12d  not required: %s" % (name, counts[name], reason))
    print("cover points %d of %d required hit" % (sum(1 for name, _ in required if counts.get(name)), len(required)))

    print()
    for p in sorted((p for p in points if p["t"] != "user"), key=lambda p: (units.index(p["f"]), int(p["l"]))):
        if not p["count"]:
            print("%s %s:%s %s %s%s" % ("excluded" if p["excluded"] else "uncovered", p["f"], p["l"], p.get("o", ""),
                  p["h"], " (" + p["excluded"] + ")" if p["excluded"] else ""))

    print()
    if problems:
        for text in problems:
            print("FAIL " + text)
        sys.exit(1)
    print("PASS coverage sign-off")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="step", required=True)
    step = sub.add_parser("runs")
    step.add_argument("data")
    step.add_argument("cases")
    step.add_argument("known")
    step = sub.add_parser("report")
    step.add_argument("merged")
    step.add_argument("summary")
    step.add_argument("filelist")
    step.add_argument("target")
    args = parser.parse_args()
    for name in ("COVERAGE_EXCLUDE", "COVERAGE_COVERS", "COVERAGE_COVERS_PENDING"):
        if args.step == "report" and name not in os.environ:
            fail("%s is not set, run through make coverage" % name)
    runs(args) if args.step == "runs" else report(args)


if __name__ == "__main__":
    main()
