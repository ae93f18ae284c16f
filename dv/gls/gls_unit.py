#!/usr/bin/env python3

import argparse
import json
import re
import sys

# control outputs that must be known after reset, by the name of the field or port
CONTROL = re.compile(r"(valid|ready|start|strobe|last|done|busy|ack|req|accept|slverr|resync|clear|clr|copy|swap)$")
# inputs pulsed on the crossing grid of the reset run
PULSED = re.compile(r"(start|strobe|valid|accept)$")
CYCLES_PER_XING = 10


def load_ast(path):
    with open(path) as f:
        return json.load(f)


def walk(node):
    if isinstance(node, dict):
        yield node
        for value in node.values():
            yield from walk(value)
    elif isinstance(node, list):
        for value in node:
            yield from walk(value)


def find_instance(ast, inst):
    for node in walk(ast["design"]):
        if node.get("kind") == "Instance" and node.get("name") == inst:
            return node
    sys.exit(f"error: no instance {inst} in the AST")


def instance_params(ast, inst):
    body = find_instance(ast, inst)["body"]
    params = []
    for member in body.get("members", []):
        if member.get("kind") == "Parameter" and not member.get("isLocal"):
            value = re.fullmatch(r"(\d+)'[sS]?[dD](\d+)", member["value"])
            if not value:
                sys.exit(f"error: parameter {member['name']} = {member['value']} is not a decimal number")
            params.append((member["name"], int(value.group(2))))
    return params


# packed types from their slang names


class Types:
    def __init__(self, ast):
        self.by_addr = {}
        for node in walk(ast):
            if node.get("kind") in ("TypeAlias", "EnumType") and "addr" in node:
                self.by_addr[str(node["addr"])] = node

    def parse(self, text):
        text = text.strip()
        dims = []
        base = text
        match = re.fullmatch(r"(.*?)((?:\[\d+:\d+\])*)", text, re.S)
        if match and not text.endswith("}"):
            base, dim_text = match.group(1), match.group(2)
            dims = [abs(int(a) - int(b)) + 1 for a, b in re.findall(r"\[(\d+):(\d+)\]", dim_text)]
        if base.startswith("struct packed{") or base.startswith("union packed{"):
            node = self.parse_struct(base)
        elif re.fullmatch(r"\d+ \S+", base):
            node = self.parse_ref(base.split()[0])
        elif re.fullmatch(r"(logic|bit|reg)( signed)?", base):
            node = {"width": 1}
        elif base in ("int", "integer"):
            node = {"width": 32}
        else:
            sys.exit(f"error: type {text} is not understood")
        for count in reversed(dims):
            node = {"width": node["width"] * count, "elem": node, "count": count}
        return node

    def parse_ref(self, addr):
        target = self.by_addr.get(addr)
        if target is None:
            sys.exit(f"error: type {addr} not found in the AST")
        if target["kind"] == "EnumType":
            value = target["members"][0]["value"]
            return {"width": int(value.split("'")[0])}
        return self.parse(target["target"])

    def parse_struct(self, text):
        union = text.startswith("union")
        inner = text[text.index("{") + 1 :]
        depth = 0
        fields = []
        start = 0
        for pos, char in enumerate(inner):
            if char == "{":
                depth += 1
            elif char == "}":
                if depth == 0:
                    fields.append(inner[start:pos])
                    break
                depth -= 1
            elif char == ";" and depth == 0:
                fields.append(inner[start:pos])
                start = pos + 1
        parsed = []
        for field in fields:
            field = field.strip()
            if not field:
                continue
            type_text, name = field.rsplit(" ", 1) if not field.endswith("}") else (field, "")
            parsed.append((name, self.parse(type_text)))
        widths = [node["width"] for _, node in parsed]
        width = max(widths) if union else sum(widths)
        return {"width": width, "fields": parsed, "union": union}


def leaves(node, path, lsb, in_array):
    if "fields" in node:
        offset = lsb
        for name, field in reversed(node["fields"]):
            yield from leaves(field, f"{path}.{name}", offset if not node["union"] else lsb, in_array)
            offset += field["width"]
    elif "elem" in node and "fields" not in node["elem"] and "elem" not in node["elem"]:
        yield path, lsb, node["width"], in_array
    elif "elem" in node:
        for index in range(node["count"]):
            yield from leaves(node["elem"], f"{path}[{index}]", lsb + index * node["elem"]["width"], True)
    else:
        yield path, lsb, node["width"], in_array


