#!/usr/bin/env python3
"""Apply every mutant of the table to a copy of rtl/ and run its test.

A mutant is killed when its test fails, the cycle watchdog included. A build
error, a wall-clock time-out, a line that is gone or a test that fails on the
unmutated copy is never a kill.
"""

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
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "test", "note"]
UNIT_TESTS = ("srt", "egc", "gdl", "lnk")
LINKED = ("dv", "include", "syn", "Makefile")

# every copy of rtl/ is taken from one snapshot, made when the run starts
SOURCE = ROOT

# the wrappers and the top that name them, made from the snapshot, and the unit of each block
BLOCKS = os.path.join(ROOT, "build", "mutants", "blocks")
BLOCK_UNITS = {}

# the units, as labelled in rtl/eul.f
UNITS = ["eul_lnk", "eul_cal", "eul_egc", "eul_jet", "eul_sum", "eul_muo",
         "eul_srt", "eul_trk", "eul_gdl", "eul_tcs", "eul_daq", "eul_csr"]

# The harness verilates each of these units as a hierarchical block of its own, so a mutant
# rebuilds its block only and links the base build's libraries for the rest. Verilator 5.052
# gives a block with parameters a library that the top never calls and compiles the unit into
# the top instead, so each instance of a unit with parameters is wrapped in a generated module
# without parameters, and that wrapper is the block (see write_blocks).
HIER_UNITS = ["eul_lnk", "eul_cal", "eul_egc", "eul_jet", "eul_sum", "eul_muo", "eul_srt", "eul_trk",
              "eul_gdl", "eul_tcs", "eul_daq", "eul_csr"]
VERILATE = ["verilator", "--cc", "--build", "--hierarchical", "--no-timing", "--assert",
            "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
            "--top-module", "eul_top", "--prefix", "Vdut", "-Mdir", "obj"]
CXXFLAGS = ["-std=c++17", "-O2"]

print_lock = threading.Lock()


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


def run(cmd, cwd, log, timeout, env=None):
    """exit code, or None on a wall-clock time-out"""
    with open(log, "a") as out:
        out.write("$ " + " ".join(cmd) + "\n")
        out.flush()
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=env,
                                start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            end_session(proc)
            return None


def end_session(proc):
    """stop a timed-out command and everything it started, engines in their own groups too"""
    try:
        os.killpg(proc.pid, signal.SIGTERM)
    except OSError:
        pass
    try:
        proc.wait(timeout=30)
    except subprocess.TimeoutExpired:
        pass
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            stat = open("/proc/%s/stat" % entry).read()
        except OSError:
            continue
        if int(stat.rsplit(")", 1)[1].split()[3]) == proc.pid:
            try:
                os.kill(int(entry), signal.SIGKILL)
            except OSError:
                pass
    proc.wait()


def cache_env(args, workdir):
    env = dict(os.environ)
    env["OBJCACHE"] = "ccache"
    env["CCACHE_DIR"] = args.cache
    env["CCACHE_BASEDIR"] = workdir
    env["CCACHE_NOHASHDIR"] = "1"
    env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    env["MAKEFLAGS"] = ""
    return env


def make_copy(workdir):
    if os.path.exists(workdir):
        shutil.rmtree(workdir)
    os.makedirs(workdir)
    shutil.copytree(os.path.join(SOURCE, "rtl"), os.path.join(workdir, "rtl"))
    for name in LINKED:
        os.symlink(os.path.join(ROOT, name), os.path.join(workdir, name))


def apply(row, workdir):
    """mutate the copy; returns a note, or raises LookupError when the line is gone"""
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


