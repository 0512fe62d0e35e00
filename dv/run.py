#!/usr/bin/env python3
"""Builds and runs every testbench, then prints one 'N passed, N failed' line."""
import argparse
import ast
import copy
import heapq
import os
import subprocess
import sys
import threading
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TB = ROOT / "dv" / "tb"
UNIT = ROOT / "dv" / "unit"
COVERAGE_DATA = "coverage.dat"
COVER_POINTS = "cover_points.json"
# Seconds per unit bench (build and run, dv/run.py --skip-top --jobs 2) and per top-level module
# or test function (dv/run.py --skip-unit --jobs 3), both on a loaded machine. Only their order
# matters: the heaviest ready job starts first, so that the longest one does not start last.
# For the top level, the results files of an earlier run in the same build folder take precedence.
MEASURED_SECONDS = {
    "unit:dsc": 237,
    "unit:cache": 159,
    "unit:filter": 150,
    "unit:lod": 112,
    "unit:addr": 109,
    "unit:ctrl": 90,
    "unit:miss": 55,
    "unit:utlb": 53,
    "top:test_ecc_rate.test_data_error_rate": 1102,
    "top:test_perf.test_axi_read_utilisation": 188,
    "top:test_update_window.test_own_clear_near_last_beat": 164,
    "top:test_bptc": 145,
    "top:test_perf.test_bilinear_throughput_16_textures": 138,
    "top:test_perf.test_bilinear_throughput_bc7": 133,
    "top:test_perf.test_bilinear_throughput_bc6h": 133,
    "top:test_review": 130,
    "top:test_perf.test_bilinear_throughput": 125,
    "top:test_update_window.test_invalidate_stalled_quad": 109,
    "top:test_idle_inputs.seed3": 100,
    "top:test_idle_inputs.seed4": 94,
    "top:test_soak.test_soak_mixed": 88,
    "top:test_model_cases.test_stalled_compare_keeps_bypass": 84,
    "top:test_update_window.test_invalidate_hits_on_set": 83,
    "top:test_fault_corners": 77,
    "top:test_memory.test_many_fills_outstanding": 76,
    "top:test_update_window.test_reset_near_last_beat": 74,
    "top:test_soak.test_soak_fault_pressure": 72,
    "top:test_parity.test_fifo_payload_last_pass": 66,
    "top:test_ordering": 64,
    "top:test_fault_bursts": 64,
    "top:test_parity.test_fifo_payload_first_pass": 63,
    "top:test_parity.test_state_parity_reused_slot": 57,
    "top:test_ecc_rate.test_anisotropic_recovery": 57,
    "top:test_cover": 56,
    "top:test_spec_registers": 55,
    "top:test_model_cases.test_invalidate_with_quad_stalled_at_tag": 50,
    "top:test_dsc_meta": 49,
    "top:test_soak.test_soak_reset": 48,
    "top:test_errors": 46,
    "top:test_model_cases.test_fifo_payload_error_end_of_quad": 40,
    "top:test_idle_inputs.seed1": 55,
    "top:test_model_cases.test_locked_set_clears_without_invalidate": 34,
    "top:test_park": 33,
    "top:test_model_cases.test_stale_slot_address_refetch": 33,
    "top:test_spec_sampling": 32,
    "top:test_model_cases.test_kill_mark_bypass": 31,
    "top:test_memory.test_walks_and_page_sizes": 29,
    "top:test_ecc": 28,
    "top:test_model_cases.test_invalidate_with_hit_held_at_tag": 28,
    "top:test_random": 27,
    "top:test_parity.test_fifo_side_one_copy": 27,
    "top:test_clear_point": 20,
    "top:test_parity.test_tag_parity": 19,
    "top:test_parity.test_state_parity_at_head": 19,
    "top:test_reset": 15,
    "top:test_reset_points.test_reset_at_port_events": 33,
    "top:test_reset_points.test_reset_at_random_edges": 27,
    "top:test_reset_points.test_reset_at_register_accesses": 26,
    "top:test_reset_points.test_reset_at_memory_events": 25,
    "top:test_reset_points.test_reset_during_reset_credits": 21,
    "top:test_reset_points.test_reset_at_access_setup": 15,
    "top:test_reset_points.test_reset_at_fill_beats": 14,
    "top:test_memory.test_out_of_order_fills": 14,
    "top:test_perf.test_miss_latency": 14,
    "top:test_model_cases.test_cancel_before_park_applied": 14,
    "top:test_parity.test_request_ram_errors": 12,
    "top:test_parity.test_reference_count_errors": 12,
    "top:test_nearest": 12,
    "top:test_parity.test_state_parity_fill_in_flight": 11,
    "top:test_prefetch": 11,
    "top:test_model_cases.test_refetch_pending_at_detect": 8,
    "top:test_model_cases.test_bad_count_cleared_under_traffic": 8,
    "top:test_memory.test_invalidate": 7,
    "top:test_cube": 7,
    "top:test_parity.test_miss_entry_double_bit": 5,
    "top:test_design_cases": 3,
    "top:test_smoke": 2,
    "top:test_counters": 1,
}
# Modules run as one simulation per test function, because one module would be the longest job or
# because each of its cases must start from the random values of power-on
SPLIT_MODULES = ("test_ecc_rate", "test_first_use", "test_memory", "test_model_cases", "test_parity", "test_perf",
                 "test_refetch_timing", "test_reset_points", "test_soak", "test_update_window")
