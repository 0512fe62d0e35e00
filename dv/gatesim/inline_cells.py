#!/usr/bin/env python3
"""Writes a netlist with every standard cell replaced by the gates of its platform model."""
import argparse
import re
import sys
from pathlib import Path

from gatesim_common import fail
from strip_specify import strip_module

MODULE = re.compile(r"^\s*module\s+(\w+)\s*\((.*?)\)\s*;(.*?)^\s*endmodule\b", re.S | re.M)
PRIMITIVE = re.compile(r"^\s*primitive\s+(\w+).*?^\s*endprimitive\b", re.S | re.M)
GATE = re.compile(r"(\w+)\s*(?:\w+\s*)?\((.*)\)", re.S)
INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_]\w*)\s*\(\s*$")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")


class Cell:
    """The ports, local nets and gates of one cell model."""

    def __init__(self, name, body):
        self.name = name
        self.ports = []
        self.nets = []
        self.aliases = {}
        self.gates = []
        body = re.sub(r"//[^\n]*", "", body)
        for statement in (part.strip() for part in body.split(";")):
            if not statement:
                continue
            words = statement.split(None, 1)
            if words[0] in ("input", "output"):
                self.ports += [name.strip() for name in words[1].split(",")]
            elif words[0] in ("wire", "reg"):
                self.nets += [(words[0], name.strip()) for name in words[1].split(",")]
            elif words[0] == "assign":
                target, source = (side.strip() for side in words[1].split("="))
                self.aliases[target] = source
            elif match := GATE.fullmatch(statement):
                self.gates.append((match[1], [argument.strip() for argument in match[2].split(",")]))
            else:
                fail(f"{name}: unrecognized statement {statement!r}")


def load(paths):
    cells = {}
    primitives = {}
    for path in paths:
        if not path.is_file():
            fail(f"missing cell model {path}")
        text = path.read_text()
        for match in PRIMITIVE.finditer(text):
            primitives.setdefault(match[1], match[0].strip())
        for match in MODULE.finditer(text):
            cells[match[1]] = Cell(match[1], strip_module(match[1], match[3]))
    return cells, primitives


def local(instance, net):
    return f"\\{instance.lstrip(chr(92))}/{net} "


def expand(cell, instance, connections, out):
    names = {}
    for port in cell.ports:
        expression = connections.get(port, "")
        if not expression:
            expression = local(instance, port)
            out.append(f"  wire {expression};\n")
        names[port] = expression
    for kind, net in cell.nets:
        if net not in cell.aliases:
            names[net] = local(instance, net)
            out.append(f"  {kind} {names[net]};\n")
    for target, source in cell.aliases.items():
        names[target] = names[source]
    for kind, arguments in cell.gates:
        mapped = []
        for argument in arguments:
            if argument not in names and not re.fullmatch(r"\d+'[bh][01xz]+", argument):
                fail(f"{cell.name}: gate argument {argument} is not a port or net")
            mapped.append(names.get(argument, argument))
        out.append(f"  {kind} ({', '.join(mapped)});\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("cells", nargs="+", type=Path)
    args = parser.parse_args()

    cells, primitives = load(args.cells)
    expanded = 0
    with open(args.netlist) as source, open(args.out, "w") as out:
        out.write("`timescale 1ns/10ps\n")
        out.write("\n".join(primitives.values()) + "\n\n")
        lines = iter(source)
        for line in lines:
            if re.fullmatch(r"\s*\(\*.*\*\)\s*", line):
                continue
            match = INSTANCE.match(line)
            if not match or match[1] not in cells:
                out.write(line)
                continue
            connections = {}
            for line in lines:
                if line.strip() == ");":
                    break
                port = CONNECTION.match(line)
                if not port:
                    fail(f"unparsed connection {line.strip()!r} of {match[2]}")
                # An escaped name ends at white space, so every expression keeps one after it
                expression = port[2].strip()
                connections[port[1]] = expression + " " if expression else ""
            else:
                fail(f"netlist ends inside {match[2]}")
            unknown = set(connections) - set(cells[match[1]].ports)
            if unknown:
                fail(f"{match[2]} connects {', '.join(sorted(unknown))}, which {match[1]} does not have")
            buffer = []
            expand(cells[match[1]], match[2], connections, buffer)
            out.writelines(buffer)
            expanded += 1
    print(f"{args.out}: {expanded} cells expanded into gates")


if __name__ == "__main__":
    sys.exit(main())