class Harness:
    """testbench objects, compiled once and linked with every build of the design"""

    def __init__(self, args):
        self.args = args
        self.dir = os.path.join(args.out, "tb")
        self.lock = threading.Lock()
        self.objects = None

    def build(self, log):
        with self.lock:
            if self.objects is not None:
                return self.objects
            os.makedirs(self.dir, exist_ok=True)
            sources = [s for s in sorted(glob.glob(os.path.join(ROOT, "dv", "tb", "*.cpp")))
                       if os.path.basename(s) not in ("dut_model.cpp", "dut_rtl.cpp")]
            sources += [s for s in sorted(glob.glob(os.path.join(ROOT, "dv", "model", "*.cpp")))
                        if not re.search(r"^int main", open(s).read(), re.M)]
            vroot = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], stdout=subprocess.PIPE,
                                   text=True, check=True).stdout.strip()
            self.include = ["-I" + os.path.join(ROOT, d) for d in ("dv/model", "include", "dv/tb")]
            self.include += ["-I" + os.path.join(vroot, "include"), "-I" + os.path.join(vroot, "include", "vltstd")]
            objects = []
            env = cache_env(self.args, ROOT)
            for source in sources:
                obj = os.path.join(self.dir, os.path.basename(source)[:-4] + ".o")
                code = run(["ccache", "g++"] + CXXFLAGS + self.include + ["-c", source, "-o", obj],
                           ROOT, log, self.args.build_timeout, env)
                if code != 0:
                    self.objects = []
                    return self.objects
                objects.append(obj)
            self.objects = objects
            return self.objects


def write_blocks(directory):
    """parameterless wrappers of the unit instances of eul_top that have parameters, a copy of
    eul_top whose instances name them, and a file list with that copy in place of eul_top

    A wrapper has the ports of its instance, typed as slang elaborates them, and passes on the
    parameter list of the instance in eul_top word for word, so Verilator elaborates the same
    unit as in rtl/. Returns the unit of every block.
    """
    if os.path.exists(directory):
        shutil.rmtree(directory)
    os.makedirs(directory)
    ast_file = os.path.join(directory, "ast.json")
    with open(os.path.join(directory, "slang.log"), "w") as log:
        code = subprocess.run(["slang", "-q", "-f", "rtl/eul.f", "--top", "eul_top", "--ast-json", ast_file],
                              cwd=SOURCE, stdout=log, stderr=subprocess.STDOUT).returncode
    if code != 0:
        raise RuntimeError("slang failed on the snapshot, see %s" % os.path.join(directory, "slang.log"))
    design = json.load(open(ast_file))["design"]
    os.remove(ast_file)
    top = next((m for m in design["members"] if m.get("kind") == "Instance" and m["name"] == "eul_top"), None)
    if top is None:
        raise RuntimeError("no eul_top in the AST of the snapshot")
    instances = [m for m in top["body"]["members"] if m.get("kind") == "Instance"]

    top_text = open(os.path.join(SOURCE, "rtl", "eul_top.sv")).read()
    imports = "".join("  import %s::*;\n" % p for p in re.findall(r"^\s*import\s+(\w+)::\*\s*;",
                                                                  strip_comments(top_text), re.M))
    units, wrappers = {}, []
    for instance in instances:
        unit = instance["body"]["name"]
        if unit not in HIER_UNITS:
            continue
        members = instance["body"]["members"]
        if not any(m.get("kind") == "Parameter" and not m.get("isLocal") for m in members):
            units[unit] = unit
            continue

        # ports with the package types of the AST
        block = "eul_%s_block" % re.sub(r"^u_", "", instance["name"])
        ports = []
        for member in members:
            if member.get("kind") != "Port":
                continue
            kind = re.sub(r"^\d+ ", "", member["type"])
            if not re.fullmatch(r"(\w+::\w+|logic|bit)( signed)?(\[\d+:\d+\])*", kind):
                raise RuntimeError("port %s of %s has the type %s, which has no name outside the unit"
                                   % (member["name"], instance["name"], kind))
            direction = {"In": "input", "Out": "output", "InOut": "inout"}[member["direction"]]
            ports.append("    %-6s %s %s" % (direction, kind, member["name"]))

        # the instance in eul_top names the wrapper, which takes its parameter list
        pattern = re.compile(r"^(\s*)%s\s*(#\s*\([^;]*?\)\s*)?(%s\s*\()" % (unit, instance["name"]), re.M | re.S)
        found = pattern.findall(top_text)
        if len(found) != 1:
            raise RuntimeError("instance %s found %d times in eul_top.sv" % (instance["name"], len(found)))
        top_text = pattern.sub(lambda m: "%s%s %s" % (m.group(1), block, m.group(3)), top_text)
        params = found[0][1].strip()
        wrappers.append("module %s\n%s(\n%s\n);\n\n  %s %s%s (.*);\n\nendmodule\n" % (
            block, imports, ",\n".join(ports), unit, params + " " if params else "", instance["name"]))
        units[block] = unit

    missing = set(HIER_UNITS) - set(units.values())
    if missing:
        raise RuntimeError("no instance of %s in eul_top" % ", ".join(sorted(missing)))
    with open(os.path.join(directory, "eul_blocks.sv"), "w") as f:
        f.write("// written by dv/mutants/run.py\n\n" + "\n".join(wrappers))
    with open(os.path.join(directory, "eul_top.sv"), "w") as f:
        f.write(top_text)
    with open(os.path.join(directory, "eul.f"), "w") as f:
        for line in open(os.path.join(SOURCE, "rtl", "eul.f")):
            if line.strip() == "rtl/eul_top.sv":
                line = "blocks/eul_blocks.sv\nblocks/eul_top.sv\n"
            f.write(line)
    return units


