#!/usr/bin/env python3
"""Runs a cocotb test module on a gate-level netlist in Icarus Verilog or Verilator."""
import argparse
import re
import shutil
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

from gatesim_common import (SIMULATORS, check_models, fail, macro_models, measurement, netlist_ports, strip_specify,
                            zero_start)
from reset_check import expected_values

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent


def wrapper(bench, top, ports, renames, tied):
    """A bench top with the unit bench's port names around the netlist's flat shell."""
    outer = []
    connections = []
    for direction, msb, name in ports:
        width = f"[{msb}:0] " if msb else ""
        if name in tied:
            connections.append(f"      .{name}({int(msb or 0) + 1}'d0)")
            continue
        outside = rename(name, renames)
        outer.append(f"    {direction} wire {width}{outside}")
        connections.append(f"      .{name}({outside})")
    return (
        f"module {bench} (\n" + ",\n".join(outer) + "\n);\n"
        f"  {top} dut (\n" + ",\n".join(connections) + "\n  );\nendmodule\n"
    )


def control_outputs(top, ports, renames):
    """Outputs the X watch samples, under their names in the bench.

    These are the outputs of the reset check, without read data, and every
    other valid, ready, credit or done.
    """
    unit = top[: -len("_flat")] if top.endswith("_flat") else top
    outputs = [name for direction, _, name in ports if direction == "output"]
    names = [name for name in expected_values(unit, outputs) if name != "prdata"]
    names += [name for name in outputs if re.fullmatch(r".*(valid|ready|credit|done)", name) and name not in names]
    return [rename(name, renames) for name in names]


def rename(name, renames):
    for old, new in renames:
        if name.startswith(old):
            return new + name[len(old) :]
    return name


