#!/usr/bin/env python3

import argparse
import concurrent.futures
import glob
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
REQUIRED_UNITS = ["test-srt", "test-egc", "test-model"]


def read_cases(path):
    cases = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 2:
                sys.exit(f"{path}:{number}: a test needs at least one seed")
            for seed in words[1:]:
                if not seed.isdigit():
                    sys.exit(f"{path}:{number}: bad seed {seed!r}")
                cases.append((words[0], int(seed)))
    return cases


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                sys.exit(f"{path}:{number}: a known failure needs a reason")
            known[words[0]] = words[1]
    return known


def unit_targets():
    found = set()
    for mk in sorted(glob.glob(os.path.join(ROOT, "dv", "*", "*.mk"))):
        with open(mk) as f:
            for line in f:
                m = re.match(r"^(test-[A-Za-z0-9_.-]+)\s*:", line)
                if m:
                    found.add(m.group(1))
    return sorted(found | set(REQUIRED_UNITS))


def run(cmd, timeout, log):
    start = time.time()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=timeout, text=True, errors="replace")
        out, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as e:
        out = (e.stdout or b"").decode(errors="replace") if isinstance(e.stdout, bytes) else (e.stdout or "")
        code = None
    except OSError as e:
        out, code = str(e), -1
    if log:
        os.makedirs(os.path.dirname(log), exist_ok=True)
        with open(log, "w") as f:
            f.write(out)
    return code, out, time.time() - start


def digest(path):
    h = hashlib.sha256()
    with open(path, "rb") as f:
        for block in iter(lambda: f.read(1 << 20), b""):
            h.update(block)
    return h.hexdigest()


def known_key(label, known):
    return label if label in known else label.split("/")[0]


# the record of a run with coverage: the binary, and each test and seed with
# its result and the digest of the data file it wrote
def write_record(path, binary, cases, results, datadir):
    passed = {label: ok for label, ok, _, _ in results}
    runs = []
    for name, seed in cases:
        data = os.path.join(datadir, f"{name}.{seed}.dat")
        runs.append({"test": name, "seed": seed, "passed": passed.get(f"{name}/{seed}", False),
                     "data": digest(data) if os.path.exists(data) else None})
    with open(path + ".tmp", "w") as f:
        json.dump({"binary": binary, "runs": runs}, f, indent=1)
    os.replace(path + ".tmp", path)


def shorten(labels, most=8):
    return " ".join(labels[:most]) + (f" and {len(labels) - most} more" if len(labels) > most else "")


def check_record(path, binary, cases, known, datadir):
    """reasons why the data in datadir is not that of a complete run of the list on binary"""
    if not os.path.exists(os.path.join(ROOT, binary)):
        return ["no binary " + binary]
    try:
        with open(path) as f:
            record = json.load(f)
        runs = {(r["test"], int(r["seed"])): r for r in record["runs"]}
        built = record["binary"]
    except (OSError, ValueError, KeyError, TypeError) as e:
        return [f"no usable record of a run with coverage ({e})"]
    problems = []
    if built != digest(os.path.join(ROOT, binary)):
        problems.append(f"{binary} was rebuilt after the recorded run")
    missing = [f"{n}/{s}" for n, s in cases if (n, s) not in runs]
    if missing:
        problems.append(f"{len(missing)} runs of the list not run: " + shorten(missing))
    extra = [f"{n}/{s}" for n, s in runs if (n, s) not in set(cases)]
    if extra:
        problems.append(f"{len(extra)} recorded runs not in the list: " + shorten(extra))
    expected = set()
    for name, seed in cases:
        r = runs.get((name, seed))
        if r is None:
            continue
        label = f"{name}/{seed}"
        if not r["passed"] and known_key(label, known) not in known:
            problems.append(f"{label} failed")
        if r["data"] is None:
            if r["passed"]:
                problems.append(f"{label} left no data")
            continue
        data = os.path.join(datadir, f"{name}.{seed}.dat")
        expected.add(os.path.basename(data))
        if not os.path.exists(data):
            problems.append(f"{label}: {os.path.relpath(data, ROOT)} is missing")
        elif digest(data) != r["data"]:
            problems.append(f"{label}: {os.path.relpath(data, ROOT)} was written after the recorded run")
    found = set(n for n in os.listdir(datadir) if n.endswith(".dat")) if os.path.isdir(datadir) else set()
    if found - expected:
        problems.append("data files of no recorded run: " + " ".join(sorted(found - expected)))
    return problems


def run_case(binary, name, seed, timeout, logdir):
    label = f"{name}/{seed}"
    if not os.path.exists(os.path.join(ROOT, binary)):
        return label, False, "missing binary " + binary, 0.0
    log = os.path.join(logdir, f"{name}.{seed}.log")
    code, out, took = run([os.path.join(ROOT, binary), f"+test={name}", f"+seed={seed}"], timeout, log)
    if code is None:
        return label, False, f"time-out after {timeout} s", took
    summary = [l for l in out.splitlines() if l.startswith(("PASS ", "FAIL "))]
    if not summary:
        return label, False, f"crash, exit code {code}, no summary line", took
    last = summary[-1]
    if last.startswith("PASS ") and code == 0:
        return label, True, "", took
    first = next((l for l in out.splitlines() if l.startswith("MISMATCH")), "")
    return label, False, (last[5:] + ("; first: " + first if first else "")), took


