#!/usr/bin/env python3
"""Line, branch and cover-point figures from merged Verilator coverage data."""
import argparse
import collections
import pathlib
import re
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    """Records of a data file written by verilator_coverage --write."""
    points, bad = [], []
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = RECORD.match(text)
        if not match:
            bad.append(f"{path}:{number}: {text[:80]}")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if "f" not in fields or "l" not in fields or "page" not in fields:
            bad.append(f"{path}:{number}: record without file, line or page")
            continue
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points, bad


def read_exclusions(path):
    """Lines 'file:first[-last] reason'; every entry needs its reason."""
    rules, bad = [], []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
        if not match:
            bad.append(f"{path}:{number}: expected 'file:line[-line] reason'")
            continue
        first = int(match.group(2))
        rules.append([match.group(1), first, int(match.group(3) or first), match.group(4), 0])
    return rules, bad


def read_impossible(path):
    """Lines 'group bin reason', named as the COVER lines name them, of bins
    that the design can never produce."""
    rules, bad = {}, []
    if not path.is_file():
        return rules, [f"missing list of impossible bins {path}"]
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            bad.append(f"{path}:{number}: expected 'group bin reason'")
            continue
        rules[f"{fields[0]} {fields[1]}"] = fields[2]
    return rules, bad


def kind_of(point):
    page = point["page"].split("/", 1)[0]
    return {"v_line": "line", "v_branch": "branch", "v_user": "user", "v_covergroup": "user"}.get(page, page)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--build", action="append", default=[], metavar="NAME=MERGED.dat",
                        help="merged data of one build's top-level tests")
    parser.add_argument("--points", action="append", default=[], type=pathlib.Path,
                        help="further merged data read for cover points only")
    parser.add_argument("--impossible", action="append", default=[], type=pathlib.Path,
                        help="cover bins that cannot be reached, each with its reason")
    parser.add_argument("--misses", type=int, default=12)
    parser.add_argument("--tests", type=pathlib.Path, help="test list whose every test leaves data")
    parser.add_argument("--data", type=pathlib.Path, help="directory of the per-test data files")
    args = parser.parse_args()

    failed = []
    if args.tests:
        for text in args.tests.read_text().splitlines():
            fields = text.split("#", 1)[0].split()
            if not fields:
                continue
            group, _, test = fields[0].partition(".")
            if not (args.data / group / f"{test}.dat").is_file():
                failed.append(f"missing coverage data of {fields[0]}")
    rules, bad = read_exclusions(args.exclusions)
    failed += bad

    cover = collections.Counter()
    for spec in args.build:
        name, _, path = spec.partition("=")
        path = pathlib.Path(path)
        if not path.is_file():
            failed.append(f"{name}: missing coverage data {path}")
            continue
        points, bad = read_points(path)
        failed += bad

        # Instances of one statement count as one point
        merged = collections.Counter()
        for point in points:
            kind = kind_of(point)
            if kind == "user":
                continue
            if kind not in ("line", "branch"):
                failed.append(f"{name}: unexpected point type {point['page']}")
                continue
            if not point["f"].startswith("rtl/"):
                continue
            key = (kind, point["f"], int(point["l"]), point.get("n", ""), point.get("o", ""))
            merged[key] += point["count"]
        for point in points:
            if kind_of(point) == "user":
                cover[cover_key(point)] += point["count"]

        for kind in ("line", "branch"):
            total = hit = excluded = 0
            misses = collections.Counter()
            for key, count in merged.items():
                if key[0] != kind:
                    continue
                rule = next((r for r in rules if r[0] == key[1] and r[1] <= key[2] <= r[2]), None)
                if rule:
                    rule[4] += 1
                    excluded += 1
                    continue
                total += 1
                if count:
                    hit += 1
                else:
                    misses[key[1]] += 1
            if not total:
                failed.append(f"{name}: no {kind} points in {path}")
                continue
            percent = 100.0 * hit / total
            print(f"COVERAGE {name} {kind} {percent:.1f}% ({hit} of {total}, {excluded} excluded)")
            if percent < args.threshold:
                failed.append(f"{name}: {kind} coverage {percent:.1f}% is below {args.threshold:.0f}%")
            for file, count in misses.most_common(args.misses):
                print(f"  missed {kind} {name} {file}: {count}")

    for path in args.points:
        if not path.is_file():
            failed.append(f"missing coverage data {path}")
            continue
        points, bad = read_points(path)
        failed += bad
        for point in points:
            if kind_of(point) == "user":
                cover[cover_key(point)] += point["count"]

    for rule in rules:
        if not rule[4]:
            failed.append(f"exclusion {rule[0]}:{rule[1]} matches no point")

    planned = {key: count for key, count in cover.items()
               if key.split(" ")[-1].startswith("cp_") or key.startswith("cp_")}
    if not planned:
        failed.append("no cover points of the test plan in the data")
    impossible = {}
    for path in args.impossible:
        rules, bad = read_impossible(path)
        impossible.update(rules)
        failed += bad
    for key, reason in sorted(impossible.items()):
        if key not in cover:
            failed.append(f"impossible bin {key} is no cover point in the data")
        elif cover[key]:
            failed.append(f"impossible bin {key} was hit {cover[key]} times")
    # Every cover point counts, the unnamed cover properties of the checkers
    # as much as the test plan's own
    for key in sorted(cover):
        note = " (impossible)" if key in impossible else ""
        print(f"COVER {key} {cover[key]}{note}")
        if not cover[key] and not note:
            failed.append(f"cover point never hit: {key}")

    for text in failed:
        print(f"COVERAGE-FAIL {text}")
    return 1 if failed else 0


def cover_key(point):
    """Checker module or covergroup, then the label or bin.

    Verilator already sums a cover statement over generate iterations, and
    the same statement in every instance and parameter variant counts as one.
    """
    module = re.sub(r"__[A-Z]\w*$", "", point["page"].split("/", 1)[-1])
    if "bin" in point:
        return f"{module} {point['bin']}"
    # An unnamed cover property is labelled "cover" and is told apart by its line
    label = point.get("o")
    if not label or label == "cover":
        label = "line " + point["l"]
    return f"{module} {label}"


if __name__ == "__main__":
    sys.exit(main())
