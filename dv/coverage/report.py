#!/usr/bin/env python3
"""Line and branch figures of the RTL from merged Verilator coverage data, and the cover points hit."""
import argparse
import fnmatch
import json
import math
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent


class ReportError(Exception):
    pass


def rtl_files():
    """Repository paths of the design and checker files, as their file lists name them."""
    files = []
    for listing in ("abt_tmu.f", "chk.f"):
        for line in (ROOT / "rtl" / listing).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                files.append(line)
    if not files:
        raise ReportError("rtl/abt_tmu.f and rtl/chk.f list no file")
    return files


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        pattern, _, reason = line.partition(" ")
        if not reason.strip():
            raise ReportError(f"{path}:{number}: exclusion {pattern} has no reason")
        exclusions.append((pattern, reason.strip()))
    return exclusions


def parse_point(text, number):
    # C '<key>\x02<value>\x01<key>\x02<value>...' <count>
    if not text.startswith("C '"):
        raise ReportError(f"coverage data line {number} does not parse: {text[:80]!r}")
    body, sep, count = text[3:].rpartition("' ")
    if not sep or not count.strip().isdigit():
        raise ReportError(f"coverage data line {number} has no count: {text[:80]!r}")
    keys = {}
    for pair in body.split("\x01"):
        if not pair:
            continue
        key, sep, value = pair.partition("\x02")
        if not sep:
            raise ReportError(f"coverage data line {number} has a key without a value: {pair[:40]!r}")
        keys[key] = value
    for key in ("f", "l", "page"):
        if key not in keys:
            raise ReportError(f"coverage data line {number} has no {key} key")
    return keys, int(count)


def line_numbers(linescov):
    """Lines a point stands for, from its line list (S key); an implicit else has none."""
    lines = set()
    if not linescov:
        return lines
    for part in linescov.split(","):
        low, _, high = part.partition("-")
        if not low.strip().isdigit() or (high and not high.strip().isdigit()):
            raise ReportError(f"line list {linescov!r} does not parse")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def relative(path):
    resolved = Path(path).resolve()
    try:
        return str(resolved.relative_to(ROOT))
    except ValueError:
        return str(path)


def code_lines(name):
    """Lines of a source file that hold more than blanks and comments."""
    # Block comments keep their line breaks, so the lines around them keep their numbers
    text = re.sub(r"/\*.*?\*/", lambda match: "\n" * match.group().count("\n"), (ROOT / name).read_text(), flags=re.S)
    return sum(1 for line in text.splitlines() if line.split("//", 1)[0].strip())


def read_coverage(path, design, exclusions):
    """Points of the design files that are not excluded, summed over instances and runs."""
    points = defaultdict(int)
    excluded = defaultdict(int)
    lines = Path(path).read_text(errors="strict").splitlines()
    if not lines:
        raise ReportError(f"{path} is empty")
    for number, text in enumerate(lines, 1):
        if not text or text.startswith("#"):
            continue
        keys, count = parse_point(text, number)
        name = relative(keys["f"])
        if name not in design:
            continue
        kind = keys["page"].split("/")[0]
        if kind not in ("v_line", "v_branch"):
            raise ReportError(f"coverage data line {number}: unexpected point type {keys['page']}")
        pattern = next((p for p, _ in exclusions if fnmatch.fnmatch(name, p)), None)
        if pattern:
            excluded[pattern] += 1
            continue
        line_numbers(keys.get("S", ""))
        key = (name, keys["l"], keys.get("n", ""), keys["page"], keys.get("o", ""), keys.get("S", ""))
        points[key] += count
    if not points:
        raise ReportError(f"{path} holds no point of a design file")
    return points, excluded


def figures(points):
    """Per file: {line: lowest count of the points on it}, and [counts of the branch arms]."""
    line_counts = defaultdict(dict)
    branches = defaultdict(list)
    for (name, _, _, page, comment, linescov), count in points.items():
        for line in line_numbers(linescov):
            line_counts[name][line] = min(count, line_counts[name].get(line, count))
        # if, else and ?: arms are branch points, and so is every case item
        if page.startswith("v_branch") or comment.startswith("case"):
            branches[name].append(count)
    return line_counts, branches


def floor_percent(hit, total):
    # Truncated, so a figure is never shown above what was reached
    return math.floor(10000 * hit / total) / 100 if total else 0.0


