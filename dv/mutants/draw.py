#!/usr/bin/env python3
"""Draw RTL lines for the mutant table and pick one fault on each.

The first draw writes the table. A later draw (--add N) appends N rows with
new ids and never touches a row that is already there.
"""

import argparse
import collections
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "test", "note"]
OPERATORS = ["invert", "swap", "off_by_one", "drop", "wrong_bit"]
UNITS = ["eul_lnk", "eul_cal", "eul_egc", "eul_jet", "eul_sum", "eul_muo",
         "eul_srt", "eul_trk", "eul_gdl", "eul_tcs", "eul_daq", "eul_csr"]

# test named for each unit, control and data, as test/seed
TESTS = {
    "eul_lnk": ("lane_errors/1", "skew_sweep/1"),
    "eul_cal": ("cal_tables/1", "cal_tables/1"),
    "eul_egc": ("egc/1", "egc/1"),
    "eul_jet": ("jets/1", "jets/1"),
    "eul_sum": ("jets/1", "jets/1"),
    "eul_muo": ("muons/1", "muons/1"),
    "eul_srt": ("srt/1", "srt/1"),
    "eul_trk": ("eg_corners/1", "eg_corners/1"),
    "eul_gdl": ("gdl/1", "gdl/1"),
    "eul_tcs": ("menus/1", "menus/1"),
    "eul_daq": ("daq/1", "daq/1"),
    "eul_csr": ("swap/1", "swap/1"),
}

# name parts that mark a line as control
CONTROL = re.compile(
    r"(?:^|_)(state|valid|ready|vld|rdy|ptr|wr|rd|cnt|count|en|start|phase|busy|req|ack|pend|"
    r"full|empty|last|first|lock|locked|err|strobe|tlast|tvalid|tready|swap|xings|trig|apply|"
    r"due|decide|prepare|done|stall|clear|guard|sel|idx|row|slot|beat|depth|tag|xnum|marker|"
    r"orbit|resync|veto|held|rule|level|step|cycle|load|shift|hold|go|run|active|fill|drain|"
    r"head|tail|addr|we|re|access|pslverr|pready|penable|psel|pwrite)(?:_|$)")

DECL = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|localparam|parameter|typedef|genvar|import|input|"
    r"output|inout|module|endmodule|package|endpackage|function|endfunction|always_ff|"
    r"always_comb|always_latch|generate|endgenerate|begin|end|else|endcase|default|"
    r"case|unique|priority|initial|final)\b")
TYPED_DECL = re.compile(r"^\w+(::\w+)?\s+(\[[^\]]*\]\s*)*\w+(\s*\[[^\]]*\])*\s*(,\s*\w+\s*)*;$")
TYPED_DECL2 = re.compile(r"^\w+_t\b")

TOKEN = re.compile(r"""
    (?P<num>\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xXzZ]|\d[\d_]*)
  | (?P<id>[A-Za-z_$][\w$]*(?:::[A-Za-z_]\w*)?)
  | (?P<op><<<|>>>|===|!==|<=|>=|==|!=|&&|\|\||<<|>>|\+\+|--|\+=|-=|->|=>|\*\*|::|[-+*/%<>=!~&|^?:;,.@#'{}()\[\]])
  | (?P<ws>\s+)
""", re.X)

PREC = {"*": 9, "/": 9, "%": 9, "+": 8, "-": 8, "<<": 7, ">>": 7, "<<<": 7, ">>>": 7,
        "<": 6, ">": 6, "<=": 6, ">=": 6, "==": 5, "!=": 5, "===": 5, "!==": 5,
        "&": 4, "^": 3, "|": 2, "&&": 1, "||": 0, "?": -1, ":": -1}
RELATIONAL = ("<", ">", "<=", ">=")
DROPPABLE = ("&&", "||", "&", "|", "^", "+", "-")


def tokenize(code):
    out = []
    pos = 0
    while pos < len(code):
        m = TOKEN.match(code, pos)
        if not m:
            return None
        if m.lastgroup != "ws":
            out.append((m.lastgroup, m.group(), m.start(), m.end()))
        pos = m.end()
    return out


def closing(tokens, i):
    """index of the bracket that closes tokens[i]"""
    pairs = {"(": ")", "[": "]", "{": "}"}
    depth = 0
    for j in range(i, len(tokens)):
        t = tokens[j][1]
        if t in pairs and tokens[j][0] == "op":
            depth += 1
        elif t in pairs.values() and tokens[j][0] == "op":
            depth -= 1
            if depth == 0:
                return j
    return None