def write_hier_config(workdir):
    """the blocks, their wrappers and the top that names them, in the build's own folder"""
    target = os.path.join(workdir, "blocks")
    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(BLOCKS, target)
    with open(os.path.join(workdir, "hier.vlt"), "w") as f:
        f.write("`verilator_config\n")
        for block in BLOCK_UNITS:
            f.write('hier_block -module "%s"\n' % block)


def link_harness(args, harness, workdir, log, libraries, top_dir=None):
    """the testbench, the top's objects (the base build's unless given) and the block libraries

    The top's own objects are linked one by one, never the archive that Verilator merges
    them into, because that archive holds a copy of every block library.
    """
    env = cache_env(args, workdir)
    objects = harness.build(log)
    if not objects:
        return "build error in the testbench"
    base = os.path.join(args.out, "base", "harness", "obj")
    top_dir = top_dir or base
    top = sorted(glob.glob(os.path.join(top_dir, "Vdut*.o")))
    if not top:
        return "build error, no objects of the top"
    code = run(["g++", "-o", os.path.join(workdir, "Vtb"), os.path.join(top_dir, "dut_rtl.o")] + objects + top
               + libraries + [os.path.join(base, "libverilated.a"), "-lpthread"],
               workdir, log, args.build_timeout, env)
    if code != 0:
        return "build error" if code is not None else "build time-out"
    return ""


def compile_glue(args, harness, workdir, log):
    obj = os.path.join(workdir, "obj")
    code = run(["ccache", "g++"] + CXXFLAGS + harness.include + ["-I" + obj, "-c",
               os.path.join(ROOT, "dv", "tb", "dut_rtl.cpp"), "-o", os.path.join(obj, "dut_rtl.o")],
               workdir, log, args.build_timeout, cache_env(args, workdir))
    if code != 0:
        return "build error" if code is not None else "build time-out"
    return ""


def build_harness(args, harness, workdir, log, jobs):
    """the whole hierarchical build; the base build links it as every mutant does"""
    env = cache_env(args, workdir)
    write_hier_config(workdir)
    cmd = VERILATE + ["-j", str(jobs), "hier.vlt", "-f", "blocks/eul.f"]
    code = run(cmd, workdir, log, args.build_timeout, env)
    if code is None:
        return "build time-out"
    if code != 0:
        return "build error"
    objects = harness.build(log)
    if not objects:
        return "build error in the testbench"
    obj = os.path.join(workdir, "obj")
    error = compile_glue(args, harness, workdir, log)
    if error:
        return error
    blocks = hier_blocks(workdir)
    if not blocks or not os.path.exists(os.path.join(obj, "libverilated.a")):
        return "build error, no hierarchical blocks or no libverilated.a in the build"
    libraries = [block_library(workdir, b) for bs in blocks.values() for b in bs]
    missing = [l for l in libraries if not os.path.exists(l)]
    if missing:
        return "build error, %s missing" % os.path.basename(missing[0])
    return link_harness(args, harness, workdir, log, libraries)


def hier_blocks(workdir):
    """hierarchical blocks of each unit, from the top's Verilator arguments"""
    blocks = {}
    args_file = os.path.join(workdir, "obj", "Vdut__hierMkArgs.f")
    if not os.path.exists(args_file):
        return blocks
    for line in open(args_file):
        found = re.match(r"--hierarchical-block (\w+),(\w+)", line.strip())
        if found:
            blocks.setdefault(BLOCK_UNITS.get(found.group(1), found.group(1)), []).append(found.group(2))
    return blocks


