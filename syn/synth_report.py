#!/usr/bin/env python3
"""Print one summary row from a make synth report folder; fail on anything missing."""
import re
import sys
from pathlib import Path

FIELDS = {
    "top": r"\S+",
    "corner": r"\S+",
    "cells": r"\d+",
    "macros": r"\d+",
    "area": r"[0-9.]+",
    "worst_slack": r"-?[0-9.]+",
}


def fail(message):
    sys.exit(f"synth_report: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def summary(folder):
    values = {}
    for line in read(folder / "abt_synth.rpt").splitlines():
        match = re.fullmatch(r"(\w+) (\S+)", line.strip())
        if not match or match[1] not in FIELDS or not re.fullmatch(FIELDS[match[1]], match[2]):
            fail(f"unparsed line in abt_synth.rpt: {line!r}")
        values[match[1]] = match[2]
    missing = set(FIELDS) - set(values)
    if missing:
        fail(f"abt_synth.rpt lacks {', '.join(sorted(missing))}")
    return values


def worst_path(folder):
    text = read(folder / "abt_worst_path.rpt")
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", text, re.M)
    if not (start and end and slack):
        fail("abt_worst_path.rpt has no start point, end point or slack")
    return start[1], end[1], slack[1]


def yosys_area(folder):
    match = re.search(r"Chip area for (?:top )?module .*?:\s*([0-9.]+)", read(folder / "synth_stat.txt"))
    if not match:
        fail("synth_stat.txt has no chip area")
    return match[1]


def main():
    if len(sys.argv) != 2:
        fail("usage: synth_report.py REPORT_FOLDER")
    folder = Path(sys.argv[1])
    values = summary(folder)
    start, end, slack = worst_path(folder)
    yosys_area(folder)
    print(
        f"{values['top']}: {values['cells']} cells, {values['area']} um2, "
        f"{values['macros']} macros, worst slack {values['worst_slack']} ps ({values['corner']})"
    )
    print(f"  worst path {start} -> {end}, slack {slack} ps")


if __name__ == "__main__":
    main()
