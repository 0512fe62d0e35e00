#!/usr/bin/env python3
"""Builds and runs every testbench, then prints one 'N passed, N failed' line."""
import argparse
import concurrent.futures
import copy
import os
import subprocess
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TB = ROOT / "dv" / "tb"
UNIT = ROOT / "dv" / "unit"
COVERAGE_DATA = "coverage.dat"
COVER_POINTS = "cover_points.json"


def file_list(*names):
    sources = []
    for name in names:
        for line in (ROOT / name).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                sources.append(ROOT / line)
    return sources


def known_failures():
    listed = {}
    path = ROOT / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                listed[name] = reason.strip()
    return listed


def parse_results(xml_path, bench):
    outcomes = []
    if not xml_path.exists():
        return [(f"{bench}:results", False, "no results file")]
    for case in ET.parse(xml_path).getroot().iter("testcase"):
        name = f"{bench}:{case.get('name')}"
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        # A skipped test is a check that did not run, so it counts as failed
        outcomes.append((name, not (failed or skipped), "skipped" if skipped else ""))
    if not outcomes:
        outcomes.append((f"{bench}:results", False, "no test ran"))
    return outcomes


def run_parallel(run_one, items, jobs):
    """Runs every item on its own thread and joins the outcomes in item order."""
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for result in pool.map(run_one, items):
            outcomes += result
    return outcomes


def run_top(build, selected, seed, jobs, coverage=False):
    from cocotb_tools.runner import get_runner

    runner = get_runner("verilator")
    build_dir = build / "top"
    # The runner hands sys.path to the simulator as PYTHONPATH
    for path in (TB / "tests", TB):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    sources = file_list("rtl/abt_tmu.f", "rtl/chk.f")
    try:
        runner.build(
            sources=sources,
            hdl_toplevel="abt_tmu",
            build_dir=build_dir,
            build_args=[
                "--assert",
                "-Wno-fatal",
                "-Wno-DECLFILENAME",
                "-O2",
                "--x-assign", "unique",
                "--x-initial", "unique",
                "-j", os.environ.get("ABT_BUILD_JOBS", str(os.cpu_count() or 2)),
                "--public-flat-rw",
            ]
            + (["--coverage-line"] if coverage else []),
            log_file=build_dir / "build.log",
        )
    except Exception as error:  # a bench that does not build is a failure
        return [("top:build", False, str(error))]

    modules = sorted(p.stem for p in (TB / "tests").glob("test_*.py"))
    modules = [m for m in modules if not selected or any(s in m for s in selected)]

    def run_module(module):
        xml = build_dir / f"{module}.xml"
        xml.unlink(missing_ok=True)
        test_dir = build_dir / "run" / module
        test_dir.mkdir(parents=True, exist_ok=True)
        # Counts of an earlier run must not add to this one
        for stale in (COVERAGE_DATA, COVER_POINTS):
            (test_dir / stale).unlink(missing_ok=True)
        try:
            # Runner objects keep per-run state, so every thread takes its own copy
            copy.deepcopy(runner).test(
                test_module=module,
                hdl_toplevel="abt_tmu",
                build_dir=build_dir,
                test_dir=test_dir,
                results_xml=str(xml),
                seed=seed,
                plusargs=[
                    "+verilator+rand+reset+2",
                    f"+verilator+seed+{seed}",
                    f"+verilator+coverage+file+{test_dir / COVERAGE_DATA}",
                ],
                log_file=build_dir / f"{module}.log",
            )
        except Exception as error:
            # A checker that stops the simulation still leaves the earlier results
            result = parse_results(xml, f"top:{module}") if xml.exists() else []
            note = str(error).splitlines()[0] if str(error) else "simulator stopped"
            return result + [(f"top:{module}", False, note)]
        return parse_results(xml, f"top:{module}")

    return run_parallel(run_module, modules, jobs)


def run_unit(build, selected, jobs, coverage=False):
    benches = sorted(p for p in UNIT.iterdir() if (p / "Makefile").exists())
    benches = [b for b in benches if not selected or any(s in b.name for s in selected)]

    def run_bench(bench):
        xml = build / f"unit_{bench.name}.xml"
        xml.unlink(missing_ok=True)
        sim_build = build / f"unit_{bench.name}"
        env = dict(os.environ, COCOTB_RESULTS_FILE=str(xml), SIM_BUILD=str(sim_build))
        env["PATH"] = f"{Path(sys.executable).parent}:{env['PATH']}"
        if coverage:
            # The bench Makefiles add their own options to these
            env["EXTRA_ARGS"] = f"{env.get('EXTRA_ARGS', '')} --coverage-line".strip()
            env["PLUSARGS"] = f"{env.get('PLUSARGS', '')} +verilator+coverage+file+{sim_build / COVERAGE_DATA}".strip()
            (sim_build / COVERAGE_DATA).unlink(missing_ok=True)
        log = build / f"unit_{bench.name}.log"
        with open(log, "w") as handle:
            status = subprocess.run(["make", "-C", str(bench)], env=env, stdout=handle, stderr=subprocess.STDOUT)
        result = parse_results(xml, f"unit:{bench.name}")
        if status.returncode != 0 and all(ok for _, ok, _ in result):
            result.append((f"unit:{bench.name}:make", False, f"exit {status.returncode}, see {log.name}"))
        return result

    return run_parallel(run_bench, benches, jobs)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/sim")
    parser.add_argument("--seed", default="12345")
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--skip-unit", action="store_true")
    parser.add_argument("--skip-top", action="store_true")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) - 1))
    parser.add_argument(
        "--coverage", action="store_true", help="build with line and branch coverage and write coverage.dat per run"
    )
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    outcomes = []
    if not args.skip_unit:
        outcomes += run_unit(build, args.only, args.jobs, args.coverage)
    if not args.skip_top:
        outcomes += run_top(build, args.only, args.seed, args.jobs, args.coverage)

    listed = known_failures()
    passed = failed = unexpected = 0
    for name, ok, note in outcomes:
        if ok:
            passed += 1
            print(f"PASS  {name}")
            if name in listed:
                print(f"      listed as a known issue but passed: {name}")
            continue
        failed += 1
        if name in listed:
            print(f"FAIL  {name}  (known issue: {listed[name]})")
        else:
            unexpected += 1
            print(f"FAIL  {name}  {note}")
    print(f"{unexpected} unexpected failure(s)")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected or not outcomes else 0


if __name__ == "__main__":
    sys.exit(main())
