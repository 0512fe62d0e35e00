#!/usr/bin/env python3
"""Adds the start-up runs of a unit bench to its results file, one case per start seed."""
import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results", type=Path, help="results file of the bench's full run")
    parser.add_argument("case", help="name of the start-up case")
    parser.add_argument("runs", nargs="*", help="SEED=FILE for each start-up run")
    args = parser.parse_args()

    tree = ET.parse(args.results)
    suite = next(tree.getroot().iter("testsuite"))
    failed = False
    for run in args.runs:
        seed, _, path = run.partition("=")
        name = f"{args.case}_seed_{seed}"
        cases = []
        if Path(path).exists():
            cases = [c for c in ET.parse(path).getroot().iter("testcase") if c.get("name") == args.case]
        if len(cases) != 1:
            # A run that crashed or did not run its case is a failure, never a missing line
            case = ET.SubElement(suite, "testcase", name=name)
            ET.SubElement(case, "error", message=f"start-up run with seed {seed} gave no result for {args.case}")
            failed = True
            continue
        case = cases[0]
        case.set("name", name)
        failed |= case.find("failure") is not None or case.find("error") is not None
        suite.append(case)
    tree.write(args.results, encoding="UTF-8")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
