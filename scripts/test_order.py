#!/usr/bin/env python3
"""Rewrite dv/tb/test_order.txt from the PROFILE lines of top-level test logs."""
import argparse
import pathlib
import re
import sys

PROFILE = re.compile(r"^PROFILE top_(\w+)\.(\S+) cycles (\d+) cpu ([\d.]+)$")
HEADER = """# Longest top-level tests first, build.test, as make test-top queues them;
# tests not listed follow in list order
"""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", type=pathlib.Path, default=pathlib.Path("build/results"))
    parser.add_argument("--order", type=pathlib.Path, default=pathlib.Path("dv/tb/test_order.txt"))
    parser.add_argument("--top", type=int, default=0, help="print the N longest tests")
    args = parser.parse_args()

    measured = {}
    for log in sorted(args.results.glob("top_*/*.log")):
        for text in log.read_text(errors="replace").splitlines():
            match = PROFILE.match(text)
            if match:
                measured[f"{match.group(1)}.{match.group(2)}"] = (float(match.group(4)), int(match.group(3)))
    if not measured:
        sys.exit(f"no PROFILE lines under {args.results}")

    # A test not measured this time keeps its place after the measured test
    # that preceded it in the old order
    old = [t.strip() for t in args.order.read_text().splitlines() if t.strip() and not t.startswith("#")]
    order = sorted(measured, key=lambda t: -measured[t][0])
    previous = None
    for test in old:
        if test in measured:
            previous = test
        elif test not in order:
            order.insert(order.index(previous) + 1 if previous else 0, test)
            previous = test
    args.order.write_text(HEADER + "".join(f"{t}\n" for t in order))

    for test in sorted(measured, key=lambda t: -measured[t][0])[: args.top]:
        cpu, cycles = measured[test]
        print(f"{test} {cpu:.1f} s {cycles} cycles")
    print(f"{len(measured)} measured, {sum(c for c, _ in measured.values()):.0f} CPU seconds in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
