#!/usr/bin/env python3
"""List the outputs of a unit that are not driven straight from a flop."""

import argparse
import json
import subprocess
import sys
import tempfile
from pathlib import Path

FLOPS = {"$dff", "$adff", "$dffe", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$dffsr"}
INVERTERS = {"$not", "$_NOT_"}


def elaborate(filelist, top, params, yosys):
    """Elaborate one unit with slang and return Yosys's JSON of it."""
    with tempfile.TemporaryDirectory() as tmp:
        out = Path(tmp) / "unit.json"
        overrides = " ".join(f"-G {name}={value}" for name, value in params)
        script = (f"read_slang -f {filelist} --top {top} {overrides}; "
                  f"hierarchy -top {top}; proc; flatten; opt_clean; "
                  f"write_json {out}")
        run = subprocess.run([yosys, "-q", "-p", script], capture_output=True, text=True)
        if run.returncode != 0 or not out.exists():
            sys.exit(f"yosys failed on {top}:\n{run.stdout}{run.stderr}")
        return json.loads(out.read_text())


def unregistered(module):
    """Output bits whose driver is neither a flop, an inverted flop nor a constant."""
    drivers = {}
    for cell in module["cells"].values():
        for port, direction in cell.get("port_directions", {}).items():
            if direction == "output":
                for bit in cell["connections"][port]:
                    drivers[bit] = cell

    def registered(bit, through_inverter=False):
        if isinstance(bit, str):
            return True
        cell = drivers.get(bit)
        if cell is None:
            return False
        if cell["type"] in FLOPS:
            return True
        if cell["type"] in INVERTERS and not through_inverter:
            return all(registered(b, True) for b in cell["connections"]["A"])
        return False

    inputs = {bit for port in module["ports"].values() if port["direction"] == "input"
              for bit in port["bits"]}
    found = []
    for name, port in module["ports"].items():
        if port["direction"] != "output":
            continue
        bad = [i for i, bit in enumerate(port["bits"]) if not registered(bit)]
        if bad:
            through = any(bit in inputs for bit in port["bits"])
            found.append((name, len(bad), len(port["bits"]), through))
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()

    params = [p.split("=", 1) for p in args.param]
    design = elaborate(args.filelist, args.top, params, args.yosys)
    modules = design["modules"]
    if args.top not in modules:
        sys.exit(f"{args.top} missing from the elaborated design")
    for name, bad, width, through in unregistered(modules[args.top]):
        note = ", passes an input through" if through else ""
        print(f"{args.top} {name}: {bad} of {width} bits not from a flop{note}")


if __name__ == "__main__":
    main()