@functools.lru_cache(maxsize=None)
def top_code(obj):
    """the top's generated code in a finished build, read once per build"""
    return "".join(open(f, errors="replace").read() for f in sorted(glob.glob(os.path.join(obj, "Vdut*.cpp"))))


def called_blocks(obj, blocks):
    """the blocks whose library the top's generated code calls"""
    code = top_code(obj)
    return [b for b in blocks if "%s_protectlib_create" % b in code]


def block_library(workdir, block):
    return os.path.join(workdir, "obj", "V" + block, "lib%s.a" % block)


def strip_comments(text):
    return re.sub(r"//[^\n]*|/\*.*?\*/", " ", text, flags=re.S)


def unit_files():
    """unit of every source of rtl/eul.f, from the labels of its groups; the shared files and the top have none"""
    units, unit = {}, None
    for line in open(os.path.join(SOURCE, "rtl", "eul.f")):
        line = line.strip()
        label = re.match(r"//\s*(eul_\w+)\s*$", line)
        if label:
            unit = label.group(1) if label.group(1) in UNITS else None
        elif line.startswith("rtl/"):
            text = strip_comments(open(os.path.join(SOURCE, line)).read())
            declared = re.findall(r"^\s*module\s+(\w+)", text, re.M)
            units[line] = None if "eul_top" in declared else unit
    return units


def mutated_blocks(row, base_dir):
    """the blocks of the unit that holds the mutated file (none when the top holds the unit),
    or None when a whole build is needed

    A file belongs to the unit whose group lists it in rtl/eul.f. Its modules and packages
    must not be named in any source outside that unit, except for the unit itself in the
    top, or another block could hold a copy of the mutated code.
    """
    units = unit_files()
    unit = units.get(row["file"])
    if not unit:
        return None
    names = re.findall(r"^\s*(?:module|package|interface)\s+(\w+)", strip_comments(
        open(os.path.join(SOURCE, row["file"])).read()), re.M)
    for path, owner in units.items():
        if owner == unit:
            continue
        text = strip_comments(open(os.path.join(SOURCE, path)).read())
        for name in names:
            if name == unit and owner is None and "eul_top" in re.findall(r"^\s*module\s+(\w+)", text, re.M):
                continue
            if re.search(r"\b%s\b" % name, text):
                return None
    return hier_blocks(base_dir).get(unit, [])


def digest(paths):
    result = {}
    for path in paths:
        with open(path, "rb") as f:
            result[os.path.basename(path)] = hashlib.sha256(f.read()).hexdigest()
    return result


def generated(directory, patterns):
    return digest(p for pattern in patterns for p in glob.glob(os.path.join(directory, pattern)))


def note(log, text):
    with open(log, "a") as f:
        f.write("mutants: %s\n" % text)


def interface(wrapper):
    """the wrapper of a block without its cost hints, which only the scheduling of several threads reads"""
    return [l for l in open(wrapper) if not l.startswith("profile_data ")]


