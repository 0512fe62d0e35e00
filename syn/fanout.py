#!/usr/bin/env python3
"""List the nets of one unit that drive more than a given number of loads."""

import argparse
import json
import os
import subprocess
import sys
import tempfile
from collections import Counter
from pathlib import Path

MACROS = ("fakeram7_64x256", "fakeram7_256x256", "fakeregfile_64x64", "fakeregfile_128x64")
GATE_OUTPUTS = {"Y", "Q"}
CLOCK_PINS = {"C", "clk"}


def netlist(top, root, lib_dir, json_path, keep_arith):
    """Flatten the unit to generic gates with Yosys and write it as JSON."""
    sources = [root / line for line in (root / "rtl/abt_tmu.f").read_text().split()]
    sources += [root / "rtl/lib/abt_macro_1p.sv", root / "rtl/lib/abt_macro_1r1w.sv"]
    shell = root / "syn/flat" / f"{top}_flat.sv"
    design = f"{top}_flat" if shell.exists() else top
    if shell.exists():
        sources.append(shell)
    script = [f"read_liberty -lib {lib_dir}/{macro}.lib" for macro in MACROS]
    script += [
        f"read_slang -D ABT_ASAP7_MACROS --top {design} " + " ".join(map(str, sources)),
        "flatten",
        "proc",
        "opt",
        "memory",
        "opt",
        "techmap t:$mul t:$macc t:$macc_v2 t:$alu %u %u %u %n" if keep_arith else "techmap",
        "opt",
        f"write_json {json_path}",
    ]
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    subprocess.run(["yosys", "-q", "-p", "; ".join(script)], check=True, env=env)
    return design


def fanout(json_path, design, limit):
    """Return (loads, driver, name) of every net bit above the limit."""
    data = json.loads(Path(json_path).read_text())
    module = data["modules"][design]
    blackboxes = {name: body["ports"] for name, body in data["modules"].items() if name != design}

    loads = Counter()
    drivers = {}
    sources = {}
    for port, body in module["ports"].items():
        for bit in body["bits"]:
            if body["direction"] == "input":
                drivers[bit] = "input"
            else:
                loads[bit] += 1
    for cell in module["cells"].values():
        kind = cell["type"]
        for pin, bits in cell["connections"].items():
            if kind in blackboxes:
                output = blackboxes[kind][pin]["direction"] == "output"
            elif pin in cell.get("port_directions", {}):
                output = cell["port_directions"][pin] == "output"
            else:
                output = pin in GATE_OUTPUTS
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if not output:
                    loads[bit] += pin not in CLOCK_PINS
                elif kind in blackboxes:
                    drivers[bit] = "macro"
                elif "DFF" in kind or "DLATCH" in kind:
                    drivers[bit] = "flop"
                else:
                    drivers[bit] = "logic"
                    sources[bit] = cell.get("attributes", {}).get("src", "")

    # Name each bit after its shortest public net name
    names = {}
    for name, body in module["netnames"].items():
        public = not name.startswith("$")
        for index, bit in enumerate(body["bits"]):
            if isinstance(bit, str):
                continue
            label = name if len(body["bits"]) == 1 else f"{name}[{index}]"
            rank = (not public, len(label))
            if bit not in names or rank < names[bit][0]:
                names[bit] = (rank, label)

    # An unnamed net is shown by the source line of its driver
    wide = []
    for bit, count in loads.items():
        if count > limit:
            name = names[bit][1] if bit in names else f"bit {bit}"
            if name.startswith("$") and sources.get(bit):
                name = sources[bit].split("|")[0]
            wide.append((count, drivers.get(bit, "none"), name))
    return sorted(wide, reverse=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("top", help="unit or block, for example abt_filter")
    parser.add_argument("--lib-dir", required=True, help="directory of the macro .lib files")
    parser.add_argument("--limit", type=int, default=256, help="list nets above this many loads")
    parser.add_argument("--all", action="store_true", help="list flop and macro driven nets too")
    parser.add_argument("--keep-arith", action="store_true",
                        help="leave multipliers and adders as word cells, one load per operand bit")
    args = parser.parse_args()

    root = Path(__file__).resolve().parent.parent
    with tempfile.TemporaryDirectory() as work:
        json_path = Path(work) / "netlist.json"
        design = netlist(args.top, root, args.lib_dir, json_path, args.keep_arith)
        wide = fanout(json_path, design, args.limit)
    shown = [row for row in wide if args.all or row[1] in ("logic", "input")]
    for count, driver, name in shown:
        print(f"{count:7d}  {driver:6s}  {name}")
    print(f"{args.top}: {len(wide)} nets above {args.limit} loads, {len(shown)} listed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
