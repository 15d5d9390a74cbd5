#!/usr/bin/env python3
"""Table of layout runs from the flow's reports; fails unless every run passes."""

import json
import os
import re
import sys

CORNER_LINE = re.compile(r"^(setup|hold) (WC|BC) worst_slack_ps (-?[0-9]+(?:\.[0-9]+)?)$")
UNROUTED_LINE = re.compile(r"^unrouted_nets ([0-9]+)$")


def metric(path, key):
    with open(path) as handle:
        data = json.load(handle)
    if key not in data:
        raise ValueError(f"{key} missing from {path}")
    return data[key]


def read_run(pnr_dir, run):
    build, unit = run.split("-", 1)
    stem = os.path.join("asap7", f"lvr_{build}_{unit}", "base")
    logs = os.path.join(pnr_dir, run, "logs", stem)
    reports = os.path.join(pnr_dir, run, "reports", stem)

    figures = {
        "cells": int(metric(os.path.join(logs, "6_report.json"),
                            "finish__design__instance__count__stdcell")),
        "area": float(metric(os.path.join(logs, "6_report.json"),
                             "finish__design__instance__area__stdcell")),
        "drc": int(metric(os.path.join(logs, "5_2_route.json"),
                          "detailedroute__route__drc_errors")),
    }

    with open(os.path.join(reports, "lvr_corners.txt")) as handle:
        for line in handle:
            line = line.strip()
            corner = CORNER_LINE.match(line)
            unrouted = UNROUTED_LINE.match(line)
            if corner:
                figures[f"{corner.group(1)} {corner.group(2)}"] = float(corner.group(3))
            elif unrouted:
                figures["unrouted"] = int(unrouted.group(1))
            else:
                raise ValueError(f"unparsed line in {reports}/lvr_corners.txt: {line!r}")
    for key in ("setup WC", "hold BC", "setup BC", "hold WC", "unrouted"):
        if key not in figures:
            raise ValueError(f"{key} missing from {reports}/lvr_corners.txt")
    return figures


def failures(figures):
    found = []
    for key in ("setup WC", "hold BC", "setup BC", "hold WC"):
        if figures[key] < 0:
            found.append(f"{key} slack {figures[key]:.1f} ps")
    if figures["drc"]:
        found.append(f"{figures['drc']} DRC violations")
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} unrouted nets")
    return found


def last_step(pnr_dir, run):
    """Name of the latest flow log of an unfinished run, or None."""
    build, unit = run.split("-", 1)
    logs = os.path.join(pnr_dir, run, "logs", "asap7", f"lvr_{build}_{unit}", "base")
    try:
        names = sorted(name for name in os.listdir(logs) if name.endswith(".log"))
    except OSError:
        return None
    return names[-1] if names else None


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py PNR_DIR RUN...")
    pnr_dir = sys.argv[1]
    slacks = ("setup WC", "setup BC", "hold WC", "hold BC")
    header = (f"{'target':<22} {'cells':>7} {'area um2':>9}" + "".join(f" {key:>9}" for key in slacks) +
              f" {'DRC':>4} {'unrouted':>8}  result")
    print(header)
    print("-" * len(header))
    failed = 0
    for run in sys.argv[2:]:
        target = f"make pnr-{run}"
        if not os.path.isdir(os.path.join(pnr_dir, run)):
            print(f"{target:<22}  FAIL not run")
            failed += 1
            continue
        try:
            figures = read_run(pnr_dir, run)
        except (OSError, ValueError) as error:
            step = last_step(pnr_dir, run)
            reached = f" (last log {step})" if step else ""
            print(f"{target:<22}  FAIL {error}{reached}")
            failed += 1
            continue
        found = failures(figures)
        result = "PASS" if not found else "FAIL " + ", ".join(found)
        failed += bool(found)
        print(f"{target:<22} {figures['cells']:>7} {figures['area']:>9.1f}" +
              "".join(f" {figures[key]:>9.1f}" for key in slacks) +
              f" {figures['drc']:>4} {figures['unrouted']:>8}  {result}")
    print(f"{len(sys.argv) - 2 - failed} of {len(sys.argv) - 2} runs pass")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