# Modules run as several simulations on different seeds, so that the unreset flops start from
# other values. Simulation k of a module runs on the run's seed plus k and is named seed<k>.
SEED_RUNS = {"test_first_use": 2, "test_idle_inputs": 4}
# Tests of a unit bench that also run alone under each reset seed listed. Flops and RAM words without
# a reset start from random values only at time zero, so only the first test of a simulation sees
# them, and these tests each get simulations of their own.
FRESH_RUNS = {
    "addr": (("test_addr.test_unloaded_data",), (1, 2)),
    "cache": (("test_cache.random_traffic", "test_cache.random_errors", "test_cache.miss_table_random_errors",
               "test_cache.corner_texel_shares_bank", "test_cache.fifo_payload_error_with_line_errors",
               "test_cache.invalidates_under_traffic", "test_cache.one_cycle_reset"), (3, 5, 7)),
    "ctrl": (("test_fe.hold_before_arrival", "test_fe.cancel_before_arrival",
              "test_fe.request_ram_errors_wait_for_records", "test_retfault.results_wait_for_credits",
              "test_retfault.fault_parks_warp", "test_regs.reset_values"), (1, 2, 3)),
    "dsc": (("test_dsc.block_enable_sequence",), (1, 2, 3)),
    "filter": (("test_filter.status_and_null", "test_filter.bilinear_border", "test_filter.cube_corners",
                "test_filter.unwritten_border_entries", "test_filter.one_cycle_reset"), (3, 5, 7)),
    "miss": (("test_miss.random_start",), (1, 2, 3, 4)),
    "utlb": (("test_utlb.random_start",), (1, 2, 3, 4)),
}
FRESH_SECONDS = 20
# A module or bench that has not been timed yet is taken as a long one, so that it starts early
DEFAULT_MODULE_SECONDS = 300
DEFAULT_UNIT_SECONDS = 120
# C++ optimization of the top level's hot code. GCC at Verilator's default -Os spent
# 296 s on one 1.6 MB file of input logic that -O1 compiles in 5 s.
TOP_OPT_FAST = "-O1"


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


class Scheduler:
    """Runs jobs on a fixed number of threads, always the heaviest job that is ready first.

    A job may add further jobs, as the top-level build adds its test modules, so the modules
    start as soon as their simulator exists while the unit benches still run.
    """

    def __init__(self, jobs):
        self.jobs = jobs
        self.ready = []
        self.running = 0
        self.count = 0
        self.results = {}
        self.condition = threading.Condition()

    def add(self, key, weight, job):
        with self.condition:
            heapq.heappush(self.ready, (-weight, self.count, key, job))
            self.count += 1
            self.condition.notify()

    def _worker(self):
        while True:
            with self.condition:
                while not self.ready and self.running:
                    self.condition.wait()
                if not self.ready:
                    self.condition.notify_all()
                    return
                _, _, key, job = heapq.heappop(self.ready)
                self.running += 1
            try:
                result = job()
            except Exception as error:  # a job that crashes is a failure, not a hang
                result = [(f"{key}", False, f"runner error: {error}")]
            with self.condition:
                self.results[key] = result
                self.running -= 1
                self.condition.notify_all()

    def run(self):
        threads = [threading.Thread(target=self._worker) for _ in range(max(1, self.jobs))]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        return self.results


