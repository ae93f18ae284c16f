#!/usr/bin/env python3
import argparse
import functools
import glob
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
OUT = os.path.join(ROOT, "build", "mutants")
CACHE = os.path.join(ROOT, "build", "ccache")
SOURCE = os.path.join(OUT, "source")
BLOCKS = os.path.join(OUT, "blocks")
BASE = os.path.join(OUT, "base", "harness")
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "test", "note"]
UNIT_TESTS = ("srt", "egc", "gdl", "lnk")
LINKED = ("dv", "include", "syn", "Makefile")
UNITS = ["eul_lnk", "eul_cal", "eul_egc", "eul_jet", "eul_tau", "eul_sum", "eul_muo",
         "eul_srt", "eul_trk", "eul_bdt", "eul_gdl", "eul_tcs", "eul_daq", "eul_csr", "eul_spy"]
TOOLS = ("verilator", "slang", "ccache", "g++", "make", "eqy", "sby", "yosys-smtbmc", "yosys-abc",
         "bitwuzla", "yices-smt2")
VERILATE = ["verilator", "--cc", "--build", "--hierarchical", "--no-timing", "--assert",
            "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
            "--top-module", "eul_top", "--prefix", "Vdut", "-Mdir", "obj"]
CXXFLAGS = ["-std=c++17", "-O2"]
BUILD_TIMEOUT = PROOF_TIMEOUT = 3600

block_units = {}
print_lock = threading.Lock()
testbench_lock = threading.Lock()
testbench_objects = None


def say(text):
    with print_lock:
        print(text, flush=True)


def read_table():
    rows = []
    for number, line in enumerate(open(TABLE), 1):
        line = line.rstrip("\n")
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit("mutants: %s:%d: %d fields, expected %d" % (TABLE, number, len(fields), len(COLUMNS)))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


# commands

def run(cmd, cwd, log, timeout, env=None):
    """exit code, or None after a wall-clock time-out"""
    with open(log, "a") as out:
        out.write("$ " + " ".join(cmd) + "\n")
        out.flush()
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=env,
                                start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            stop(proc)
            return None


def stop(proc):
    # children of the command in process groups of their own, such as solver engines, are killed
    # one by one
    try:
        os.killpg(proc.pid, signal.SIGTERM)
    except OSError:
        pass
    try:
        proc.wait(timeout=30)
    except subprocess.TimeoutExpired:
        pass
    for entry in filter(str.isdigit, os.listdir("/proc")):
        try:
            if int(open("/proc/%s/stat" % entry).read().rsplit(")", 1)[1].split()[3]) == proc.pid:
                os.kill(int(entry), signal.SIGKILL)
        except OSError:
            pass
    proc.wait()


