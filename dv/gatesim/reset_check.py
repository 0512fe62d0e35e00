#!/usr/bin/env python3
"""Gate-level reset check: every control output is known and at its reset value around the end of reset."""
import argparse
import re
from pathlib import Path

from gatesim_common import SIMULATORS, check_models, fail, macro_models, netlist_ports, run_step, strip_specify

# Expected value in the last reset cycle and in the first cycle after reset,
# or None where only a known value is required. The whole block follows the
# reset table of the interface specification (Clock and reset).
BLOCK = {
    "req_credit": (0, None),
    "res_valid": (0, 0),
    "m_axi_arvalid": (0, 0),
    "m_axi_rready": (0, 1),
    "mmu_req_valid": (0, 0),
    "mmu_rsp_ready": (0, 1),
    "pready": (0, 1),
    "pslverr": (0, 0),
    "prdata": (0, None),
    "irq": (0, 0),
}
# Units: nothing has been accepted yet, so no valid, request, completion,
# error, parked warp or overflow is raised
UNIT_RULES = [
    (r"pready", (0, 1)),
    (r"pslverr|irq|.*parked|overflow", (0, 0)),
    (r".*valid|.*_req|.*_go|pop|clear_overflow|.*_pending|done|.*_error", (0, 0)),
    (r".*ready", (None, None)),
]


def expected_values(unit, outputs):
    if unit == "abt_tmu":
        missing = set(BLOCK) - set(outputs)
        if missing:
            fail(f"netlist lacks outputs {', '.join(sorted(missing))}")
        return dict(BLOCK)
    checks = {}
    for name in outputs:
        for pattern, values in UNIT_RULES:
            if re.fullmatch(pattern, name):
                checks[name] = values
                break
    if not checks:
        fail(f"no control output of {unit} matched")
    return checks


