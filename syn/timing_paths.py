#!/usr/bin/env python3
"""Map the start and end points of OpenSTA JSON path reports to RTL signals."""

import argparse
import json
import re
import sys
from pathlib import Path

FLOP_SUFFIX = re.compile(r"\$_[A-Z0-9_]+_$")
BIT_INDEX = re.compile(r"\[\d+\]$")
INDEX = re.compile(r"\[\d+\]")
MODULE_LINE = re.compile(r"^module \\(\S+?)\$(\S+)$")
SRC_LINE = re.compile(r'^attribute \\src "(?:.*/)?(rtl/[^":]+):\d+')


def read_instances(rtlil_path, top):
    """Instance path below the top module to RTL file, from the module attributes."""
    instances = {"": None}
    pending_src = None
    with open(rtlil_path) as rtlil:
        for line in rtlil:
            source = SRC_LINE.match(line)
            if source:
                pending_src = source.group(1)
                continue
            module = MODULE_LINE.match(line)
            if module and module.group(2).startswith(top + "."):
                path = module.group(2)[len(top) + 1:]
                instances[path] = pending_src
            elif line.startswith("module \\" + top + "\n"):
                instances[""] = pending_src
            if not line.startswith("attribute"):
                pending_src = None
    return instances


def declaration_line(root, rtl_file, signal, blocks=()):
    """First declaration of a signal, after the labels of its generate blocks."""
    pattern = re.compile(
        r"^\s*(input|output|reg|wire|integer)\b[^;]*?\b" + re.escape(signal) + r"\b")
    labels = [re.compile(r"\bbegin\s*:\s*" + re.escape(block) + r"\b") for block in blocks]
    with open(root / rtl_file) as source:
        for number, text in enumerate(source, 1):
            if labels and labels[0].search(text):
                labels.pop(0)
            elif not labels and pattern.match(text):
                return number
    return None


def locate(pin, instances, root):
    """Return the RTL signal and file:line of a path point."""
    if "/" not in pin:
        name = BIT_INDEX.sub("", pin)
        rtl_file = instances[""]
        line = declaration_line(root, rtl_file, name) if rtl_file else None
        return pin + " (port)", f"{rtl_file}:{line}" if line else "not found"

    # Flop instances are named after the register they implement
    instance = pin.rsplit("/", 1)[0].replace("/", ".")
    register = FLOP_SUFFIX.sub("", instance)
    parts = re.split(r"\.(?![^\[]*\])", BIT_INDEX.sub("", register))
    for cut in range(len(parts) - 1, -1, -1):
        scope = ".".join(parts[:cut])
        if scope in instances:
            signal = parts[-1]
            blocks = [INDEX.sub("", part) for part in parts[cut:-1]]
            rtl_file = instances[scope]
            line = declaration_line(root, rtl_file, signal, blocks) if rtl_file else None
            where = f"{rtl_file}:{line}" if line else "not found"
            return register, where
    return register, "not found"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtlil", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--root", required=True)
    parser.add_argument("--count", type=int, default=20)
    parser.add_argument("--distinct", action="store_true",
                        help="one path per pair of registers, whatever their indices")
    parser.add_argument("report")
    args = parser.parse_args()

    root = Path(args.root)
    instances = read_instances(args.rtlil, args.top)
    if len(instances) < 2:
        sys.exit(f"no module of {args.top} found in {args.rtlil}")

    with open(args.report) as report:
        checks = json.load(report)["checks"]
    if not checks:
        sys.exit(f"no paths in {args.report}")

    print(f"{'rank':>4} {'slack_ps':>9} {'levels':>6}  start / end")
    seen = set()
    rank = 0
    for check in checks:
        start, start_src = locate(check["startpoint"], instances, root)
        end, end_src = locate(check["endpoint"], instances, root)
        if args.distinct:
            family = (INDEX.sub("", start), INDEX.sub("", end))
            if family in seen:
                continue
            seen.add(family)
        rank += 1
        if rank > args.count:
            break
        levels = len({point["instance"] for point in check["source_path"][1:-1]
                      if point["instance"]})
        slack = check["slack"] * 1e12
        print(f"{rank:>4} {slack:>9.1f} {levels:>6}  {start}  [{start_src}]")
        print(f"{'':>21}  {end}  [{end_src}]")
    return 0


if __name__ == "__main__":
    sys.exit(main())