def run_unit(make, target, timeout, logdir):
    code, out, took = run([make, "--no-print-directory", target], timeout, os.path.join(logdir, target + ".log"))
    if code is None:
        why = f"time-out after {timeout} s"
    elif code != 0:
        tail = [l for l in out.splitlines() if l.strip()][-1:] or ["no output"]
        why = f"exit code {code}: {tail[0][:200]}"
    else:
        why = ""
    return target, code == 0, why, took


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--binary", default="build/harness/Vtb")
    ap.add_argument("--cases", default="dv/tests/cases/regression.txt")
    ap.add_argument("--known", default="dv/tests/known_failing.txt")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--build", default="harness", help="make target that builds the binary")
    ap.add_argument("--build-jobs", type=int, default=0)
    ap.add_argument("--no-build", action="store_true")
    ap.add_argument("--coverage", action="store_true",
                    help="clear the binary's data directory first, fail a run that leaves no data file, "
                    "and record the runs and their data")
    ap.add_argument("--check-data", action="store_true",
                    help="only check that the recorded run with coverage is complete and current")
    ap.add_argument("--no-units", action="store_true")
    ap.add_argument("--only", default="")
    args = ap.parse_args()

    make = os.environ.get("MAKE", "make")
    bindir = os.path.join(ROOT, os.path.dirname(args.binary))
    logdir = os.path.join(bindir, "logs")
    datadir = os.path.join(bindir, "dat")
    record = os.path.join(bindir, "regress.json")
    cases = read_cases(os.path.join(ROOT, args.cases))
    if args.only:
        cases = [c for c in cases if c[0] == args.only]
    known = read_known(os.path.join(ROOT, args.known))
    results = []

    if args.check_data:
        problems = check_record(record, args.binary, cases, known, datadir)
        for p in problems:
            print("coverage data: " + p, flush=True)
        if not problems:
            print(f"coverage data: complete for the {len(cases)} runs of the list on {args.binary}", flush=True)
        return 1 if problems else 0

    if args.coverage and os.path.exists(record):
        os.remove(record)

    build_error = ""
    if not args.no_build:
        build_log = os.path.join(bindir, "build.log")
        jobs = ["-j", str(args.build_jobs)] if args.build_jobs > 0 else []
        code, out, took = run([make, "--no-print-directory"] + jobs + [args.build], 3600, build_log)
        if code != 0:
            build_error = f"build of the harness failed, see {os.path.relpath(build_log, ROOT)}"
        results.append(("build harness", code == 0, build_error, took))
        print(("PASS" if code == 0 else "FAIL"), "build harness", f"({took:.0f} s)", flush=True)

    if args.coverage:
        if os.path.isdir(datadir):
            shutil.rmtree(datadir)
        built = digest(os.path.join(ROOT, args.binary)) if os.path.exists(os.path.join(ROOT, args.binary)) else ""

    # the unit testbenches queue behind the runs and fill the pool as the
    # list drains, and results print in list order
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = []
        for name, seed in cases:
            if build_error:
                futures.append(None)
                results.append((f"{name}/{seed}", False, build_error, 0.0))
                print(f"FAIL {name}/{seed}: {build_error}", flush=True)
            else:
                futures.append(pool.submit(run_case, args.binary, name, seed, args.timeout, logdir))
        units = []
        if not args.no_units:
            units = [pool.submit(run_unit, make, target, args.timeout, logdir) for target in unit_targets()]
        for f in futures:
            if f is None:
                continue
            label, ok, why, took = f.result()
            name, seed = label.split("/")
            if ok and args.coverage and not os.path.exists(os.path.join(datadir, f"{name}.{seed}.dat")):
                ok, why = False, "no coverage data written"
            results.append((label, ok, why, took))
            print(f"{'PASS' if ok else 'FAIL'} {label} ({took:.0f} s){': ' + why if why else ''}", flush=True)

        if args.coverage and not build_error:
            write_record(record, built, cases, results, datadir)

        for f in units:
            target, ok, why, took = f.result()
            results.append((target, ok, why, took))
            print(f"{'PASS' if ok else 'FAIL'} {target} ({took:.0f} s){': ' + why if why else ''}", flush=True)

    passed = failed = 0
    notes = []
    for label, ok, why, _ in results:
        key = known_key(label, known)
        if key in known:
            if ok:
                notes.append(f"KNOWN-FAILING-PASSED {label}: listed in {args.known} ({known[key]}) but passed")
                passed += 1
            else:
                notes.append(f"KNOWN-FAIL {label}: {known[key]}")
            continue
        if ok:
            passed += 1
        else:
            failed += 1
    for n in notes:
        print(n)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
