#!/usr/bin/env python3
"""Runs a cocotb test module on a gate-level netlist in Icarus Verilog or Verilator."""
import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

from gatesim_common import SIMULATORS, check_models, fail, macro_models, netlist_ports, strip_specify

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
        outside = name
        for old, new in renames:
            if name.startswith(old):
                outside = new + name[len(old) :]
        outer.append(f"    {direction} wire {width}{outside}")
        connections.append(f"      .{name}({outside})")
    return (
        f"module {bench} (\n" + ",\n".join(outer) + "\n);\n"
        f"  {top} dut (\n" + ",\n".join(connections) + "\n  );\nendmodule\n"
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--top", required=True, help="netlist module")
    parser.add_argument("--bench", help="toplevel name the tests expect, when it differs from --top")
    parser.add_argument("--rename", nargs="*", default=[], help="OLD=NEW port name prefixes")
    parser.add_argument("--tie", nargs="*", default=[], help="netlist inputs held at zero")
    parser.add_argument("--tests", required=True, type=Path, help="folder of the test module")
    parser.add_argument("--module", required=True)
    parser.add_argument("--testcase", nargs="*", default=None)
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--cells", required=True, nargs="+", type=Path)
    parser.add_argument("--seed", default="12345")
    parser.add_argument("--simulator", choices=SIMULATORS, default="icarus")
    parser.add_argument("--specify", choices=("keep", "drop"), default="keep", help="cell models' specify blocks")
    parser.add_argument("--opt", default="-O0", help="C++ optimization of the Verilator model")
    args = parser.parse_args()

    if not args.netlist.is_file():
        fail(f"missing netlist {args.netlist}")
    # The runner changes folder, so every path is made absolute
    args.netlist, args.build, args.tests = (path.resolve() for path in (args.netlist, args.build, args.tests))
    args.cells = [path.resolve() for path in args.cells]
    text = args.netlist.read_text()
    models = macro_models(text)
    check_models(text, models + args.cells)
    args.build.mkdir(parents=True, exist_ok=True)
    if args.specify == "drop":
        args.cells = strip_specify(args.cells, args.build / "cells")
    sources = [args.netlist] + models + args.cells
    toplevel = args.top
    if args.simulator == "verilator" and not args.bench:
        # Only the top level is public in Verilator, so the netlist goes one level down
        args.bench = f"{args.top}_ports"
    if args.bench and args.bench != args.top:
        renames = [tuple(item.split("=", 1)) for item in args.rename]
        bench = args.build / f"{args.bench}.v"
        bench.write_text(wrapper(args.bench, args.top, netlist_ports(text, args.top), renames, set(args.tie)))
        sources.insert(0, bench)
        toplevel = args.bench

    for path in (args.tests, ROOT / "dv" / "tb"):
        sys.path.insert(0, str(path))
    from cocotb_tools.runner import Verilator, get_runner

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
        runner = get_runner("icarus")
    try:
        runner.build(
            sources=sources,
            hdl_toplevel=toplevel,
            build_dir=args.build,
            build_args=build_args,
            timescale=("1ns", "1ps"),
            log_file=args.build / "build.log",
        )
    except Exception as error:
        fail(f"{args.simulator} build failed ({str(error).splitlines()[0] if str(error) else 'no message'}), see {args.build / 'build.log'}")
    xml = args.build / "results.xml"
    xml.unlink(missing_ok=True)
    runner.test(
        test_module=args.module,
        hdl_toplevel=toplevel,
        testcase=args.testcase,
        build_dir=args.build,
        test_dir=args.build,
        results_xml=str(xml),
        seed=args.seed,
        plusargs=plusargs,
        log_file=args.build / "test.log",
    )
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