def ports(ast, inst):
    body = find_instance(ast, inst)["body"]
    types = Types(ast)
    result = []
    for member in body.get("members", []):
        if member.get("kind") == "Port":
            result.append((member["name"], member["direction"], types.parse(member["type"])))
    return result


# netlist and top level for the Verilator build


MODULE = re.compile(r"^module (\\\S+|\w+) ?(\(.*?^endmodule\n)", re.M | re.S)
INSTANCE = re.compile(r"^  (\\\S+|\w+)(?= )", re.M)
KEYWORDS = {"wire", "reg", "input", "output", "inout", "assign"}


def plain_name(name):
    plain = name[1:] if name.startswith("\\") else name
    return re.sub(r"_+", "_", re.sub(r"\W", "_", plain)).strip("_")


def rename_netlist(args):
    """Give every module a plain name under the new top name, keep one copy of
    modules whose text is the same, and list the large ones as hierarchical
    blocks for Verilator, so that no single Verilator run sees them all."""
    text = open(args.netlist).read()
    bodies = {match.group(1): match.group(2) for match in MODULE.finditer(text)}
    if args.top not in bodies:
        sys.exit(f"error: module {args.top} is not in {args.netlist}")
    order = [args.top] + [name for name in bodies if name != args.top]

    # modules of the same text, merged until nothing changes, children first
    rep = {name: name for name in order}

    def find(name):
        while rep[name] != name:
            name = rep[name]
        return name

    def child(match):
        return "  " + find(match.group(1)) if match.group(1) in rep else match.group(0)

    while True:
        seen = {}
        merged = False
        for name in order:
            if find(name) != name:
                continue
            key = INSTANCE.sub(child, bodies[name])
            if key in seen and name != args.top:
                rep[name] = seen[key]
                merged = True
            else:
                seen.setdefault(key, name)
        if not merged:
            break
    kept = [name for name in order if find(name) == name]

    table = {}
    for name in kept:
        table[name] = args.module if name == args.top else f"{args.module}__{plain_name(name)}"
    if len(set(table.values())) != len(table):
        sys.exit("error: two modules have the same plain name")

    def instance(match):
        name = match.group(1)
        return "  " + table[find(name)] if name in rep else match.group(0)

    # cells of each module with its submodules
    cells = {}

    def count(name):
        if name not in cells:
            total = 0
            for match in INSTANCE.finditer(bodies[name]):
                child = match.group(1)
                if child in rep:
                    total += count(find(child))
                elif child not in KEYWORDS:
                    total += 1
            cells[name] = total
        return cells[name]

    with open(args.out, "w") as f:
        f.write(text[: text.index("module ")])
        for name in kept:
            f.write(f"module {table[name]} " + INSTANCE.sub(instance, bodies[name]) + "\n")
    blocks = [name for name in kept if (name != args.top or args.top_block) and count(name) >= args.hier_min]
    if args.vlt:
        with open(args.vlt, "w") as f:
            f.write("`verilator_config\n")
            f.write(f"// modules of at least {args.hier_min} cells, each verilated on its own\n")
            for name in blocks:
                f.write(f'hier_block -module "{table[name]}"  // {count(name)} cells\n')
    print(f"{args.out}: {len(order)} modules, {len(kept)} kept, {count(args.top)} cells, "
          f"{len(blocks)} hierarchical blocks of {args.hier_min} cells or more")


def swap_instance(args):
    text = open(args.top_src).read()
    pattern = re.compile(r"^(\s*)eul_\w+\s*(?:#\s*\([^;]*?\)\s*)?(" + re.escape(args.inst) + r"\s*\()", re.M | re.S)
    text, count = pattern.subn(lambda m: f"{m.group(1)}{args.module} {m.group(2)}", text, count=1)
    if count != 1:
        sys.exit(f"error: instance {args.inst} not found in {args.top_src}")
    instances = re.compile(r"\b(u_\w+)\s*\(")
    if instances.findall(text) != instances.findall(open(args.top_src).read()):
        sys.exit(f"error: the instances of {args.top_src} changed beyond {args.inst}")
    with open(args.out, "w") as f:
        f.write(text)


def print_params(args):
    params = instance_params(load_ast(args.ast), args.inst)
    print(" ".join(f"-G {name}={value}" for name, value in params))


# reset from x in Icarus