def cache_env(workdir):
    return dict(os.environ, OBJCACHE="ccache", CCACHE_DIR=CACHE, CCACHE_BASEDIR=workdir, CCACHE_NOHASHDIR="1",
                CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime", MAKEFLAGS="")


def build(cmd, workdir, log):
    """'' when the step passed, else the outcome of the mutant"""
    code = run(cmd, workdir, log, BUILD_TIMEOUT, cache_env(workdir))
    return "" if code == 0 else "build time-out" if code is None else "build error"


def note(log, text):
    with open(log, "a") as f:
        f.write("mutants: %s\n" % text)


# copies of rtl/

def make_copy(workdir):
    shutil.rmtree(workdir, ignore_errors=True)
    os.makedirs(workdir)
    shutil.copytree(os.path.join(SOURCE, "rtl"), os.path.join(workdir, "rtl"))
    for name in LINKED:
        os.symlink(os.path.join(ROOT, name), os.path.join(workdir, name))


def apply(row, workdir):
    """note on where the old text was found; raises LookupError when the line is gone"""
    path = os.path.join(workdir, row["file"])
    if not os.path.exists(path):
        raise LookupError("file gone")
    lines = open(path).read().split("\n")
    number = int(row["line"])
    note = ""
    if not (0 < number <= len(lines) and row["old"] in lines[number - 1]):
        found = [n for n, text in enumerate(lines, 1) if row["old"] in text]
        if len(found) != 1:
            raise LookupError("line gone" if not found else "line gone, old text on %d lines" % len(found))
        number = found[0]
        note = "found at line %d" % number
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    open(path, "w").write("\n".join(lines))
    return note


def strip_comments(text):
    return re.sub(r"//[^\n]*|/\*.*?\*/", " ", text, flags=re.S)


def modules(text):
    return re.findall(r"^\s*module\s+(\w+)", text, re.M)


def unit_files():
    """unit of every source in rtl/eul.f, from its group label; none for the shared files and the top"""
    units, unit = {}, None
    for line in open(os.path.join(SOURCE, "rtl", "eul.f")):
        line = line.strip()
        label = re.match(r"//\s*(eul_\w+)\s*$", line)
        if label:
            unit = label.group(1) if label.group(1) in UNITS else None
        elif line.startswith("rtl/"):
            declared = modules(strip_comments(open(os.path.join(SOURCE, line)).read()))
            units[line] = None if "eul_top" in declared else unit
    return units


# block wrappers

def write_blocks():
    """wrap every unit instance of eul_top that has parameters; returns the unit of every block

    Verilator 5.052 gives a hierarchical block with parameters a library that the top never calls
    and compiles the unit into the top instead, so such a block is a wrapper without parameters.
    The wrapper has the ports that slang elaborates and the parameter list of eul_top word for word.
    """
    shutil.rmtree(BLOCKS, ignore_errors=True)
    os.makedirs(BLOCKS)
    ast_file = os.path.join(BLOCKS, "ast.json")
    with open(os.path.join(BLOCKS, "slang.log"), "w") as log:
        code = subprocess.run(["slang", "-q", "-f", "rtl/eul.f", "--top", "eul_top", "--ast-json", ast_file],
                              cwd=SOURCE, stdout=log, stderr=subprocess.STDOUT).returncode
    if code != 0:
        raise RuntimeError("slang failed on the snapshot, see %s" % os.path.join(BLOCKS, "slang.log"))
    design = json.load(open(ast_file))["design"]
    os.remove(ast_file)
    top = next((m for m in design["members"] if m.get("kind") == "Instance" and m["name"] == "eul_top"), None)
    if top is None:
        raise RuntimeError("no eul_top in the AST of the snapshot")

    top_text = open(os.path.join(SOURCE, "rtl", "eul_top.sv")).read()
    imports = "".join("  import %s::*;\n" % p for p in re.findall(r"^\s*import\s+(\w+)::\*\s*;",
                                                                  strip_comments(top_text), re.M))
    units, wrappers = {}, []
    for instance in (m for m in top["body"]["members"] if m.get("kind") == "Instance"):
        unit = instance["body"]["name"]
        members = instance["body"]["members"]
        if unit not in UNITS:
            continue
        if not any(m.get("kind") == "Parameter" and not m.get("isLocal") for m in members):
            units[unit] = unit
            continue

        # ports with the package types of the AST
        block = "eul_%s_block" % re.sub(r"^u_", "", instance["name"])
        ports = []
        for member in (m for m in members if m.get("kind") == "Port"):
            kind = re.sub(r"^\d+ ", "", member["type"])
            if not re.fullmatch(r"(\w+::\w+|logic|bit)( signed)?(\[\d+:\d+\])*", kind):
                raise RuntimeError("port %s of %s has the type %s, which has no name outside the unit"
                                   % (member["name"], instance["name"], kind))
            direction = {"In": "input", "Out": "output", "InOut": "inout"}[member["direction"]]
            ports.append("    %-6s %s %s" % (direction, kind, member["name"]))

        # the instance in eul_top names the wrapper
        pattern = re.compile(r"^(\s*)%s\s*(#\s*\([^;]*?\)\s*)?(%s\s*\()" % (unit, instance["name"]), re.M | re.S)
        found = pattern.findall(top_text)
        if len(found) != 1:
            raise RuntimeError("instance %s found %d times in eul_top.sv" % (instance["name"], len(found)))
        top_text = pattern.sub(lambda m: "%s%s %s" % (m.group(1), block, m.group(3)), top_text)
        params = found[0][1].strip()
        wrappers.append("module %s\n%s(\n%s\n);\n\n  %s %s%s (.*);\n\nendmodule\n" % (
            block, imports, ",\n".join(ports), unit, params + " " if params else "", instance["name"]))
        units[block] = unit

    missing = set(UNITS) - set(units.values())
    if missing:
        raise RuntimeError("no instance of %s in eul_top" % ", ".join(sorted(missing)))
    with open(os.path.join(BLOCKS, "eul_blocks.sv"), "w") as f:
        f.write("// written by dv/mutants/run.py\n\n" + "\n".join(wrappers))
    with open(os.path.join(BLOCKS, "eul_top.sv"), "w") as f:
        f.write(top_text)
    with open(os.path.join(BLOCKS, "eul.f"), "w") as f:
        for line in open(os.path.join(SOURCE, "rtl", "eul.f")):
            f.write("blocks/eul_blocks.sv\nblocks/eul_top.sv\n" if line.strip() == "rtl/eul_top.sv" else line)
    return units


def write_hier_config(workdir):
    target = os.path.join(workdir, "blocks")
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(BLOCKS, target)
    with open(os.path.join(workdir, "hier.vlt"), "w") as f:
        f.write("`verilator_config\n" + "".join('hier_block -module "%s"\n' % b for b in block_units))


def hier_blocks(workdir):
    """hierarchical blocks of each unit, from the top's Verilator arguments"""
    blocks = {}
    args_file = os.path.join(workdir, "obj", "Vdut__hierMkArgs.f")
    if not os.path.exists(args_file):
        return blocks
    for line in open(args_file):
        found = re.match(r"--hierarchical-block (\w+),(\w+)", line.strip())
        if found:
            blocks.setdefault(block_units.get(found.group(1), found.group(1)), []).append(found.group(2))
    return blocks


def all_blocks(workdir):
    return [b for blocks in hier_blocks(workdir).values() for b in blocks]


@functools.lru_cache(maxsize=None)
def top_code(obj):
    return "".join(open(f, errors="replace").read() for f in sorted(glob.glob(os.path.join(obj, "Vdut*.cpp"))))


def called_blocks(obj, blocks):
    return [b for b in blocks if "%s_protectlib_create" % b in top_code(obj)]


def block_library(workdir, block):
    return os.path.join(workdir, "obj", "V" + block, "lib%s.a" % block)


# top-level testbench

@functools.lru_cache(maxsize=None)
def includes():
    root = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], stdout=subprocess.PIPE, text=True,
                          check=True).stdout.strip()
    return ["-I" + os.path.join(ROOT, d) for d in ("dv/model", "include", "dv/tb")] + \
        ["-I" + os.path.join(root, "include"), "-I" + os.path.join(root, "include", "vltstd")]