def primary(tokens, i):
    """end index (exclusive) of the operand that starts at tokens[i], or None"""
    n = len(tokens)
    while i < n and tokens[i][1] in ("!", "~", "-") and tokens[i][0] == "op":
        i += 1
    if i >= n:
        return None
    kind, text = tokens[i][0], tokens[i][1]
    if kind == "num":
        j = i + 1
        if j < n and tokens[j][1] == "'" and j + 1 < n and tokens[j + 1][1] == "(":
            c = closing(tokens, j + 1)
            return None if c is None else c + 1
        return j
    if kind == "id":
        j = i + 1
        if j < n and tokens[j][1] == "'" and j + 1 < n and tokens[j + 1][1] == "(":
            c = closing(tokens, j + 1)
            return None if c is None else c + 1
        if j < n and tokens[j][1] == "(":
            c = closing(tokens, j)
            if c is None:
                return None
            j = c + 1
        while j < n:
            if tokens[j][1] == "[":
                c = closing(tokens, j)
                if c is None:
                    return None
                j = c + 1
            elif tokens[j][1] == "." and j + 1 < n and tokens[j + 1][0] == "id":
                j += 2
            else:
                break
        return j
    if text in ("(", "{"):
        c = closing(tokens, i)
        if c is None:
            return None
        j = c + 1
        while j < n and tokens[j][1] == "[":
            c = closing(tokens, j)
            if c is None:
                return None
            j = c + 1
        return j
    return None


def levels(tokens, lo, hi):
    """operand and operator sequences of the expression tokens[lo:hi] and of every group inside"""
    seqs = []
    items = []
    i = lo
    while i < hi:
        end = primary(tokens, i)
        if end is None or end > hi:
            items.append(("other", i, i + 1))
            i += 1
            continue
        items.append(("operand", i, end))
        # groups inside the operand
        j = i
        while j < end:
            if tokens[j][1] in ("(", "[", "{") and tokens[j][0] == "op":
                c = closing(tokens, j)
                if c is not None and c < end:
                    seqs.extend(levels(tokens, j + 1, c))
                    j = c + 1
                    continue
            j += 1
        i = end
        if i < hi and tokens[i][0] == "op" and tokens[i][1] in PREC:
            items.append(("binop", i, i + 1))
            i += 1
    seqs.insert(0, items)
    return seqs