def build_harness_mutant(args, harness, row, workdir, log, jobs):
    """verilate and compile what holds the mutated unit, and link the base build's rest

    A block that the top calls through its library is verilated and compiled on its own. A
    unit that the top holds itself takes the top again, against the base build's wrappers of
    every block. A part whose generated C++ or objects equal the base build's is linked from
    the base. If no part changed, or the binary equals the base build's, the mutated line did
    not reach the binary and the mutant is not run. A changed block interface takes a whole
    build.
    """
    base_dir = os.path.join(args.out, "base", "harness")
    base_obj = os.path.join(base_dir, "obj")
    obj = os.path.join(workdir, "obj")
    blocks = mutated_blocks(row, base_dir)
    if blocks is None:
        note(log, "%s is not inside one unit, so the whole harness is built" % row["file"])
        return build_harness(args, harness, workdir, log, jobs)
    called = called_blocks(base_obj, blocks)
    in_top = not blocks or len(called) < len(blocks)
    env = cache_env(args, workdir)
    write_hier_config(workdir)
    os.makedirs(obj, exist_ok=True)
    changed = []
    for block in called:
        prefix = "V" + block
        arguments = os.path.join("obj", prefix + "__hierMkArgs.f")
        shutil.copy(os.path.join(base_dir, arguments), os.path.join(workdir, arguments))
        code = run(["verilator", "-f", arguments], workdir, log, args.build_timeout, env)
        if code is None:
            return "build time-out"
        if code != 0:
            return "build error"
        if interface(os.path.join(obj, prefix, block + ".sv")) != interface(os.path.join(base_obj, prefix,
                                                                                     block + ".sv")):
            note(log, "the interface of %s changed, so the whole harness is built" % block)
            shutil.rmtree(obj)
            return build_harness(args, harness, workdir, log, jobs)
        if generated(os.path.join(obj, prefix), ["*.cpp", "*.h"]) == generated(os.path.join(base_obj, prefix),
                                                                              ["*.cpp", "*.h"]):
            note(log, "%s generates the same C++ as in the base build" % block)
            continue
        code = run(["make", "-C", os.path.join(obj, prefix), "-f", prefix + ".mk", "-j", str(jobs),
                    "VM_PREFIX=" + prefix], workdir, log, args.build_timeout, env)
        if code is None:
            return "build time-out"
        if code != 0 or not os.path.exists(block_library(workdir, block)):
            return "build error"
        if generated(os.path.join(obj, prefix), ["*.o"]) == generated(os.path.join(base_obj, prefix), ["*.o"]):
            note(log, "%s compiles to the same objects as in the base build" % block)
            continue
        changed.append(block)

    top_dir = None
    if in_top:
        # the top again, against the base build's wrappers of every block
        shutil.copy(os.path.join(base_obj, "Vdut__hierMkArgs.f"), obj)
        for bs in hier_blocks(base_dir).values():
            for block in bs:
                os.makedirs(os.path.join(obj, "V" + block), exist_ok=True)
                shutil.copy(os.path.join(base_obj, "V" + block, block + ".sv"), os.path.join(obj, "V" + block))
        with open(os.path.join(obj, "Vdut_hier.mk"), "w") as f:
            f.write("# the blocks are linked from the base build\n")
        code = run(["verilator", "-f", os.path.join("obj", "Vdut__hierMkArgs.f")], workdir, log,
                   args.build_timeout, env)
        if code is None:
            return "build time-out"
        if code != 0:
            return "build error"
        if generated(obj, ["Vdut*.cpp", "Vdut*.h"]) == generated(base_obj, ["Vdut*.cpp", "Vdut*.h"]):
            note(log, "the top generates the same C++ as in the base build")
        else:
            targets = [os.path.basename(c)[:-4] + ".o" for c in glob.glob(os.path.join(obj, "Vdut*.cpp"))]
            code = run(["make", "-C", obj, "-f", "Vdut.mk", "-j", str(jobs)] + sorted(targets), workdir, log,
                       args.build_timeout, env)
            if code is None:
                return "build time-out"
            if code != 0:
                return "build error"
            error = compile_glue(args, harness, workdir, log)
            if error:
                return error
            if generated(obj, ["Vdut*.o"]) == generated(base_obj, ["Vdut*.o"]):
                note(log, "the top compiles to the same objects as in the base build")
            else:
                top_dir = obj
                changed.append("the top")

    if not changed:
        return "not run, the mutated line leaves the build as in the base build"
    note(log, "rebuilt %s, the rest comes from the base build" % ", ".join(changed))
    libraries = []
    for bs in hier_blocks(base_dir).values():
        for block in bs:
            libraries.append(block_library(workdir if block in changed else base_dir, block))
    error = link_harness(args, harness, workdir, log, libraries, top_dir)
    if error:
        return error
    if digest([os.path.join(workdir, "Vtb")]) == digest([os.path.join(base_dir, "Vtb")]):
        return "not run, the mutant's binary equals the base build's"
    return ""