def report(name, build, start):
    """The step's /usr/bin/time figures, or its wall time alone where it ran without the timer."""
    if (build / f"{name}.time").is_file():
        print(f"  {name}: {measurement(build / f'{name}.time')}", flush=True)
    else:
        print(f"  {name}: {time.monotonic() - start:.1f} s wall, not measured further", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--top", required=True, help="netlist module")
    parser.add_argument("--bench", help="toplevel name the tests expect, when it differs from --top")
    parser.add_argument("--bench-sources", nargs="*", default=[], type=Path,
                        help="files of a bench top written for the unit, used instead of a generated one")
    parser.add_argument("--rename", nargs="*", default=[], help="OLD=NEW port name prefixes")
    parser.add_argument("--tie", nargs="*", default=[], help="netlist inputs held at zero")
    parser.add_argument("--tests", required=True, type=Path, help="folder of the unit bench or test module")
    parser.add_argument("--module", required=True)
    parser.add_argument("--testcase", nargs="*", default=None)
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--cells", required=True, nargs="+", type=Path)
    parser.add_argument("--seed", default="12345")
    parser.add_argument("--simulator", choices=SIMULATORS, default="icarus")
    parser.add_argument("--specify", choices=("keep", "drop"), default="keep", help="cell models' specify blocks")
    parser.add_argument("--opt", default="-O0", help="C++ optimization of the Verilator model")
    parser.add_argument("--start", choices=("x", "zero"), default="x",
                        help="Icarus start state of every flop and RAM word")
    args = parser.parse_args()

    if not args.netlist.is_file():
        fail(f"missing netlist {args.netlist}")
    # The runner changes folder, so every path is made absolute
    args.netlist, args.build, args.tests = (path.resolve() for path in (args.netlist, args.build, args.tests))
    args.cells = [path.resolve() for path in args.cells]
    args.bench_sources = [(ROOT / path).resolve() for path in args.bench_sources]
    for path in args.bench_sources:
        if not path.is_file():
            fail(f"missing bench source {path}")
    if args.bench_sources and not args.bench:
        fail("--bench-sources needs --bench")
    text = args.netlist.read_text()
    models = macro_models(text)
    check_models(text, models + args.cells)
    args.build.mkdir(parents=True, exist_ok=True)
    if args.specify == "drop":
        args.cells = strip_specify(args.cells, args.build / "cells")
    netlist = args.netlist
    if args.start == "zero":
        if args.simulator != "icarus":
            fail("--start zero is for Icarus; Verilator starts from the values its seed draws")
        netlist, args.cells = zero_start([args.netlist] + args.cells, args.build / "zero")
    sources = [netlist] + models + args.cells
    toplevel = args.top
    renames = [tuple(item.split("=", 1)) for item in args.rename]
    ports = netlist_ports(text, args.top)
    watch = control_outputs(args.top, ports, renames)
    if args.simulator == "verilator" and not args.bench:
        # Only the top level is public in Verilator, so the netlist goes one level down
        args.bench = f"{args.top}_ports"
    if args.bench_sources:
        sources = args.bench_sources + sources
        toplevel = args.bench
    elif args.bench and args.bench != args.top:
        bench = args.build / f"{args.bench}.v"
        bench.write_text(wrapper(args.bench, args.top, ports, renames, set(args.tie)))
        sources.insert(0, bench)
        toplevel = args.bench

    for path in (args.tests, ROOT / "dv" / "tb"):
        sys.path.insert(0, str(path))
    from cocotb_tools.runner import Icarus, Verilator

    timer = shutil.which("time", path="/usr/bin")

    def timed(commands, name):
        """Each step under /usr/bin/time, for its wall time, CPU time and peak memory."""
        if not timer or len(commands) != 1:
            return commands
        return [[timer, "-v", "-o", str(args.build / f"{name}.time")] + list(commands[0])]

    build_args = []
    plusargs = []
    if args.simulator == "verilator":

        class GateRunner(Verilator):
            def _build_command(self):
                commands = super()._build_command()
                if commands[-1][0] != "make" or "--public-flat-rw" not in commands[0]:
                    fail(f"unexpected model build commands {commands}")
                # Every net public keeps every cell's wires apart in the model
                # and took Verilator past 1.5 GB on a 25,000-cell unit. The tests
                # drive and read only the ports of the top level.
                commands[0][commands[0].index("--public-flat-rw") : commands[0].index("--public-flat-rw") + 1] = [
                    "--public-depth",
                    "1",
                ]
                commands[-1] += [f"{level}={args.opt}" for level in ("OPT_FAST", "OPT_SLOW", "OPT_GLOBAL")]
                return commands

        runner = GateRunner()
        # Flops and RAM words start from values drawn by the seed, as Verilator has no X
        build_args = ["--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
        build_args += ["-Wno-SPECIFYIGN"]
        plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
    else:

        class TimedIcarus(Icarus):
            def _build_command(self):
                return timed(super()._build_command(), "build")

            def _test_command(self):
                return timed(super()._test_command(), "test")

        runner = TimedIcarus()
        if args.start == "zero":
            build_args = ["-DABT_GATESIM_ZERO_START"]
    for name in ("build", "test"):
        (args.build / f"{name}.time").unlink(missing_ok=True)
    start = time.monotonic()
    try:
        runner.build(
            sources=sources,
            hdl_toplevel=toplevel,
            build_dir=args.build,
            build_args=build_args,
            timescale=("1ns", "1ps"),
            # A netlist copied with its old time stamp must not reuse the last build
            always=True,
            log_file=args.build / "build.log",
        )
    except Exception as error:
        fail(f"{args.simulator} build failed ({str(error).splitlines()[0] if str(error) else 'no message'}), see {args.build / 'build.log'}")
    report("build", args.build, start)
    xml = args.build / "results.xml"
    xml.unlink(missing_ok=True)
    start = time.monotonic()
    runner.test(
        test_module=args.module,
        hdl_toplevel=toplevel,
        testcase=args.testcase,
        build_dir=args.build,
        test_dir=args.build,
        results_xml=str(xml),
        seed=args.seed,
        plusargs=plusargs,
        extra_env={"GATESIM_CONTROL": " ".join(watch)},
        log_file=args.build / "test.log",
    )
    report("test", args.build, start)
    if not xml.is_file():
        fail("no results file")
    cases = list(ET.parse(xml).getroot().iter("testcase"))
    if not cases:
        fail("no test ran")
    failed = 0
    for case in cases:
        ok = all(case.find(tag) is None for tag in ("failure", "error", "skipped"))
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'}  gate:{args.module}:{case.get('name')}")
    print(f"{len(cases) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
