#!/usr/bin/env python3

import argparse
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

CASES = "dv/tests/cases/regression.txt"
KNOWN = "dv/tests/known_failing.txt"
TIMEOUT = 900
# these run even if their make file goes missing, so that the loss shows as a failure
UNITS = {"test-srt", "test-egc", "test-model"}


def read_cases(path=CASES):
    cases = []
    for number, line in enumerate(open(path), 1):
        words = line.split("#", 1)[0].split()
        if words and (len(words) < 2 or not all(seed.isdigit() for seed in words[1:])):
            sys.exit(f"{path}:{number}: a test needs one or more seeds, each a number")
        cases += [f"{words[0]}/{int(seed)}" for seed in words[1:]]
    return cases


def read_known(path=KNOWN):
    known = {}
    for number, line in enumerate(open(path) if os.path.exists(path) else [], 1):
        words = line.split(None, 1)
        if words and not words[0].startswith("#"):
            if len(words) < 2:
                sys.exit(f"{path}:{number}: a known failure needs a reason")
            known[words[0]] = words[1].strip()
    return known


def known_reason(label, known):
    return known.get(label, known.get(label.split("/")[0]))


def data_file(datadir, label):
    return datadir / (label.replace("/", ".") + ".dat")


def digest(path):
    return hashlib.sha256(path.read_bytes()).hexdigest() if path.exists() else None


def run(cmd, log, timeout=TIMEOUT, env=None):
    start = time.time()
    try:
        proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, timeout=timeout, env=env)
        code, out = proc.returncode, proc.stdout
    except subprocess.TimeoutExpired as e:
        code, out = None, e.stdout or b""
    except OSError as e:
        code, out = -1, str(e).encode()
    out = out.decode(errors="replace")
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(out)
    return code, out, time.time() - start


def run_case(binary, label, logdir, datadir):
    name, seed = label.split("/")
    code, out, took = run([binary, f"+test={name}", f"+seed={seed}"], logdir / f"{name}.{seed}.log")
    lines = out.splitlines()
    summary = [line for line in lines if line.startswith(("PASS ", "FAIL "))]
    if code is None:
        return False, f"time-out after {TIMEOUT} s", took
    if not summary:
        return False, f"crash, exit code {code}, no summary line", took
    if summary[-1].startswith("FAIL ") or code:
        mismatch = next((line for line in lines if line.startswith("MISMATCH")), "")
        return False, summary[-1][5:] + (f"; first: {mismatch}" if mismatch else ""), took
    if datadir and not data_file(datadir, label).exists():
        return False, "no coverage data written", took
    return True, "", took