def build_unit(args, unit, workdir, log, jobs):
    """the unit testbench's own rules, with its compile jobs cut to the runner's share"""
    env = cache_env(args, workdir)
    recipe = subprocess.run(["make", "--no-print-directory", "-n", "test-" + unit], cwd=workdir,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, env=env)
    if recipe.returncode != 0:
        with open(log, "a") as f:
            f.write(recipe.stdout)
        return "build error"
    lines = recipe.stdout.replace("\\\n", " ").splitlines()
    commands = [l for l in lines if re.match(r"^\s*(verilator|mkdir)\s", l)]
    if not any(re.match(r"^\s*verilator\s", l) for l in commands):
        with open(log, "a") as f:
            f.write(recipe.stdout)
        return "build error, no verilator command in the rules of test-" + unit
    script = "set -e\n" + "\n".join(re.sub(r" -j \d+", " -j %d" % jobs, l) for l in commands) + "\n"
    code = run(["bash", "-c", script], workdir, log, args.build_timeout, env)
    if code is None:
        return "build time-out"
    return "" if code == 0 else "build error"


def run_test(args, test, workdir, log):
    """'pass', 'fail' or 'time-out'"""
    name, seed = test.split("/")
    if name in UNIT_TESTS:
        cmd = ["make", "--no-print-directory", "test-" + name, "%s_SEED=%s" % (name.upper(), seed)]
        code = run(cmd, workdir, log, args.timeout, cache_env(args, workdir))
        if code is None:
            return "time-out"
        return "pass" if code == 0 else "fail"
    code = run([os.path.join(workdir, "Vtb"), "+test=" + name, "+seed=" + seed], workdir, log, args.timeout)
    if code is None:
        return "time-out"
    text = open(log, errors="replace").read()
    summary = [l for l in text.splitlines() if l.startswith(("PASS ", "FAIL "))]
    return "pass" if code == 0 and summary and summary[-1].startswith("PASS ") else "fail"


def prove(args, row, workdir, log):
    """'equivalent', 'proof failed' or 'proof time-out', from eqy on the unit named in the note"""
    top = re.match(r"eqy (\w+):", row["note"]).group(1)
    lists = {}
    for side, base in (("gold", SOURCE), ("gate", workdir)):
        lists[side] = os.path.join(workdir, side + ".f")
        with open(lists[side], "w") as f:
            for line in open(os.path.join(SOURCE, "rtl", "eul.f")):
                f.write(line.replace("+incdir+rtl", "+incdir+" + os.path.join(base, "rtl"))
                        .replace("rtl/", os.path.join(base, "rtl") + "/"))
    config = os.path.join(workdir, "proof.eqy")
    with open(config, "w") as f:
        for side in ("gold", "gate"):
            f.write("[%s]\nread_slang -DSYNTHESIS -f %s --top %s\nprep -top %s\n\n" % (side, lists[side], top, top))
        # one partition for each matched net instead of one for each of its bits: the same
        # proof, with a fiftieth of the yosys runs
        f.write("[partition *]\nmerge * \\0\n\n[strategy sat]\nuse sat\ndepth 10\n")
    code = run(["eqy", "-f", "-j", str(args.build_jobs), "-d", os.path.join(workdir, "proof"), config],
               workdir, log, args.proof_timeout)
    if code is None:
        return "proof time-out"
    text = open(log, errors="replace").read()
    return "equivalent" if code == 0 and "Successfully proved designs equivalent" in text else "proof failed"


def prove_sby(args, row, workdir, log):
    """'equivalent', 'proof failed' or 'proof time-out', from the SymbiYosys miter named in the note

    The harness dv/mutants/<name>.sv instantiates the unit of rtl/ as gold and the mutated copy,
    renamed <unit>_gate, as gate; dv/mutants/<name>.sby lists the files from the top of the
    repository, and the runner adds the gate.
    """
    name = re.match(r"sby (\w+):", row["note"]).group(1)
    unit = os.path.splitext(os.path.basename(row["file"]))[0]
    gate = os.path.join(workdir, unit + "_gate.sv")
    text = open(os.path.join(workdir, row["file"])).read()
    text, count = re.subn(r"\bmodule\s+%s\b" % unit, "module %s_gate" % unit, text)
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
    code = run(["sby", "-f", "-j", str(args.build_jobs), config], workdir, log, args.proof_timeout)
    if code is None:
        return "proof time-out"
    # every task of the configuration must end in PASS (a file without tasks has one)
    done = re.findall(r"\] DONE \((\w+), rc=(\d+)\)", open(log, errors="replace").read())
    passed = all(d == ("PASS", "0") for d in done) and len(done) >= max(1, tasks)
    return "equivalent" if code == 0 and passed else "proof failed"


def is_proof(row):
    return row["note"].startswith(("eqy ", "sby "))