def cover_points(folders):
    totals = defaultdict(int)
    files = []
    for folder in folders:
        files += sorted(Path(folder).glob("**/cover_points.json"))
    if not files:
        raise ReportError(f"no cover_points.json under {', '.join(map(str, folders))}")
    for path in files:
        try:
            counts = json.loads(path.read_text())
        except json.JSONDecodeError as error:
            raise ReportError(f"{path} does not parse: {error}") from error
        for name, count in counts.items():
            totals[name] += int(count)
    return totals, files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage.dat")
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions.txt"))
    parser.add_argument("--points", nargs="+", required=True, help="folders holding cover_points.json files")
    parser.add_argument("--output", help="full report file")
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    args = parser.parse_args()

    out = []
    try:
        exclusions = read_exclusions(args.exclusions)
        design = set(rtl_files())
        points, excluded = read_coverage(args.data, design, exclusions)
        line_counts, branches = figures(points)
        totals, point_files = cover_points(args.points)
    except (OSError, ReportError) as error:
        print(f"coverage report: {error}")
        return 1

    # Design files that Verilator gave no line point, every code line counted as not hit
    unmeasured = {}
    for name in sorted(design):
        if not name.endswith(".sv") or line_counts.get(name) or any(fnmatch.fnmatch(name, p) for p, _ in exclusions):
            continue
        try:
            unmeasured[name] = code_lines(name)
        except OSError as error:
            print(f"coverage report: {error}")
            return 1

    # Per file, worst first
    rows = []
    for name in sorted(set(line_counts) | set(branches) | set(unmeasured)):
        arms = branches[name]
        branch_hit = sum(1 for count in arms if count)
        if name in unmeasured:
            rows.append((0.0, name, 0, unmeasured[name], branch_hit, len(arms)))
            continue
        lines = line_counts[name]
        line_hit = sum(1 for count in lines.values() if count)
        rows.append((floor_percent(line_hit, len(lines)), name, line_hit, len(lines), branch_hit, len(arms)))
    out.append(f"{'file':58} {'lines':>19} {'branches':>19}")
    for percent, name, line_hit, line_total, branch_hit, branch_total in sorted(rows):
        branch_percent = floor_percent(branch_hit, branch_total)
        out.append(
            f"{name:58} {line_hit:5}/{line_total:<5} {percent:6.2f}% {branch_hit:5}/{branch_total:<5} {branch_percent:6.2f}%"
        )
    for pattern, reason in exclusions:
        out.append(f"excluded {pattern}: {excluded[pattern]} points ({reason})")
    if unmeasured:
        out.append(
            f"design files without any line point, their {sum(unmeasured.values())} code lines counted as not hit: "
            + ", ".join(unmeasured)
        )

    line_hit = sum(row[2] for row in rows)
    line_total = sum(row[3] for row in rows)
    branch_hit = sum(row[4] for row in rows)
    branch_total = sum(row[5] for row in rows)
    line_figure = floor_percent(line_hit, line_total)
    branch_figure = floor_percent(branch_hit, branch_total)

    # Cover points by group
    out.append("")
    out.append(f"cover points from {len(point_files)} files")
    groups = defaultdict(list)
    missed_points = [name for name in totals if not totals[name]]
    for name in totals:
        groups[name.split("/")[0]].append(name)
    for group, names in groups.items():
        hit = [name for name in names if totals[name]]
        missed = [name for name in names if not totals[name]]
        out.append(f"{group}: {len(hit)} of {len(names)} hit")
        out.append(f"  hit: {' '.join(n.split('/', 1)[1] + '=' + str(totals[n]) for n in hit) or '-'}")
        out.append(f"  missed: {' '.join(n.split('/', 1)[1] for n in missed) or '-'}")

    out.append("")
    out.append(f"line coverage: {line_figure:.2f}% ({line_hit} of {line_total} lines), target {args.line_target}%")
    out.append(
        f"branch coverage: {branch_figure:.2f}% ({branch_hit} of {branch_total} branches), target {args.branch_target}%"
    )
    text = "\n".join(out)
    if args.output:
        Path(args.output).write_text(text + "\n")
    # The cover point lists go to the report file only when one is given
    print(text if not args.output else "\n".join(line for line in out if not line.startswith("  ")))

    failed = False
    if line_total == 0 or branch_total == 0:
        print("coverage report: no line or no branch point counted")
        failed = True
    if line_figure < args.line_target:
        print(f"line coverage {line_figure:.2f}% is below its target of {args.line_target}%")
        failed = True
    if branch_figure < args.branch_target:
        print(f"branch coverage {branch_figure:.2f}% is below its target of {args.branch_target}%")
        failed = True
    if missed_points:
        print(f"{len(missed_points)} cover points missed: {' '.join(missed_points)}")
        failed = True
    if unmeasured:
        print(f"{len(unmeasured)} design files without any line point and without an exclusion: {' '.join(unmeasured)}")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