# The unit testbenches compile through the compiler cache of make mutants, with its settings,
# so that its unmutated builds of the same testbenches take their objects from there.
def unit_env():
    if not shutil.which("ccache"):
        return None
    root = Path.cwd()
    return dict(os.environ, OBJCACHE="ccache", CCACHE_DIR=str(root / "build" / "ccache"), CCACHE_BASEDIR=str(root),
                CCACHE_NOHASHDIR="1", CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")


def run_unit(make, target, logdir):
    code, out, took = run([make, "--no-print-directory", target], logdir / f"{target}.log", env=unit_env())
    tail = [line for line in out.splitlines() if line.strip()][-1:] or ["no output"]
    if code is None:
        return False, f"time-out after {TIMEOUT} s", took
    return code == 0, f"exit code {code}: {tail[0][:200]}" if code else "", took


def unit_targets():
    found = set(UNITS)
    for makefile in Path("dv").glob("*/*.mk"):
        found.update(re.findall(r"^(test-[\w.-]+)\s*:", makefile.read_text(), re.M))
    return sorted(found)


def shorten(labels, most=8):
    return " ".join(labels[:most]) + (f" and {len(labels) - most} more" if len(labels) > most else "")


# reasons why the data is not that of a complete run of the list on the binary
def check_data(binary, record, datadir, cases, known):
    if not binary.exists():
        return [f"no binary {binary}"]
    try:
        saved = json.loads(record.read_text())
        built = saved["binary"]
        runs = {label: (bool(ok), data) for label, (ok, data) in saved["runs"].items()}
    except (OSError, ValueError, KeyError, TypeError, AttributeError) as e:
        return [f"no usable record of a run with coverage ({e})"]

    problems = []
    if built != digest(binary):
        problems.append(f"{binary} was rebuilt after the recorded run")
    missing = [label for label in cases if label not in runs]
    if missing:
        problems.append(f"{len(missing)} runs of the list not run: " + shorten(missing))
    extra = [label for label in runs if label not in cases]
    if extra:
        problems.append(f"{len(extra)} recorded runs not in the list: " + shorten(extra))

    for label, (ok, data) in runs.items():
        if not ok and not known_reason(label, known):
            problems.append(f"{label} failed")
        elif ok and data is None:
            problems.append(f"{label} left no data")
    recorded = {data_file(datadir, label): data for label, (_, data) in runs.items() if data}
    present = {path: digest(path) for path in datadir.glob("*.dat")}
    for path in sorted(recorded.keys() | present.keys()):
        if path not in present:
            problems.append(f"{path} is missing")
        elif path not in recorded:
            problems.append(f"{path} belongs to no recorded run")
        elif present[path] != recorded[path]:
            problems.append(f"{path} was written after the recorded run")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", help="make target of the binary, built first")
    parser.add_argument("--build-jobs", type=int, default=1)
    parser.add_argument("--coverage", action="store_true", help="fail a run without data, and record the data")
    parser.add_argument("--check-data", action="store_true", help="only check the recorded data against the build")
    parser.add_argument("--no-units", action="store_true")
    args = parser.parse_args()

    os.chdir(Path(__file__).resolve().parents[2])
    sys.stdout.reconfigure(line_buffering=True)
    make = os.environ.get("MAKE", "make")
    binary = Path(args.binary)
    logdir, datadir, record = binary.parent / "logs", binary.parent / "dat", binary.parent / "regress.json"
    cases, known = read_cases(), read_known()

    if args.check_data:
        problems = check_data(binary, record, datadir, cases, known)
        for text in problems or [f"complete for the {len(cases)} runs of the list on {binary}"]:
            print("coverage data: " + text)
        return 1 if problems else 0

    results = []

    def note(label, ok, why, took=None):
        results.append((label, ok))
        print("PASS" if ok else "FAIL", label + (f" ({took:.0f} s)" if took is not None else "")
              + (f": {why}" if why else ""))

    if args.coverage:
        record.unlink(missing_ok=True)

    # the unit testbenches start first, so that their builds share the cores with the harness
    # build, and results print in list order
    with ThreadPoolExecutor(max(1, args.jobs)) as pool:
        units = {} if args.no_units else {target: pool.submit(run_unit, make, target, logdir)
                                          for target in unit_targets()}
        error = ""
        if args.build:
            log = binary.parent / "build.log"
            code, _, took = run([make, "--no-print-directory", "-j", str(args.build_jobs), args.build], log, 3600)
            error = "" if code == 0 else f"build of the harness failed, see {log}"
            note("build harness", code == 0, "", took)
        if not error and not binary.exists():
            error = f"missing binary {binary}"
        if args.coverage:
            shutil.rmtree(datadir, ignore_errors=True)
            built = digest(binary)

        runs = {} if error else {label: pool.submit(run_case, binary, label, logdir, args.coverage and datadir)
                                 for label in cases}
        for label in cases:
            if error:
                note(label, False, error)
            else:
                note(label, *runs[label].result())

        if args.coverage and not error:
            outcome = dict(results)
            record.write_text(json.dumps({"binary": built, "runs": {
                label: [outcome[label], digest(data_file(datadir, label))] for label in cases}}))

        for target, future in units.items():
            note(target, *future.result())

    passed = failed = 0
    for label, ok in results:
        reason = known_reason(label, known)
        if reason and ok:
            print(f"KNOWN-FAILING-PASSED {label}: listed in {KNOWN} ({reason}) but passed")
        elif reason:
            print(f"KNOWN-FAIL {label}: {reason}")
        passed += ok
        failed += not ok and not reason
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