def kind_of(test):
    name = test.split("/")[0]
    return name if name in UNIT_TESTS else "harness"


def unit_of(row):
    return unit_files().get(row["file"]) or ""


def schedule(tasks, jobs):
    """run (name, needs, function) tasks on jobs threads, each as soon as its needs are done

    The list is in order of priority, so a free thread takes the first task whose needs are met.
    """
    pending = list(tasks)
    done = set()
    names = set(t[0] for t in tasks)
    for name, needs, _ in tasks:
        if not needs <= names:
            raise ValueError("task %s needs an unknown task" % name)
    ready = threading.Condition()

    def worker():
        while True:
            with ready:
                while True:
                    task = next((t for t in pending if t[1] <= done), None)
                    if task or not pending:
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


def base_build(args, harness, kind, errors):
    workdir = os.path.join(args.out, "base", kind)
    make_copy(workdir)
    start = time.time()
    if kind == "harness":
        error = build_harness(args, harness, workdir, os.path.join(workdir, "build.log"), args.jobs)
    else:
        error = build_unit(args, kind, workdir, os.path.join(workdir, "build.log"), args.jobs)
    errors[kind] = error
    say("base %-9s build %s (%.0f s)" % (kind, error or "ok", time.time() - start))
    if kind == "harness" and not error:
        blocks = [b for bs in hier_blocks(workdir).values() for b in bs]
        inlined = sorted(set(blocks) - set(called_blocks(os.path.join(workdir, "obj"), blocks)))
        say("base harness  %d blocks, %s" % (len(blocks), "the top calls every library" if not inlined else
                                               "compiled into the top instead of called: " + ", ".join(inlined)))


def base_test(args, test, errors, results):
    """the unmutated copy must pass every named test, or no mutant of that test can be judged"""
    kind = kind_of(test)
    if errors.get(kind, "not built"):
        results[test] = errors.get(kind, "not built")
        return
    workdir = os.path.join(args.out, "base", kind)
    start = time.time()
    outcome = run_test(args, test, workdir, os.path.join(workdir, test.replace("/", ".") + ".log"))
    results[test] = "" if outcome == "pass" else "fails unmutated (%s)" % outcome
    say("base %-9s test %-16s %s (%.0f s)" % (kind, test, outcome, time.time() - start))


