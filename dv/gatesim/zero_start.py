#!/usr/bin/env python3
"""Copies a netlist or cell models with every flop starting at zero."""
import argparse
import re
import sys
from pathlib import Path

FLOP = re.compile(r"^primitive altos_dff \(q, v, clk, d, xcr\);\n.*?^endprimitive\b", re.S | re.M)
FIRST_ROW = "\t\t*  ?   ? ? : ? : x;\n"

# Zero at time zero. While the clock is still unknown at time zero, or leaves X
# with D still settling, the flop keeps that zero instead of going to X
START_ROWS = "\t\t? (x0) ? ? : ? : -;\n\t\t? (x1) x ? : ? : -;\n\t\t? x * ? : ? : -;\n"


def fail(message):
    sys.exit(f"gatesim: {message}")


def start_at_zero(match):
    body = match.group(0)
    if body.count("\ttable\n") != 1 or body.count(FIRST_ROW) != 1:
        fail("altos_dff is not the primitive zero_start.py was written for")
    body = body.replace("\ttable\n", "\tinitial q = 1'b0;\n\ttable\n")
    return body.replace(FIRST_ROW, FIRST_ROW + START_ROWS)


def rewrite(source, target):
    """Copies source to target and returns how many flop primitives it changed."""
    text, count = FLOP.subn(start_at_zero, source.read_text())
    target.write_text(text)
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("sources", nargs="+", type=Path)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    total = 0
    for source in args.sources:
        if not source.is_file():
            fail(f"missing {source}")
        total += rewrite(source, args.out / source.name)
    if not total:
        fail("no altos_dff primitive found to start at zero")


if __name__ == "__main__":
    main()