def compile_testbench(log):
    directory = os.path.join(OUT, "tb")
    os.makedirs(directory, exist_ok=True)
    sources = [s for s in sorted(glob.glob(os.path.join(ROOT, "dv", "tb", "*.cpp")))
               if os.path.basename(s) not in ("dut_model.cpp", "dut_rtl.cpp")]
    sources += [s for s in sorted(glob.glob(os.path.join(ROOT, "dv", "model", "*.cpp")))
                if not re.search(r"^int main", open(s).read(), re.M)]
    objects = [os.path.join(directory, os.path.basename(s)[:-4] + ".o") for s in sources]
    for source, obj in zip(sources, objects):
        if build(["ccache", "g++"] + CXXFLAGS + includes() + ["-c", source, "-o", obj], ROOT, log):
            return []
    return objects


def testbench(log):
    """objects of the testbench, compiled once per run; empty after an error"""
    global testbench_objects
    with testbench_lock:
        if testbench_objects is None:
            testbench_objects = compile_testbench(log)
        return testbench_objects


def link(workdir, log, libraries, top_dir=None):
    # the top's objects are linked one by one, because the archive that Verilator merges them into
    # holds a copy of every block library
    objects = testbench(log)
    if not objects:
        return "build error in the testbench"
    top_dir = top_dir or os.path.join(BASE, "obj")
    top = sorted(glob.glob(os.path.join(top_dir, "Vdut*.o")))
    if not top:
        return "build error, no objects of the top"
    return build(["g++", "-o", os.path.join(workdir, "Vtb"), os.path.join(top_dir, "dut_rtl.o")] + objects + top
                 + libraries + [os.path.join(top_dir, "libverilated.a"), "-lpthread"], workdir, log)