def reset_bench(args):
    ast = load_ast(args.ast)
    port_list = ports(ast, args.inst)
    names = {name for name, _, _ in port_list}
    apb = "psel_i" in names and "penable_i" in names
    lines = []
    emit = lines.append
    emit("`timescale 1ns / 1ps")
    emit("")
    emit("module tb_reset_unit;")
    emit("")
    emit("  localparam real ClockNs = 2.5;")
    emit("  localparam int ResetCycles = 6;")
    emit(f"  localparam int RunCycles = {args.cycles};")
    emit(f"  localparam int CyclesPerXing = {CYCLES_PER_XING};")
    emit("")
    emit("  logic clk;")
    emit("  logic rst_n;")
    emit("  int cycle = 0;")
    emit("  int errors = 0;")
    emit("  int checks = 0;")
    emit("  int data_unknown = 0;")
    emit("  logic in_reset = 1'b1;")
    for name, direction, node in port_list:
        if name in ("clk_i", "rst_ni"):
            continue
        emit(f"  logic [{node['width'] - 1}:0] {name};")
    emit("")
    emit(f"  {args.module} u_dut (")
    conns = []
    for name, _, _ in port_list:
        signal = {"clk_i": "clk", "rst_ni": "rst_n"}.get(name, name)
        conns.append(f"      .{name}({signal})")
    emit(",\n".join(conns))
    emit("  );")
    emit("")
    emit("  initial clk = 1'b0;")
    emit("  always #(ClockNs / 2) clk = ~clk;")
    emit("")

    # input drive
    pulsed = []
    held_high = []
    for name, direction, node in port_list:
        if direction != "In" or name in ("clk_i", "rst_ni"):
            continue
        for path, lsb, width, in_array in leaves(node, name, 0, False):
            leaf = re.sub(r"_i$", "", path.split(".")[-1])
            if in_array or width != 1:
                continue
            if name in ("psel_i", "penable_i"):
                continue
            if re.search(r"ready$", leaf):
                held_high.append((name, lsb))
            elif PULSED.search(leaf):
                pulsed.append((name, lsb, path))
    emit("  task automatic drive(input logic active);")
    for name, direction, node in port_list:
        if direction == "In" and name not in ("clk_i", "rst_ni"):
            emit(f"    {name} = '0;")
    for name, lsb in held_high:
        emit(f"    {name}[{lsb}] = 1'b1;")
    emit("    if (active && cycle % CyclesPerXing == 0) begin")
    for name, lsb, path in pulsed:
        emit(f"      {name}[{lsb}] = 1'b1;  // {path}")
    emit("    end")
    if apb:
        emit("    // register read of address zero, one every four cycles")
        emit("    if (active && cycle % 4 == 1) psel_i = 1'b1;")
        emit("    if (active && cycle % 4 == 2) begin")
        emit("      psel_i = 1'b1;")
        emit("      penable_i = 1'b1;")
        emit("    end")
    emit("  endtask")
    emit("")

    # output checks
    checked = []
    for name, direction, node in port_list:
        if direction != "Out":
            continue
        for path, lsb, width, in_array in leaves(node, name, 0, False):
            leaf = re.sub(r"_o$", "", path.split(".")[-1])
            if not in_array and CONTROL.search(leaf):
                checked.append((name, lsb, width, path))
    if not checked:
        sys.exit(f"error: {args.inst} has no control output to check")
    emit(f"  int high[{len(checked)}];")
    emit("  task automatic check(string phase);")
    emit("    checks++;")
    for index, (name, lsb, width, path) in enumerate(checked):
        emit(f"    if (|{name}[{lsb + width - 1}:{lsb}] === 1'b1) high[{index}]++;")
        emit(f"    if ((^{name}[{lsb + width - 1}:{lsb}]) === 1'bx) begin")
        emit(f'      $display("ERROR %s cycle %0d: {path} = %b", phase, cycle, {name}[{lsb + width - 1}:{lsb}]);')
        emit("      errors++;")
        emit("    end")
    outs = [name for name, direction, _ in port_list if direction == "Out"]
    emit(f"    if ((^{{{', '.join(outs)}}}) === 1'bx) data_unknown++;")
    emit("  endtask")
    emit("")
    emit("  initial begin")
    emit("    rst_n = 1'b0;")
    emit("    drive(1'b0);")
    emit("    // reset held from time zero, every flop and every RAM word starts at x")
    emit("    // the first check comes before any clock edge, so only the asynchronous reset counts")
    emit("    #(ClockNs / 5);")
    emit('    check("before the first edge");')
    emit("    repeat (ResetCycles) begin")
    emit("      @(negedge clk);")
    emit("      check(\"in reset\");")
    emit("    end")
    emit("    rst_n = 1'b1;")
    emit("    for (cycle = 0; cycle < RunCycles; cycle++) begin")
    emit("      drive(1'b1);")
    emit("      @(negedge clk);")
    emit("      check(\"after release\");")
    emit("    end")
    emit(f'    $display("gls-reset {args.unit}: {len(checked)} control fields checked at %0d edges, %0d edges with some unknown output bit",')
    emit("             checks, data_unknown);")
    for index, (name, lsb, width, path) in enumerate(checked):
        emit(f'    $display("  {path} set in %0d checks", high[{index}]);')
    emit(f'    if (errors == 0) $display("PASS gls-reset {args.unit}");')
    emit(f'    else $display("FAIL gls-reset {args.unit}: %0d errors", errors);')
    emit("    $finish;")
    emit("  end")
    emit("")
    emit("endmodule")
    with open(args.out, "w") as f:
        f.write("\n".join(lines) + "\n")
    with open(args.out + ".fields", "w") as f:
        for name, lsb, width, path in checked:
            f.write(f"checked {path} [{lsb + width - 1}:{lsb}]\n")
        for name, lsb, path in pulsed:
            f.write(f"pulsed {path} [{lsb}]\n")
        for name, lsb in held_high:
            f.write(f"held high {name}[{lsb}]\n")
        if apb:
            f.write("apb reads of address 0\n")


