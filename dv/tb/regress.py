#!/usr/bin/env python3

import argparse
import concurrent.futures
import glob
import os
import re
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


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--binary", default="build/harness/Vtb")
    ap.add_argument("--cases", default="dv/tests/cases/regression.txt")
    ap.add_argument("--known", default="dv/tests/known_failing.txt")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--no-build", action="store_true")
    ap.add_argument("--no-units", action="store_true")
    ap.add_argument("--only", default="")
    args = ap.parse_args()

    make = os.environ.get("MAKE", "make")
    logdir = os.path.join(ROOT, os.path.dirname(args.binary), "logs")
    cases = read_cases(os.path.join(ROOT, args.cases))
    if args.only:
        cases = [c for c in cases if c[0] == args.only]
    known = read_known(os.path.join(ROOT, args.known))
    results = []

    build_error = ""
    if not args.no_build:
        code, out, took = run([make, "--no-print-directory", "harness"], 3600,
                              os.path.join(ROOT, "build", "harness", "build.log"))
        if code != 0:
            build_error = "build of the harness failed, see build/harness/build.log"
        results.append(("build harness", code == 0, build_error, took))
        print(("PASS" if code == 0 else "FAIL"), "build harness", f"({took:.0f} s)", flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = []
        for name, seed in cases:
            if build_error:
                futures.append(None)
                results.append((f"{name}/{seed}", False, build_error, 0.0))
                print(f"FAIL {name}/{seed}: {build_error}", flush=True)
            else:
                futures.append(pool.submit(run_case, args.binary, name, seed, args.timeout, logdir))
        for f in futures:
            if f is None:
                continue
            label, ok, why, took = f.result()
            results.append((label, ok, why, took))
            print(f"{'PASS' if ok else 'FAIL'} {label} ({took:.0f} s){': ' + why if why else ''}", flush=True)

    if not args.no_units:
        for target in unit_targets():
            code, out, took = run([make, "--no-print-directory", target], args.timeout,
                                  os.path.join(logdir, target + ".log"))
            if code is None:
                why = f"time-out after {args.timeout} s"
            elif code != 0:
                tail = [l for l in out.splitlines() if l.strip()][-1:] or ["no output"]
                why = f"exit code {code}: {tail[0][:200]}"
            else:
                why = ""
            results.append((target, code == 0, why, took))
            print(f"{'PASS' if code == 0 else 'FAIL'} {target} ({took:.0f} s){': ' + why if why else ''}", flush=True)

    passed = failed = 0
    notes = []
    for label, ok, why, _ in results:
        key = label if label in known else label.split("/")[0]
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