def build_harness(workdir, log, jobs):
    write_hier_config(workdir)
    error = build(VERILATE + ["-j", str(jobs), "hier.vlt", "-f", "blocks/eul.f"], workdir, log)
    if error:
        return error
    if not testbench(log):
        return "build error in the testbench"
    obj = os.path.join(workdir, "obj")
    glue = os.path.join(ROOT, "dv", "tb", "dut_rtl.cpp")
    error = build(["ccache", "g++"] + CXXFLAGS + includes() + ["-I" + obj, "-c", glue, "-o",
                                                              os.path.join(obj, "dut_rtl.o")], workdir, log)
    if error:
        return error
    blocks = all_blocks(workdir)
    if not blocks or not os.path.exists(os.path.join(workdir, "obj", "libverilated.a")):
        return "build error, no hierarchical blocks or no libverilated.a in the build"
    libraries = [block_library(workdir, b) for b in blocks]
    missing = [l for l in libraries if not os.path.exists(l)]
    if missing:
        return "build error, %s missing" % os.path.basename(missing[0])
    return link(workdir, log, libraries, obj)


def mutated_blocks(row):
    """blocks of the unit of the mutated file, or None when the whole harness must be built

    A module or package of the file that is named outside its unit (other than the unit in
    eul_top) could leave a copy of the mutated code in another block.
    """
    units = unit_files()
    unit = units.get(row["file"])
    if not unit:
        return None
    names = re.findall(r"^\s*(?:module|package|interface)\s+(\w+)",
                       strip_comments(open(os.path.join(SOURCE, row["file"])).read()), re.M)
    for path, owner in units.items():
        if owner == unit:
            continue
        text = strip_comments(open(os.path.join(SOURCE, path)).read())
        for name in names:
            if name == unit and owner is None and "eul_top" in modules(text):
                continue
            if re.search(r"\b%s\b" % name, text):
                return None
    return hier_blocks(BASE).get(unit, [])


def digest(directory, patterns):
    paths = [p for pattern in patterns for p in glob.glob(os.path.join(directory, pattern))]
    return {os.path.basename(p): hashlib.sha256(open(p, "rb").read()).hexdigest() for p in paths}


def same(workdir, part, patterns):
    return digest(os.path.join(workdir, part), patterns) == digest(os.path.join(BASE, part), patterns)


def interface(wrapper):
    # profile_data lines are cost hints for multithreaded models and change with the unit's code
    return [l for l in open(wrapper) if not l.startswith("profile_data ")]


def build_harness_mutant(row, workdir, log):
    """rebuild the blocks of the mutated unit and link the rest of the base build"""
    obj, base_obj = os.path.join(workdir, "obj"), os.path.join(BASE, "obj")
    blocks = mutated_blocks(row)
    if blocks is None:
        note(log, "%s is not inside one unit, so the whole harness is built" % row["file"])
        return build_harness(workdir, log, 1) or unchanged_binary(workdir)
    held = sorted(set(blocks) - set(called_blocks(base_obj, blocks)))
    if not blocks or held:
        return "not run, the top holds %s itself" % (", ".join(held) or unit_files()[row["file"]])
    write_hier_config(workdir)
    os.makedirs(obj, exist_ok=True)
    changed = []
    for block in blocks:
        prefix = "V" + block
        arguments = os.path.join("obj", prefix + "__hierMkArgs.f")
        shutil.copy(os.path.join(BASE, arguments), os.path.join(workdir, arguments))
        error = build(["verilator", "-f", arguments], workdir, log)
        if error:
            return error
        wrapper = os.path.join(prefix, block + ".sv")
        if interface(os.path.join(obj, wrapper)) != interface(os.path.join(base_obj, wrapper)):
            note(log, "the interface of %s changed, so the whole harness is built" % block)
            shutil.rmtree(obj)
            return build_harness(workdir, log, 1) or unchanged_binary(workdir)
        if same(workdir, os.path.join("obj", prefix), ["*.cpp", "*.h"]):
            note(log, "%s generates the same C++ as in the base build" % block)
            continue
        error = build(["make", "-C", os.path.join(obj, prefix), "-f", prefix + ".mk", "-j", "1",
                       "VM_PREFIX=" + prefix], workdir, log)
        if error:
            return error
        if not os.path.exists(block_library(workdir, block)):
            return "build error"
        if same(workdir, os.path.join("obj", prefix), ["*.o"]):
            note(log, "%s compiles to the same objects as in the base build" % block)
            continue
        changed.append(block)

    if not changed:
        return "not run, the mutated line leaves the build as in the base build"
    note(log, "rebuilt %s, the rest comes from the base build" % ", ".join(changed))
    error = link(workdir, log, [block_library(workdir if b in changed else BASE, b) for b in all_blocks(BASE)])
    if error:
        return error
    return unchanged_binary(workdir)


