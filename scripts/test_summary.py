#!/usr/bin/env python3
"""Collect RESULT lines from test logs and print the suite's verdict."""
import argparse
import pathlib
import re
import sys


def read_names(path):
    names = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.append(line.split()[0])
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("lists", nargs="+")
    args = parser.parse_args()

    expected = []
    for path in args.lists:
        expected.extend(read_names(path))
    known = set(read_names(args.known))

    seen = {}
    for log in sorted(pathlib.Path(args.results).glob("*.log")):
        # an assertion, a simulator error or a crash fails the test it
        # happened in, also after that test printed a PASS
        current = f"<{log.name}>"
        for line in log.read_text(errors="replace").splitlines():
            if line.startswith("TEST "):
                current = line.split()[1]
                continue
            crash = re.match(r"(\S+) exited with status", line)
            if crash or "Assertion failed" in line or "%Error" in line:
                name = crash.group(1) if crash and crash.group(1) in expected else current
                print(f"ERROR in {log.name}: {line}")
                seen.setdefault(name, []).append("FAIL")
                continue
            if not line.startswith("RESULT "):
                continue
            fields = line.split(None, 3)
            if len(fields) < 3 or fields[2] not in ("PASS", "FAIL"):
                print(f"unparsed result line in {log.name}: {line}")
                seen.setdefault("<unparsed>", []).append("FAIL")
                continue
            seen.setdefault(fields[1], []).append(fields[2])

    passed, failed, known_failed, fixed = [], [], [], []
    for name in expected:
        verdicts = seen.pop(name, [])
        ok = bool(verdicts) and all(v == "PASS" for v in verdicts)
        if not verdicts:
            print(f"MISSING {name}")
        if ok:
            passed.append(name)
            if name in known:
                fixed.append(name)
        elif name in known:
            known_failed.append(name)
        else:
            failed.append(name)
    for name in seen:
        print(f"UNLISTED {name}")
        failed.append(name)

    for name in known_failed:
        print(f"KNOWN-FAIL {name}")
    for name in fixed:
        print(f"KNOWN-FAIL-NOW-PASSES {name}")
    for name in failed:
        print(f"FAIL {name}")
    print(f"{len(known_failed)} known failures listed in {args.known}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or not expected else 0


if __name__ == "__main__":
    sys.exit(main())