def rhs_start(tokens):
    """index after the assignment of a statement, or 0"""
    depth = 0
    for i, (kind, text, _, _) in enumerate(tokens):
        if text in ("(", "[", "{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
        elif depth == 0 and text in ("<=", "=") and kind == "op":
            return i + 1
    return 0


def splice(code, start, end, text):
    return code[:start] + text + code[end:]


def op_invert(code, tokens):
    for i, t in enumerate(tokens):
        if t[1] == "if" and i + 1 < len(tokens) and tokens[i + 1][1] == "(":
            c = closing(tokens, i + 1)
            if c is None:
                return None
            a, b = tokens[i + 2][2], tokens[c - 1][3]
            return splice(code, a, b, "!(" + code[a:b] + ")")
    base = rhs_start(tokens)
    for seq in levels(tokens, base, len(tokens)):
        for k, (kind, a, b) in enumerate(seq):
            if kind == "binop" and tokens[a][1] == "?" and k > 0 and seq[k - 1][0] == "operand":
                first = k - 1
                while first >= 2 and seq[first - 1][0] == "binop" and PREC[tokens[seq[first - 1][1]][1]] >= 0:
                    first -= 2
                x, y = tokens[seq[first][1]][2], tokens[seq[k - 1][2] - 1][3]
                return splice(code, x, y, "!(" + code[x:y] + ")")
    for t in tokens[base:]:
        if t[0] == "op" and t[1] in ("==", "!="):
            return splice(code, t[2], t[3], "!=" if t[1] == "==" else "==")
    for i, t in enumerate(tokens[base:], base):
        if t[0] == "op" and t[1] == "!":
            return splice(code, t[2], tokens[i + 1][2], "")
    return None


def op_swap(code, tokens):
    base = rhs_start(tokens)
    for seq in levels(tokens, base, len(tokens)):
        for k, (kind, a, b) in enumerate(seq):
            if kind != "binop" or tokens[a][1] not in RELATIONAL:
                continue
            if k == 0 or k + 1 >= len(seq) or seq[k - 1][0] != "operand" or seq[k + 1][0] != "operand":
                continue
            before = tokens[seq[k - 2][1]][1] if k >= 2 and seq[k - 2][0] == "binop" else None
            after = tokens[seq[k + 2][1]][1] if k + 2 < len(seq) and seq[k + 2][0] == "binop" else None
            if (before and PREC.get(before, -1) > PREC["<"]) or (after and PREC.get(after, -1) >= PREC["<"]):
                continue
            la, lb = tokens[seq[k - 1][1]][2], tokens[seq[k - 1][2] - 1][3]
            ra, rb = tokens[seq[k + 1][1]][2], tokens[seq[k + 1][2] - 1][3]
            return code[:la] + code[ra:rb] + code[lb:ra] + code[la:lb] + code[rb:]
    return None


def in_brackets(tokens, i):
    depth = 0
    for t in tokens[:i]:
        if t[1] == "[":
            depth += 1
        elif t[1] == "]":
            depth -= 1
    return depth > 0


def width_only(tokens, i):
    """a replication count or a number inside the width of a cast"""
    if 0 < i < len(tokens) - 1 and tokens[i - 1][1] == "{" and tokens[i + 1][1] == "{":
        return True
    depth = 0
    for j in range(i + 1, len(tokens)):
        if tokens[j][1] in ("(", "[", "{"):
            depth += 1
        elif tokens[j][1] in (")", "]", "}"):
            if depth == 0:
                return tokens[j][1] == ")" and j + 1 < len(tokens) and tokens[j + 1][1] == "'"
            depth -= 1
    return False


def op_off_by_one(code, tokens):
    base = rhs_start(tokens)
    for i in range(base, len(tokens)):
        kind, text, a, b = tokens[i]
        if kind != "num" or in_brackets(tokens, i) or width_only(tokens, i):
            continue
        if i + 1 < len(tokens) and tokens[i + 1][1] == "'":
            continue
        m = re.fullmatch(r"(\d*)'([sS]?)([dD])([\d_]+)", text)
        if m:
            value = int(m.group(4).replace("_", ""))
            width = int(m.group(1)) if m.group(1) else 32
            new = value + 1 if value + 1 < (1 << width) else value - 1
            return splice(code, a, b, "%s'%s%s%d" % (m.group(1), m.group(2), m.group(3), new))
        if re.fullmatch(r"\d[\d_]*", text):
            return splice(code, a, b, str(int(text.replace("_", "")) + 1))
    return None


def op_drop(code, tokens):
    base = rhs_start(tokens)
    for seq in levels(tokens, base, len(tokens)):
        for k, (kind, a, b) in enumerate(seq):
            if kind != "binop" or tokens[a][1] not in DROPPABLE or in_brackets(tokens, a):
                continue
            if k == 0 or k + 1 >= len(seq) or seq[k - 1][0] != "operand" or seq[k + 1][0] != "operand":
                continue
            after = tokens[seq[k + 2][1]][1] if k + 2 < len(seq) and seq[k + 2][0] == "binop" else None
            if after and PREC.get(after, -1) > PREC[tokens[a][1]]:
                continue
            x, y = tokens[seq[k - 1][2] - 1][3], tokens[seq[k + 1][2] - 1][3]
            return code[:x] + code[y:]
    return None


def op_wrong_bit(code, tokens):
    for i, (kind, text, a, b) in enumerate(tokens):
        if text in ("1'b0", "1'b1"):
            return splice(code, a, b, "1'b1" if text == "1'b0" else "1'b0")
        if kind == "num" and re.fullmatch(r"\d+", text) and i > 0 and tokens[i - 1][1] == "[" \
                and i + 1 < len(tokens) and tokens[i + 1][1] == "]":
            return splice(code, a, b, str(int(text) ^ 1))
    return None


APPLY = {"invert": op_invert, "swap": op_swap, "off_by_one": op_off_by_one,
         "drop": op_drop, "wrong_bit": op_wrong_bit}


def unit_of(path):
    name = os.path.basename(path)
    for unit in UNITS:
        if name == unit + ".sv" or name.startswith(unit + "_"):
            return unit
    return None


def logic_lines(path):
    """(line number, text, code) of the lines that hold logic"""
    lines = open(os.path.join(ROOT, path)).read().split("\n")
    stack = []
    in_ports = False
    in_package = False
    in_function = False
    brace = 0
    macro_depth = 0
    inst_depth = 0
    out = []
    for number, text in enumerate(lines, 1):
        code = text.split("//", 1)[0].strip()
        code = re.sub(r"/\*.*?\*/", "", code).strip()
        words = code.split()
        first = words[0] if words else ""
        if first in ("`ifdef", "`ifndef"):
            stack.append(first == "`ifndef" and words[1:2] == ["SYNTHESIS"])
            continue
        if first in ("`else", "`elsif") and stack:
            stack[-1] = False
            continue
        if first == "`endif" and stack:
            stack.pop()
            continue
        if any(stack) or not code:
            continue
        if macro_depth:
            macro_depth += code.count("(") - code.count(")")
            continue
        if first.startswith("`"):
            macro_depth = max(0, code.count("(") - code.count(")"))
            continue
        if first == "package":
            in_package = True
        if first == "endpackage":
            in_package = False
        if first in ("module",):
            in_ports = True
        if in_ports:
            if code.startswith(");"):
                in_ports = False
            continue
        if first == "function":
            in_function = True
            continue
        if first == "endfunction":
            in_function = False
            continue
        if brace:
            brace += code.count("{") - code.count("}")
            continue
        if first == "typedef":
            brace = max(0, code.count("{") - code.count("}"))
            continue
        if inst_depth:
            inst_depth += code.count("(") - code.count(")")
            continue
        if re.match(r"^eul_\w+\s*(#|\w+\s*\()", code):
            inst_depth = max(0, code.count("(") - code.count(")"))
            continue
        if in_package:
            continue
        if DECL.match(code) and not re.search(r"\bif\s*\(", code) and \
                not (first in ("default", "default:") and re.search(r"[^<>=!]=[^=]", code)):
            continue
        if TYPED_DECL.match(code) or (TYPED_DECL2.match(code) and "<=" not in code and " = " not in code):
            continue
        if "$" in code or "assert" in code or re.match(r"^for\s*\(\s*genvar\b", code):
            continue
        if re.match(r"^(end\s+else\s+)?if\s*\(\s*!\s*rst_ni\s*\)", code):
            continue
        # elaboration checks of parameters
        following = next((l for l in lines[number:] if l.strip()), "")
        if re.search(r"\$(error|fatal|warning|info)\b", following):
            continue
        out.append((number, text, code))
    return out


def classify(code, tokens):
    base = rhs_start(tokens)
    names = [t[1] for t in tokens[:base] if t[0] == "id"] if base else [t[1] for t in tokens if t[0] == "id"]
    if base and not names:
        names = [t[1] for t in tokens if t[0] == "id"]
    return "control" if any(CONTROL.search(n.lower()) for n in names) else "data"


def candidates():
    files = []
    for line in open(os.path.join(ROOT, "rtl", "eul.f")):
        line = line.split("//", 1)[0].strip()
        if line.startswith("rtl/") and line.endswith(".sv") and unit_of(line):
            files.append(line)
    out = []
    for path in files:
        for number, text, code in logic_lines(path):
            tokens = tokenize(code)
            if not tokens:
                continue
            usable = [op for op in OPERATORS if APPLY[op](code, tokens) is not None]
            if usable:
                out.append((path, number, classify(code, tokens)))
    return out


def shuffled(items, seed):
    """items in the order of shuf, fed a fixed random source made from the seed"""
    with tempfile.NamedTemporaryFile() as source, tempfile.NamedTemporaryFile("w") as listing:
        source.write((str(seed) + "\n").encode() * 200000)
        source.flush()
        listing.write("".join("%s:%d:%s\n" % item for item in items))
        listing.flush()
        result = subprocess.run(["shuf", "--random-source=" + source.name, listing.name],
                                check=True, stdout=subprocess.PIPE, text=True)
    out = []
    for line in result.stdout.splitlines():
        path, number, kind = line.split(":")
        out.append((path, int(number), kind))
    return out


def mutate(path, number, first_op):
    text = open(os.path.join(ROOT, path)).read().split("\n")[number - 1]
    code = text.split("//", 1)[0]
    lead = len(code) - len(code.lstrip())
    body = code.strip()
    tokens = tokenize(body)
    start = OPERATORS.index(first_op)
    for k in range(len(OPERATORS)):
        op = OPERATORS[(start + k) % len(OPERATORS)]
        new = APPLY[op](body, tokens)
        if new is not None:
            return op, body, new
    return None


def read_table():
    header, rows = [], []
    if not os.path.exists(TABLE):
        return header, rows
    for line in open(TABLE):
        line = line.rstrip("\n")
        if line.startswith("#"):
            header.append(line)
        elif line.split("\t")[0] == "id":
            continue
        elif line:
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


def write_table(header, rows):
    with open(TABLE, "w") as f:
        for line in header:
            f.write(line + "\n")
        f.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            f.write("\t".join(row.get(c, "") for c in COLUMNS) + "\n")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--count", type=int, default=30)
    ap.add_argument("--add", type=int, default=0, help="append this many rows to the table")
    ap.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    args = ap.parse_args()

    pool = candidates()
    if args.list:
        for path, number, kind in pool:
            print("%s:%d %s" % (path, number, kind))
        counts = collections.Counter((unit_of(p), k) for p, _, k in pool)
        for unit in UNITS:
            print("%-8s control %4d data %4d" % (unit, counts[(unit, "control")], counts[(unit, "data")]))
        return 0

    header, rows = read_table()
    if rows and not args.add:
        sys.exit("draw: %s exists; use --add N to append rows" % os.path.relpath(TABLE, ROOT))
    if not rows and args.add:
        sys.exit("draw: no table yet; run a first draw without --add")
    count = args.add or args.count

    # lines already drawn, by file and text, are never drawn again
    taken = set((r["file"], r["old"]) for r in rows)
    texts = {}
    for path in set(p for p, _, _ in pool):
        texts[path] = open(os.path.join(ROOT, path)).read().split("\n")
    order = [item for item in shuffled(pool, args.seed)
             if (item[0], texts[item[0]][item[1] - 1].split("//", 1)[0].strip()) not in taken]

    # half control, half data, at most ceil(count / units) + 1 lines per unit,
    # taken in shuf order, first up to the even share of every unit
    quota = {"control": (count + 1) // 2, "data": count // 2}
    share = -(-count // len(UNITS))
    per_unit = collections.Counter()
    chosen = []
    for cap in (max(1, count // len(UNITS)), share):
        for item in order:
            if len(chosen) == count:
                break
            path, number, kind = item
            unit = unit_of(path)
            if item in chosen or quota[kind] == 0 or per_unit[unit] >= cap:
                continue
            chosen.append(item)
            quota[kind] -= 1
            per_unit[unit] += 1
    if len(chosen) < count:
        sys.exit("draw: only %d lines fit the quotas" % len(chosen))

    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    drawn = []
    for k, (path, number, kind) in enumerate(chosen):
        ident = next_id + k
        op, old, new = mutate(path, number, OPERATORS[(ident - 1) % len(OPERATORS)])
        test = TESTS[unit_of(path)][0 if kind == "control" else 1]
        drawn.append({"id": "m%02d" % ident, "file": path, "line": str(number), "old": old, "new": new,
                      "operator": op, "class": kind, "test": test, "note": ""})
    drawn.sort(key=lambda r: int(r["id"][1:]))

    if not header:
        header = [
            "# Deliberate test bugs. Each row is applied by dv/mutants/run.py to a copy of rtl/ under",
            "# build/mutants/<id>/ and never to the product. Rows are written by dv/mutants/draw.py, and",
            "# the test and note of a row are edited by hand when a mutant survives its first test.",
            "# A row leaves the table only if it does not build or its line is gone (note says which),",
            "# and a later draw only adds rows.",
        ]
    header.append("# draw: seed %d, %d rows, m%02d to m%02d, from commit %s" % (
        args.seed, count, next_id, next_id + count - 1, git_head()))
    write_table(header, rows + drawn)
    for row in drawn:
        print("%s %s:%s %s %s" % (row["id"], row["file"], row["line"], row["class"], row["operator"]))
    return 0


def git_head():
    try:
        return subprocess.run(["git", "-C", ROOT, "rev-parse", "--short", "HEAD"], check=True,
                              stdout=subprocess.PIPE, text=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "unknown"


if __name__ == "__main__":
    sys.exit(main())