def unchanged_binary(workdir):
    # a mutant that leaves the binary as it was cannot be judged by running it
    if same(workdir, "", ["Vtb"]):
        return "not run, the mutant's binary equals the base build's"
    return ""


# unit testbenches

def build_unit(unit, workdir, log, jobs):
    """the verilator steps of the unit's own make rules, with the runner's share of jobs"""
    recipe = subprocess.run(["make", "--no-print-directory", "-n", "test-" + unit], cwd=workdir,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, env=cache_env(workdir))
    lines = recipe.stdout.replace("\\\n", " ").splitlines()
    commands = [l for l in lines if re.match(r"^\s*(verilator|mkdir)\s", l)]
    if recipe.returncode != 0 or not any(re.match(r"^\s*verilator\s", l) for l in commands):
        with open(log, "a") as f:
            f.write(recipe.stdout)
        if recipe.returncode:
            return "build error"
        return "build error, no verilator command in the rules of test-" + unit
    script = "set -e\n" + "\n".join(re.sub(r" -j \d+", " -j %d" % jobs, l) for l in commands) + "\n"
    return build(["bash", "-c", script], workdir, log)


def run_test(test, workdir, log, timeout):
    """'pass', 'fail' or 'time-out'"""
    name, seed = test.split("/")
    if name in UNIT_TESTS:
        code = run(["make", "--no-print-directory", "test-" + name, "%s_SEED=%s" % (name.upper(), seed)],
                   workdir, log, timeout, cache_env(workdir))
        return "time-out" if code is None else "pass" if code == 0 else "fail"
    code = run([os.path.join(workdir, "Vtb"), "+test=" + name, "+seed=" + seed], workdir, log, timeout)
    if code is None:
        return "time-out"
    summary = [l for l in open(log, errors="replace").read().splitlines() if l.startswith(("PASS ", "FAIL "))]
    return "pass" if code == 0 and summary and summary[-1].startswith("PASS ") else "fail"


# proofs

def prove_eqy(row, workdir, log):
    top = re.match(r"eqy (\w+):", row["note"]).group(1)
    config = os.path.join(workdir, "proof.eqy")
    with open(config, "w") as f:
        for side, root in (("gold", SOURCE), ("gate", workdir)):
            files = os.path.join(workdir, side + ".f")
            with open(files, "w") as listing:
                for line in open(os.path.join(SOURCE, "rtl", "eul.f")):
                    listing.write(line.replace("+incdir+rtl", "+incdir+" + os.path.join(root, "rtl"))
                                  .replace("rtl/", os.path.join(root, "rtl") + "/"))
            f.write("[%s]\nread_slang -DSYNTHESIS -f %s --top %s\nprep -top %s\n\n" % (side, files, top, top))
        # one partition for each matched net instead of one for each of its bits, a fiftieth of the runs
        # not the sat strategy of eqy, which sets the first state of the gold registers undefined and also
        # requires it defined, so a partition that holds a register has no model and always passes
        # k-induction of two steps: a partition that needs a longer induction fails, it never passes
        f.write("[partition *]\nmerge * \\0\n\n[strategy sby]\nuse sby\nengine smtbmc bitwuzla\ndepth 2\n")
    code = run(["eqy", "-f", "-j", "1", "-d", os.path.join(workdir, "proof"), config], workdir, log, PROOF_TIMEOUT)
    if code is None:
        return "proof time-out"
    text = open(log, errors="replace").read()
    return "equivalent" if code == 0 and "Successfully proved designs equivalent" in text else "proof failed"