def testbench(top, port_list, checks, reset_cycles):
    lines = ["`timescale 1ns/10ps", "module gatesim_tb;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]
    lines += ["  integer low_edges = 0;"]
    for direction, width, name in port_list:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        init = f" = {width}'d0" if direction == "input" else ""
        lines.append(f"  {kind} [{width - 1}:0] {name}{init};")
    connections = ",\n".join(f"      .{name}({name})" for _, _, name in port_list)
    lines += [f"  {top} dut (\n{connections}\n  );", "", "  always #1.5625 clk = ~clk;", ""]
    lines += ["  always @(posedge clk) if (rst_n === 1'b0) low_edges <= low_edges + 1;", ""]

    # rst_n is low from time zero and rises half a nanosecond after the last
    # edge that samples it low. Before that first edge every flop is still X,
    # so the reset values are sampled after it, in the last reset cycle.
    lines += ["  initial begin", f"    repeat ({reset_cycles}) @(posedge clk);", "    #0.5;"]
    lines += [f'    $display("CHECK reset {name} %b", {name});' for name in checks]
    lines += ["    rst_n = 1'b1;", "    @(posedge clk);", "    #0.5;"]
    lines += [f'    $display("CHECK after {name} %b", {name});' for name in checks]
    lines += ['    $display("EDGES %0d", low_edges);', "    $finish;", "  end", "endmodule", ""]
    return "\n".join(lines)


def build_icarus(bench, netlist, sources, build, timeout, memory):
    image = build / "gatesim.vvp"
    command = ["iverilog", "-g2012", "-o", image, "-s", "gatesim_tb", bench, netlist] + sources
    image.unlink(missing_ok=True)
    log = run_step("build", command, build, timeout, memory, log=build / "build.log")
    # iverilog's exit status is its error count modulo 256, so 256 errors exit 0
    if not image.is_file() or re.search(r"\berror\b", log, re.I):
        fail(f"build errors, see {build / 'build.log'}")
    return [["vvp", "-n", image]]


def build_verilator(bench, netlist, sources, build, timeout, memory, jobs, seeds):
    objects = build / "obj"
    # Verilator has no X, so every flop and RAM word starts from a value drawn
    # by the run's seed. The generated C++ is compiled without optimization
    # because the check runs for a few cycles only.
    command = ["verilator", "--main", "--exe", "--timing", "--top-module", "gatesim_tb", "--timescale", "1ns/10ps"]
    command += ["--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
    command += ["-Wno-SPECIFYIGN", "--verilate-jobs", str(jobs), "-Mdir", objects, "-o", "gatesim_tb"]
    run_step("verilate", command + [bench, netlist] + sources, build, timeout, memory, log=build / "verilate.log")
    command = ["make", "-C", objects, "-f", "Vgatesim_tb.mk", "-j", str(jobs)]
    command += [f"{level}=-O0" for level in ("OPT_FAST", "OPT_SLOW", "OPT_GLOBAL")]
    run_step("compile", command, build, timeout, memory, log=build / "compile.log")
    image = objects / "gatesim_tb"
    starts = [["+verilator+rand+reset+0"], ["+verilator+rand+reset+1"]]
    starts += [["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] for seed in range(1, seeds + 1)]
    return [[image] + start for start in starts]


def sample(stdout):
    seen = {}
    edges = None
    for line in stdout.splitlines():
        if line.startswith("EDGES "):
            edges = int(line.split()[1])
        elif line.startswith("CHECK "):
            match = re.fullmatch(r"CHECK (reset|after) (\w+) ([01xzXZ]+)", line)
            if not match:
                fail(f"unparsed simulator line {line!r}")
            seen[(match[1], match[2])] = match[3].lower()
    return seen, edges


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--cells", required=True, nargs="+", type=Path)
    # The specification's minimum reset is one cycle of rst_n sampled low
    parser.add_argument("--reset-cycles", type=int, default=1)
    parser.add_argument("--simulator", choices=SIMULATORS, default="icarus")
    parser.add_argument("--seeds", type=int, default=4, help="random starts in Verilator, after all-zero and all-one")
    parser.add_argument("--specify", choices=("keep", "drop"), default="keep", help="cell models' specify blocks")
    parser.add_argument("--timeout", type=float, default=7200, help="seconds per tool step")
    parser.add_argument("--memory", type=float, default=0, help="address-space limit per tool step in GB")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    if args.reset_cycles < 1:
        fail("--reset-cycles must be at least 1")
    if args.seeds < 1:
        fail("--seeds must be at least 1")
    if not args.netlist.is_file():
        fail(f"missing netlist {args.netlist}")
    args.netlist, args.build = args.netlist.resolve(), args.build.resolve()
    text = args.netlist.read_text()
    top = f"{args.unit}_flat" if re.search(rf"^module {args.unit}_flat\b", text, re.M) else args.unit
    port_list = [(direction, int(msb or 0) + 1, name) for direction, msb, name in netlist_ports(text, top)]
    checks = expected_values(args.unit, [name for direction, _, name in port_list if direction == "output"])

    args.build.mkdir(parents=True, exist_ok=True)
    cells = [path.resolve() for path in args.cells]
    models = macro_models(text)
    check_models(text, models + cells)
    if args.specify == "drop":
        cells = strip_specify(cells, args.build / "cells")
    bench = args.build / "gatesim_tb.v"
    bench.write_text(testbench(top, port_list, checks, args.reset_cycles))

    print(f"{args.unit} ({top}) in {args.simulator}, specify blocks {args.specify}")
    if args.simulator == "icarus":
        runs = build_icarus(bench, args.netlist, models + cells, args.build, args.timeout, args.memory)
    else:
        runs = build_verilator(
            bench, args.netlist, models + cells, args.build, args.timeout, args.memory, args.jobs, args.seeds
        )
    starts = []
    for index, command in enumerate(runs):
        name = "run" if len(runs) == 1 else f"run{index}"
        stdout = run_step(name, command, args.build, args.timeout, args.memory, log=args.build / f"{name}.log")
        seen, edges = sample(stdout)
        if edges != args.reset_cycles:
            fail(f"{name}: rst_n was sampled low at {edges} edges, not {args.reset_cycles}")
        starts.append(seen)

    errors = 0
    cycles = f"{args.reset_cycles} cycle{'s' if args.reset_cycles > 1 else ''}"
    if args.simulator == "icarus":
        start = "every flop starts at X"
    else:
        start = f"{len(starts)} starts (all zero, all one, random seeds 1 to {args.seeds})"
    print(f"{args.unit}: reset held {cycles}, {start}, macro models: {' '.join(p.stem for p in models) or 'none'}")
    for name, values in checks.items():
        for phase, value in zip(("reset", "after"), values):
            found = [seen.get((phase, name)) for seen in starts]
            if None in found:
                fail(f"no {phase} value of {name}")
            # An output that is unknown in Icarus, or that differs between
            # starts in Verilator, depends on a flop that reset did not reach
            bits = found[0]
            ok = all(not re.search("[xz]", each) for each in found) and len(set(found)) == 1
            ok = ok and (value is None or int(bits, 2) == value)
            errors += not ok
            want = "known" if value is None else str(value)
            shown = bits if len(bits) <= 16 else bits[:16] + "..."
            if len(set(found)) > 1:
                shown += f" ({len(set(found))} values over the starts)"
            print(f"  {'ok  ' if ok else 'FAIL'} {phase:5} {name:24} {shown}  expected {want}")
    if errors:
        fail(f"{errors} reset check(s) failed")
    print(f"{args.unit}: {len(checks)} control outputs known and at their reset values")


if __name__ == "__main__":
    main()