def run_mutant(args, harness, row, base):
    workdir = os.path.join(args.out, row["id"])
    start = time.time()
    if not is_proof(row) and base.get(row["test"], "was not run"):
        return "not run", "test %s %s" % (row["test"], base.get(row["test"], "was not run")), 0.0
    make_copy(workdir)
    log = os.path.join(workdir, "run.log")
    try:
        note = apply(row, workdir)
    except LookupError as gone:
        return "line gone", str(gone), time.time() - start
    if row["note"].startswith("eqy "):
        return prove(args, row, workdir, log), note, time.time() - start
    if row["note"].startswith("sby "):
        return prove_sby(args, row, workdir, log), note, time.time() - start
    kind = kind_of(row["test"])
    if kind == "harness":
        error = build_harness_mutant(args, harness, row, workdir, log, args.build_jobs)
    else:
        error = build_unit(args, kind, workdir, log, args.build_jobs)
    if error:
        return error.split(",")[0], error, time.time() - start
    outcome = run_test(args, row["test"], workdir, log)
    status = {"pass": "survived", "fail": "killed", "time-out": "time-out"}[outcome]
    if not args.keep:
        shutil.rmtree(os.path.join(workdir, "obj"), ignore_errors=True)
        shutil.rmtree(os.path.join(workdir, "build"), ignore_errors=True)
    return status, note, time.time() - start


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--jobs", type=int, default=int(os.environ.get("MUTANT_JOBS", "2")))
    ap.add_argument("--build-jobs", type=int, default=1, help="compile jobs of one build")
    ap.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one test run, in seconds")
    ap.add_argument("--build-timeout", type=int, default=3600)
    ap.add_argument("--proof-timeout", type=int, default=3600, help="wall-clock limit of one proof, in seconds")
    ap.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    ap.add_argument("--cache", default=os.path.join(ROOT, "build", "ccache"))
    ap.add_argument("--only", default="", help="comma-separated ids")
    ap.add_argument("--keep", action="store_true", help="keep the build of every mutant")
    args = ap.parse_args()
    args.out = os.path.abspath(args.out)
    args.cache = os.path.abspath(args.cache)

    for tool in ("verilator", "slang", "ccache", "g++", "make", "eqy", "sby", "yosys-smtbmc", "yosys-abc",
                 "bitwuzla", "yices-smt2"):
        if not shutil.which(tool):
            sys.exit("mutants: %s is not on PATH" % tool)

    rows = read_table()
    if args.only:
        wanted = set(args.only.split(","))
        rows = [r for r in rows if r["id"] in wanted]
        if len(rows) != len(wanted):
            sys.exit("mutants: unknown id in --only")
    active = [r for r in rows if not r["note"].startswith("removed")]
    removed = len(rows) - len(active)
    for row in active:
        if not re.fullmatch(r"[a-z_0-9]+/\d+", row["test"]):
            sys.exit("mutants: %s names no test" % row["id"])
    os.makedirs(args.out, exist_ok=True)
    global SOURCE, BLOCKS
    SOURCE = os.path.join(args.out, "source")
    if os.path.exists(SOURCE):
        shutil.rmtree(SOURCE)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(SOURCE, "rtl"))
    BLOCKS = os.path.join(args.out, "blocks")
    try:
        BLOCK_UNITS.update(write_blocks(BLOCKS))
    except RuntimeError as error:
        sys.exit("mutants: %s" % error)
    harness = Harness(args)

    start = time.time()
    tests = set(r["test"] for r in active if not is_proof(r))
    kinds = sorted(set(kind_of(t) for t in tests))
    errors, base, results = {}, {}, {}

    def judge(row):
        try:
            status, note, took = run_mutant(args, harness, row, base)
        except Exception as error:  # a runner fault must show as a mutant that did not run
            status, note, took = "not run", "runner error: %s" % error, 0.0
        if status == "survived" and row["note"].startswith("waived"):
            status = "waived"
            note = row["note"]
        results[row["id"]] = status
        say("%-4s %-9s %-22s %-10s %-7s %-14s %4.0f s%s" % (
            row["id"], status, "%s:%s" % (os.path.basename(row["file"]), row["line"]), row["operator"],
            row["class"], row["test"], took, "  " + note if note else ""))

    # The harness build is the longest step and every top-level mutant waits for it, so it
    # starts first with every job. The proofs, the unit testbenches and their mutants fill
    # the other thread meanwhile, and the top-level mutants come last, in short pieces that
    # keep both threads busy to the end. A proof runs on one thread.
    proofs = [r for r in active if is_proof(r)]
    builds = sorted(kinds, key=lambda k: k != "harness")
    tasks = [("build:" + k, set(), lambda k=k: base_build(args, harness, k, errors)) for k in builds[:1]]
    tasks += [("row:" + r["id"], set(), lambda r=r: judge(r)) for r in proofs]
    tasks += [("build:" + k, set(), lambda k=k: base_build(args, harness, k, errors)) for k in builds[1:]]
    tests_first = sorted(tests, key=lambda t: kind_of(t) == "harness")
    tasks += [("test:" + t, {"build:" + kind_of(t)}, lambda t=t: base_test(args, t, errors, base))
              for t in tests_first]
    others = [r for r in active if not is_proof(r)]
    others.sort(key=lambda r: (kind_of(r["test"]) == "harness", unit_of(r) != "eul_lnk"))
    tasks += [("row:" + r["id"], {"test:" + r["test"]}, lambda r=r: judge(r)) for r in others]
    schedule(tasks, args.jobs)

    counts = {}
    for status in results.values():
        counts[status] = counts.get(status, 0) + 1
    order = ["killed", "equivalent", "survived", "waived"]
    parts = ["%d %s" % (counts.get(s, 0), s) for s in order]
    parts += ["%d %s" % (counts[s], s) for s in sorted(counts) if s not in order]
    say("%s; %d removed from the table; %.0f s" % (", ".join(parts), removed, time.time() - start))
    waivers = sum(1 for r in rows if r["note"].startswith("waived"))
    if waivers > 2:
        say("mutants: %d rows are waived, at most two may be" % waivers)
        return 1
    failed = any(s not in ("killed", "equivalent", "waived") for s in results.values())
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