def prove_sby(row, workdir, log):
    """miter dv/mutants/<name>.sby with the mutated unit renamed <unit>_gate"""
    name = re.match(r"sby (\w+):", row["note"]).group(1)
    unit = os.path.splitext(os.path.basename(row["file"]))[0]
    gate = os.path.join(workdir, unit + "_gate.sv")
    text, count = re.subn(r"\bmodule\s+%s\b" % unit, "module %s_gate" % unit,
                          open(os.path.join(workdir, row["file"])).read())
    if count != 1:
        return "proof failed"
    open(gate, "w").write(text)
    config = os.path.join(workdir, name + ".sby")
    section, tasks = "", 0
    with open(config, "w") as out:
        for line in open(os.path.join(ROOT, "dv", "mutants", name + ".sby")):
            stripped = line.strip()
            if stripped.startswith("["):
                section = stripped
            elif section == "[files]" and stripped and not stripped.startswith("#"):
                line = os.path.join(SOURCE if stripped.startswith("rtl/") else ROOT, stripped) + "\n"
            elif section == "[tasks]" and stripped and not stripped.startswith("#"):
                tasks += 1
            out.write(line)
        out.write("%s_gate.sv %s\n" % (unit, gate))
    code = run(["sby", "-f", "-j", "1", config], workdir, log, PROOF_TIMEOUT)
    if code is None:
        return "proof time-out"
    # every task must pass, and a file without tasks has one
    done = re.findall(r"\] DONE \((\w+), rc=(\d+)\)", open(log, errors="replace").read())
    passed = all(d == ("PASS", "0") for d in done) and len(done) >= max(1, tasks)
    return "equivalent" if code == 0 and passed else "proof failed"


# scheduling

def is_proof(row):
    return row["note"].startswith(("eqy ", "sby "))


def kind_of(test):
    name = test.split("/")[0]
    return name if name in UNIT_TESTS else "harness"


def schedule(tasks, jobs):
    """run (name, needs, function) tasks on threads; a free thread takes the first task whose needs are done"""
    pending, done = list(tasks), set()
    ready = threading.Condition()

    def worker():
        while True:
            with ready:
                task = None
                while pending:
                    task = next((t for t in pending if t[1] <= done), None)
                    if task:
                        break
                    ready.wait()
                if not task:
                    return
                pending.remove(task)
            try:
                task[2]()
            finally:
                with ready:
                    done.add(task[0])
                    ready.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


def base_build(kind, jobs, errors):
    workdir = os.path.join(OUT, "base", kind)
    make_copy(workdir)
    log = os.path.join(workdir, "build.log")
    start = time.time()
    errors[kind] = build_harness(workdir, log, jobs) if kind == "harness" else build_unit(kind, workdir, log, jobs)
    say("base %-9s build %s (%.0f s)" % (kind, errors[kind] or "ok", time.time() - start))
    if kind == "harness" and not errors[kind]:
        blocks = all_blocks(workdir)
        held = sorted(set(blocks) - set(called_blocks(os.path.join(workdir, "obj"), blocks)))
        say("base harness  %d blocks, %s" % (len(blocks), "compiled into the top instead of called: " +
                                              ", ".join(held) if held else "the top calls every library"))


def base_test(test, timeout, errors, base):
    """a test that fails on the unmutated copy cannot judge a mutant"""
    kind = kind_of(test)
    if errors.get(kind, "not built"):
        base[test] = errors.get(kind, "not built")
        return
    workdir = os.path.join(OUT, "base", kind)
    start = time.time()
    outcome = run_test(test, workdir, os.path.join(workdir, test.replace("/", ".") + ".log"), timeout)
    base[test] = "" if outcome == "pass" else "fails unmutated (%s)" % outcome
    say("base %-9s test %-16s %s (%.0f s)" % (kind, test, outcome, time.time() - start))