def weight_of(key, measured, default):
    """Seconds a module took in the last run in this build folder, else in the table."""
    return measured.get(key, MEASURED_SECONDS.get(key, default))


def measured_seconds(folder):
    """Seconds of an earlier top-level run per module and per test function, from its results files."""
    seconds = {}
    for xml in folder.glob("*.xml"):
        try:
            cases = list(ET.parse(xml).getroot().iter("testcase"))
        except ET.ParseError:
            continue
        module = xml.stem.split(".")[0]
        for case in cases:
            time = float(case.get("time", 0) or 0)
            function = case.get("name", "").split("/")[0]
            for key in (f"top:{module}", f"top:{module}.{function}"):
                seconds[key] = seconds.get(key, 0.0) + time
    return seconds


def test_functions(module):
    """Names of the cocotb tests of a module, in file order, read from its source."""
    tree = ast.parse((TB / "tests" / f"{module}.py").read_text())
    names = []
    for node in tree.body:
        if isinstance(node, (ast.FunctionDef, ast.AsyncFunctionDef)):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                if isinstance(target, ast.Attribute) and target.attr == "test":
                    names.append(node.name)
                    break
    return names


def add_top(scheduler, build, selected, seed, coverage=False):
    """Adds the top-level build, which adds the simulations of the test modules when it has built.

    A module listed in SPLIT_MODULES runs one simulation per test function, so that its tests
    run side by side. cocotb seeds every test from its own name, so a test draws the same
    numbers alone as in the whole module.
    """
    from cocotb_tools.runner import Verilator

    class TopRunner(Verilator):
        def _build_command(self):
            commands = super()._build_command()
            # The make step of the model takes the level as a command-line variable
            if commands[-1][0] != "make" or "-f" not in commands[-1]:
                raise RuntimeError(f"unexpected model build command {commands[-1]}")
            commands[-1].append(f"OPT_FAST={TOP_OPT_FAST}")
            return commands

    runner = TopRunner()
    build_dir = build / "top"
    # The runner hands sys.path to the simulator as PYTHONPATH
    for path in (TB / "tests", TB):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    sources = file_list("rtl/abt_tmu.f", "rtl/chk.f")
    modules = sorted(p.stem for p in (TB / "tests").glob("test_*.py"))
    modules = [m for m in modules if not selected or any(s in m for s in selected)]
    measured = measured_seconds(build_dir)
    simulations = []
    for module in modules:
        names = test_functions(module) if module in SPLIT_MODULES else []
        runs = range(1, SEED_RUNS[module] + 1) if module in SEED_RUNS else [None]
        simulations += [(module, name, run) for name in names or [None] for run in runs]

    def stem_of(module, name, run):
        return module + (f".{name}" if name else "") + (f".seed{run}" if run else "")

    def build_job():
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
        for module in modules:
            # Counts of an earlier run must not add to this one, whether it ran whole or in parts
            for stale in (COVERAGE_DATA, COVER_POINTS):
                for path in (build_dir / "run" / module).glob(f"**/{stale}"):
                    path.unlink()
            for stale in build_dir.glob(f"{module}.*xml"):
                stale.unlink()
        for module, name, run in simulations:
            key = f"top:{stem_of(module, name, run)}"
            weight = weight_of(key, measured, DEFAULT_MODULE_SECONDS)
            scheduler.add(key, weight, lambda module=module, name=name, run=run: run_module(module, name, run))
        return []

    def run_module(module, name, run):
        stem = stem_of(module, name, run)
        xml = build_dir / f"{stem}.xml"
        test_dir = build_dir / "run" / module / (name or "") / (f"seed{run}" if run else "")
        test_dir.mkdir(parents=True, exist_ok=True)
        bench = f"top:{module}" + (f".seed{run}" if run else "")
        run_seed = str(int(seed) + run) if run else seed
        try:
            # Runner objects keep per-run state, so every thread takes its own copy
            copy.deepcopy(runner).test(
                test_module=module,
                test_filter=rf"\.{name}(/.*)?$" if name else None,
                hdl_toplevel="abt_tmu",
                build_dir=build_dir,
                test_dir=test_dir,
                results_xml=str(xml),
                seed=run_seed,
                plusargs=[
                    "+verilator+rand+reset+2",
                    f"+verilator+seed+{run_seed}",
                    f"+verilator+coverage+file+{test_dir / COVERAGE_DATA}",
                ],
                log_file=build_dir / f"{stem}.log",
            )
        except Exception as error:
            # A checker that stops the simulation still leaves the earlier results
            result = parse_results(xml, bench) if xml.exists() else []
            note = str(error).splitlines()[0] if str(error) else "simulator stopped"
            return result + [(f"top:{stem}", False, note)]
        return parse_results(xml, bench)

    # The build gates every simulation, so it goes first
    scheduler.add("top:build", float("inf"), build_job)
    return ["top:build"] + [f"top:{stem_of(*simulation)}" for simulation in simulations]