# peak memory and time of each step, from /usr/bin/time -v


def read_time(path):
    try:
        text = open(path).read()
    except OSError:
        return None
    rss = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    if not rss or not wall:
        return None
    seconds = 0.0
    for part in wall.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return int(rss.group(1)), seconds


def figures(args):
    steps = [("synth", f"{args.syn_dir}/synth.time"), ("map", f"{args.syn_dir}/map.time")]
    if args.step == "gls":
        steps += [(name, f"{args.gls_dir}/{name}.time") for name in ("verilate", "link", "run")]
    else:
        steps += [(name, f"{args.gls_dir}/{name}.time") for name in ("reset_build", "reset_run")]
    parts = []
    peak = (0, "")
    for name, path in steps:
        result = read_time(path)
        if result is None:
            parts.append(f"{name} -")
            continue
        rss, seconds = result
        parts.append(f"{name} {seconds:.0f} s")
        peak = max(peak, (rss, name))
    print(f"peak {peak[0] / 1048576:.2f} GB ({peak[1] or '-'}), " + ", ".join(parts))


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p = sub.add_parser("params")
    p.add_argument("--ast", required=True)
    p.add_argument("--inst", required=True)
    p.set_defaults(func=print_params)
    p = sub.add_parser("netlist")
    p.add_argument("--netlist", required=True)
    p.add_argument("--top", required=True)
    p.add_argument("--module", required=True)
    p.add_argument("--out", required=True)
    p.add_argument("--vlt", help="Verilator configuration with the hierarchical blocks")
    p.add_argument("--hier-min", type=int, default=1000, help="cells of the smallest hierarchical block")
    p.add_argument("--top-block", action="store_true", help="the top is a hierarchical block too")
    p.set_defaults(func=rename_netlist)
    p = sub.add_parser("top")
    p.add_argument("--top-src", required=True)
    p.add_argument("--inst", required=True)
    p.add_argument("--module", required=True)
    p.add_argument("--out", required=True)
    p.set_defaults(func=swap_instance)
    p = sub.add_parser("reset-tb")
    p.add_argument("--ast", required=True)
    p.add_argument("--inst", required=True)
    p.add_argument("--unit", required=True)
    p.add_argument("--module", required=True)
    p.add_argument("--cycles", type=int, default=60)
    p.add_argument("--out", required=True)
    p.set_defaults(func=reset_bench)
    p = sub.add_parser("figures")
    p.add_argument("--step", choices=("gls", "gls-reset"), required=True)
    p.add_argument("--syn-dir", required=True)
    p.add_argument("--gls-dir", required=True)
    p.set_defaults(func=figures)
    args = parser.parse_args()
    args.func(args)


if __name__ == "__main__":
    main()
