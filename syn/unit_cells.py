#!/usr/bin/env python3
"""Cells and flip-flops of one synthesized unit, from the Yosys 'stat -json'
report of the mapped netlist. With 'params' it turns the name and value pairs
of make pnr into the parameter options of syn/synth.tcl."""

import argparse
import json
import sys


def fail(message):
    sys.exit(f"error: {message}")


def count(value):
    return int(value["count"]) if isinstance(value, dict) else int(value)


def cells(path):
    try:
        with open(path) as f:
            design = json.load(f)["design"]
        total = count(design["num_cells"])
        by_type = {t: count(n) for t, n in design["num_cells_by_type"].items()}
    except (OSError, ValueError, KeyError, TypeError) as e:
        fail(f"cannot read {path}: {e}")
    flops = sum(n for t, n in by_type.items() if "DFF" in t or "DLATCH" in t)
    if sum(by_type.values()) != total:
        fail(f"{path}: the cell types do not add up to {total} cells")
    print(f"cells {total} flip-flops {flops}")


def params(words):
    if len(words) % 2:
        fail("PARAMS must be name and value pairs")
    print(" ".join(f"-G {words[i]}={words[i + 1]}" for i in range(0, len(words), 2)))


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p = sub.add_parser("cells")
    p.add_argument("mapped")
    p = sub.add_parser("params")
    p.add_argument("words", nargs="*")
    args = parser.parse_args()
    if args.command == "cells":
        cells(args.mapped)
    else:
        params(args.words)


if __name__ == "__main__":
    main()