def run_mutant(row, timeout, base):
    if not is_proof(row) and base.get(row["test"], "was not run"):
        return "not run", "test %s %s" % (row["test"], base.get(row["test"], "was not run"))
    workdir = os.path.join(OUT, row["id"])
    make_copy(workdir)
    log = os.path.join(workdir, "run.log")
    try:
        found = apply(row, workdir)
    except LookupError as gone:
        return "line gone", str(gone)
    if row["note"].startswith("eqy "):
        return prove_eqy(row, workdir, log), found
    if row["note"].startswith("sby "):
        return prove_sby(row, workdir, log), found
    kind = kind_of(row["test"])
    error = build_harness_mutant(row, workdir, log) if kind == "harness" else build_unit(kind, workdir, log, 1)
    if error:
        return error.split(",")[0], error
    outcome = run_test(row["test"], workdir, log, timeout)
    shutil.rmtree(os.path.join(workdir, "obj"), ignore_errors=True)
    shutil.rmtree(os.path.join(workdir, "build"), ignore_errors=True)
    return {"pass": "survived", "fail": "killed", "time-out": "time-out"}[outcome], found


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one test run, in seconds")
    ap.add_argument("--rows", help="run only these rows (ids separated by commas), for runs by hand")
    args = ap.parse_args()

    for tool in TOOLS:
        if not shutil.which(tool):
            sys.exit("mutants: %s is not on PATH" % tool)
    rows = read_table()
    active = [r for r in rows if not r["note"].startswith("removed")]
    removed = len(rows) - len(active)
    if args.rows:
        wanted = set(args.rows.split(","))
        unknown = wanted - set(r["id"] for r in active)
        if unknown:
            sys.exit("mutants: no active row %s" % ", ".join(sorted(unknown)))
        active = [r for r in active if r["id"] in wanted]
    for row in active:
        if not re.fullmatch(r"[a-z_0-9]+/\d+", row["test"]):
            sys.exit("mutants: %s names no test" % row["id"])

    # every copy of the run comes from one snapshot of rtl/
    os.makedirs(OUT, exist_ok=True)
    shutil.rmtree(SOURCE, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(SOURCE, "rtl"))
    try:
        block_units.update(write_blocks())
    except RuntimeError as error:
        sys.exit("mutants: %s" % error)

    start = time.time()
    errors, base, results = {}, {}, {}

    def judge(row):
        began = time.time()
        try:
            status, note = run_mutant(row, args.timeout, base)
        except Exception as error:  # a fault of the runner shows as a row that did not run
            status, note = "not run", "runner error: %s" % error
        took = time.time() - began
        if status == "survived" and row["note"].startswith("waived"):
            status, note = "waived", row["note"]
        results[row["id"]] = status
        say("%-4s %-9s %-22s %-10s %-7s %-14s %4.0f s%s" % (
            row["id"], status, "%s:%s" % (os.path.basename(row["file"]), row["line"]), row["operator"],
            row["class"], row["test"], took, "  " + note if note else ""))

    # every top-level mutant waits for the base harness build, so it starts first with every job,
    # and the short top-level mutants come last
    tests = set(r["test"] for r in active if not is_proof(r))
    kinds = sorted(set(kind_of(t) for t in tests), key=lambda k: (k != "harness", k))
    units = unit_files()
    tasks = [("build:" + k, set(), lambda k=k: base_build(k, args.jobs, errors)) for k in kinds[:1]]
    tasks += [("row:" + r["id"], set(), lambda r=r: judge(r)) for r in active if is_proof(r)]
    tasks += [("build:" + k, set(), lambda k=k: base_build(k, args.jobs, errors)) for k in kinds[1:]]
    tasks += [("test:" + t, {"build:" + kind_of(t)}, lambda t=t: base_test(t, args.timeout, errors, base))
              for t in sorted(tests, key=lambda t: (kind_of(t) == "harness", t))]
    others = sorted((r for r in active if not is_proof(r)),
                    key=lambda r: (kind_of(r["test"]) == "harness", units.get(r["file"]) != "eul_lnk"))
    tasks += [("row:" + r["id"], {"test:" + r["test"]}, lambda r=r: judge(r)) for r in others]
    schedule(tasks, args.jobs)

    # a row that never reported counts as not run
    statuses = [results.get(r["id"], "not run") for r in active]
    order = ["killed", "equivalent", "survived", "waived"]
    parts = ["%d %s" % (statuses.count(s), s) for s in order]
    parts += ["%d %s" % (statuses.count(s), s) for s in sorted(set(statuses) - set(order))]
    say("%s; %d removed from the table; %.0f s" % (", ".join(parts), removed, time.time() - start))
    waivers = sum(1 for r in rows if r["note"].startswith("waived"))
    if waivers > 2:
        say("mutants: %d rows are waived, at most two may be" % waivers)
        return 1
    return 1 if any(s not in ("killed", "equivalent", "waived") for s in statuses) else 0


if __name__ == "__main__":
    sys.exit(main())