def add_unit(scheduler, build, selected, coverage=False):
    benches = sorted(p for p in UNIT.iterdir() if (p / "Makefile").exists())
    benches = [b for b in benches if not selected or any(s in b.name for s in selected)]

    def make_bench(bench, stem, label, extra_env, coverage_file):
        xml = build / f"{stem}.xml"
        xml.unlink(missing_ok=True)
        sim_build = build / f"unit_{bench.name}"
        env = dict(os.environ, COCOTB_RESULTS_FILE=str(xml), SIM_BUILD=str(sim_build), **extra_env)
        env["PATH"] = f"{Path(sys.executable).parent}:{env['PATH']}"
        if coverage:
            # The bench Makefiles add their own options to these
            env["EXTRA_ARGS"] = f"{env.get('EXTRA_ARGS', '')} --coverage-line".strip()
            env["PLUSARGS"] = f"{env.get('PLUSARGS', '')} +verilator+coverage+file+{sim_build / coverage_file}".strip()
            (sim_build / coverage_file).parent.mkdir(parents=True, exist_ok=True)
            (sim_build / coverage_file).unlink(missing_ok=True)
        log = build / f"{stem}.log"
        with open(log, "w") as handle:
            status = subprocess.run(["make", "-C", str(bench)], env=env, stdout=handle, stderr=subprocess.STDOUT)
        result = parse_results(xml, label)
        if status.returncode != 0 and all(ok for _, ok, _ in result):
            result.append((f"{label}:make", False, f"exit {status.returncode}, see {log.name}"))
        return result

    def fresh_runs(bench):
        tests, seeds = FRESH_RUNS.get(bench.name, ((), ()))
        return [(test, seed) for test in tests for seed in seeds]

    def run_fresh(bench, test, seed):
        module, name = test.split(".")
        result = make_bench(bench, f"unit_{bench.name}_{name}_seed{seed}", f"unit:{bench.name}",
                            {"COCOTB_TEST_FILTER": rf"^{module}\.{name}$", "RESET_SEED": str(seed)},
                            Path(f"{name}_seed{seed}") / COVERAGE_DATA)
        # Named as cocotb names a parametrized case, so that the main run's case keeps its name
        return [(f"{case}/reset_seed={seed}", ok, note) for case, ok, note in result]

    def run_bench(bench):
        result = make_bench(bench, f"unit_{bench.name}", f"unit:{bench.name}", {}, COVERAGE_DATA)
        # The single-test runs reuse the model, so they start only once it has built and run
        if (build / f"unit_{bench.name}.xml").exists():
            for test, seed in fresh_runs(bench):
                scheduler.add(f"unit:{bench.name}:{test}/reset_seed={seed}", FRESH_SECONDS,
                              lambda b=bench, t=test, s=seed: run_fresh(b, t, s))
        return result

    keys = []
    for bench in benches:
        # Their results files time the simulation alone, while the build takes most of a bench's time
        weight = MEASURED_SECONDS.get(f"unit:{bench.name}", DEFAULT_UNIT_SECONDS)
        scheduler.add(f"unit:{bench.name}", weight, lambda b=bench: run_bench(b))
        keys.append(f"unit:{bench.name}")
        keys += [f"unit:{bench.name}:{test}/reset_seed={seed}" for test, seed in fresh_runs(bench)]
    return keys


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
    # Unit benches and top-level modules share one pool, so the benches run while the top level builds
    scheduler = Scheduler(args.jobs)
    keys = []
    if not args.skip_unit:
        keys += add_unit(scheduler, build, args.only, args.coverage)
    if not args.skip_top:
        keys += add_top(scheduler, build, args.only, args.seed, args.coverage)
    results = scheduler.run()
    outcomes = []
    # A top level that did not build reports that alone, as its modules never started
    unbuilt = any(not ok for _, ok, _ in results.get("top:build", []))
    for key in keys:
        outcomes += results.get(key, [] if unbuilt else [(key, False, "did not run")])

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
