#!/usr/bin/env python3
"""Copies the platform's cell models with their specify blocks dropped."""
import argparse
import re
import sys
from pathlib import Path

SPECIFY = re.compile(r"^[ \t]*specify\b.*?^[ \t]*endspecify\b[^\n]*\n", re.S | re.M)
MODULE = re.compile(r"^\s*module\s+(\w+).*?^\s*endmodule\b", re.S | re.M)
DELAYED_CHECK = re.compile(r"\$(setuphold|recrem)\s*\((.*?)\)\s*;", re.S)


def fail(message):
    sys.exit(f"gatesim: {message}")


def signal(event):
    """The net of a timing-check event such as 'posedge CLK &&& adacond0'."""
    words = event.split("&&&")[0].split()
    return words[-1] if words else ""


def strip_module(name, text):
    blocks = SPECIFY.findall(text)
    if not blocks:
        return text
    if len(blocks) > 1:
        fail(f"{name} has more than one specify block")

    # A timing check with delayed nets is what drives them, so the copy
    # drives each one straight from its own pin instead
    drivers = {}
    for _, arguments in DELAYED_CHECK.findall(blocks[0]):
        fields = [field.strip() for field in arguments.split(",")]
        if len(fields) < 9 or not fields[7] or not fields[8]:
            continue
        for delayed, event in ((fields[7], fields[0]), (fields[8], fields[1])):
            pin = signal(event)
            if drivers.setdefault(delayed, pin) != pin:
                fail(f"{name} drives {delayed} from both {drivers[delayed]} and {pin}")
    body = SPECIFY.sub("", text)
    driven = set(re.findall(r"^\s*\w+\s*\(\s*(delayed_\w+)\s*,", body, re.M))
    declared = set(re.findall(r"\bdelayed_\w+", body)) - driven
    if declared - set(drivers):
        fail(f"{name} uses {', '.join(sorted(declared - set(drivers)))} with no timing check to take it from")
    assigns = "".join(f"\tassign {delayed} = {pin};\n" for delayed, pin in sorted(drivers.items()))
    return SPECIFY.sub(lambda _: assigns, text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("cells", nargs="+", type=Path)
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    for path in args.cells:
        if not path.is_file():
            fail(f"missing cell model {path}")
        text = path.read_text()
        stripped = MODULE.sub(lambda match: strip_module(match[1], match[0]), text)
        if re.search(r"\bspecify\b|\$setuphold|\$width", stripped):
            fail(f"specify text left in {path.name}")
        (args.out / path.name).write_text(stripped)
        print(args.out / path.name)


if __name__ == "__main__":
    main()
