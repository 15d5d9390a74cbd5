#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants of dv/mutants/table.tsv."""
import argparse
import concurrent.futures
import csv
import difflib
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SHARES = ROOT / "dv/mutants/shares.tsv"
TABLE = ROOT / "dv/mutants/table.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
EQUIVALENT = ROOT / "dv/mutants/equivalent.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "target", "test"]

# Fixed operator list, tried in this order after the draw picks a start
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    (">>>", ">>"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
]
CONTROL = re.compile(r"\b(if|case|else)\b|==|!=|&&|\|\||\bstate\b|_st\b|1'b[01]")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire|reg|integer|genvar|module|endmodule|for)\b")
LVALUE = re.compile(r"^\s*([\w.]+(\[[^\]]*\])*|\{[^}]*\})\s*$")
CONSTANT = re.compile(r"^\s*\d*'[bdh][0-9a-fA-F_]+\s*;\s*$")
REPLICATION = re.compile(r"\{\s*\(?[\w\s*+\-]+\)?\s*\{")


def read_tsv(path):
    with open(path, newline="") as handle:
        rows = [r for r in csv.reader(handle, delimiter="\t") if r and not r[0].startswith("#")]
    return rows[1:]


def split_arrow(code):
    """Keep a nonblocking assignment arrow out of the operator match."""
    at = code.find("<=")
    if at < 0:
        return "", code
    prefix = re.sub(r"^\s*(end\s+)?(else\s+)?", "", code[:at])
    prefix = re.sub(r"^[\w']+(\s*,\s*[\w']+)*\s*:\s*(begin\s+)?", "", prefix)
    if prefix.startswith("if"):
        depth, start = 0, prefix.find("(")
        for index in range(start, len(prefix)):
            depth += {"(": 1, ")": -1}.get(prefix[index], 0)
            if depth == 0:
                prefix = prefix[index + 1:]
                break
    if LVALUE.match(prefix):
        return code[: at + 2], code[at + 2:]
    return "", code


def candidates(files):
    found = []
    for name in files:
        lines = (ROOT / name).read_text().splitlines()
        for number, text in enumerate(lines, 1):
            code = text.split("//", 1)[0]
            tail = split_arrow(code)[1]
            if SKIP.match(code) or CONSTANT.match(tail) or REPLICATION.search(code) or mutate(code, 0) is None:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            found.append((name, number, kind, code))
    return found


def shuf(items, seed):
    """Order items with shuf, seeded so a draw can be repeated."""
    source = ROOT / "build/mutants/seed"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                         capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def mutate(code, start):
    tail = split_arrow(code)[1]
    for k in range(len(OPERATORS)):
        old, new = OPERATORS[(start + k) % len(OPERATORS)]
        if old in tail:
            return old, new
    return None


def unit_files(pattern):
    """RTL files of a unit: one or more globs separated by spaces."""
    return sorted({str(p.relative_to(ROOT)) for glob in pattern.split() for p in ROOT.glob(glob)})


def draw(args):
    shares = {r[0]: (int(r[1]), r[2], r[3], r[4]) for r in read_tsv(SHARES)}
    if args.unit not in shares:
        sys.exit(f"unknown unit {args.unit}")
    rows = read_tsv(TABLE)
    share, target, test, pattern = shares[args.unit]
    # A unit whose rows left the table (line gone) is topped up to its share
    taken = [r for r in rows if r[1] == args.unit]
    count = share - len(taken)
    if count <= 0:
        sys.exit(f"{args.unit} has its full share of {share}; later draws only add rows")
    files = unit_files(pattern)
    if not files:
        sys.exit(f"no RTL for {args.unit} matches {pattern}")
    used = {(r[2], r[5]) for r in taken}
    seed = args.unit if not taken else f"{args.unit}{len(rows)}"
    pool = [c for c in shuf(candidates(files), seed) if (c[0], c[3].strip()) not in used]
    control = [c for c in pool if c[2] == "control"]
    data = [c for c in pool if c[2] == "data"]
    want = max(0, min(count, (share + 1) // 2 - sum(r[4] == "control" for r in taken)))
    picked = control[:want] + data[: count - want]
    picked += [c for c in pool if c not in picked][: count - len(picked)]
    next_id = 1 + max([int(r[0][1:]) for r in rows] or [0])
    with open(TABLE, "a", newline="") as handle:
        writer = csv.writer(handle, delimiter="\t", lineterminator="\n")
        for index, (name, number, kind, code) in enumerate(picked):
            old, new = mutate(code, int(shuf(list(range(len(OPERATORS))), f"{seed}{index}")[0]))
            head, tail = split_arrow(code)
            changed = head + tail.replace(old, new, 1)
            writer.writerow([f"M{next_id:02d}", args.unit, name, number, kind,
                             code.strip(), changed.strip(), target, test])
            next_id += 1


# Only ports and register outputs keep their names, so that the partitions
# are cut at state and never at a net the mutant changes the meaning of
HIDE = "rename -hide w:* i:* %d o:* %d t:*dff* %x:+[Q] t:*dff* %d %d"


def prove_equivalent(work, unit, module):
    """Prove with eqy that the mutated unit equals the original one."""
    pattern = {r[0]: r[4] for r in read_tsv(SHARES)}[unit]
    files = unit_files(pattern)
    gold = " ".join(str(ROOT / f) for f in files)
    gate = " ".join(str(work / f) for f in files)
    config = work / "equiv.eqy"
    config.write_text(
        f"[gold]\nread_slang -I{ROOT}/rtl/include {gold} --top {module}\nproc -norom\nprep -top {module}\nmemory_map\nflatten\n{HIDE}\n\n"
        f"[gate]\nread_slang -I{ROOT}/rtl/include {gate} --top {module}\nproc -norom\nprep -top {module}\nmemory_map\nflatten\n{HIDE}\n\n"
        "[strategy sby]\nuse sby\ndepth 5\nengine smtbmc yices\n")
    try:
        proc = subprocess.run(["eqy", "-f", str(config), "-d", str(work / "equiv")],
                              capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return False
    return proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for part in ("rtl", "dv", "sw", "scripts", "lint", "syn", "formal", "Makefile"):
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, work / part)
        elif source.exists():
            shutil.copy(source, work / part)


# Every test sets a cycle watchdog, and its expiry fails the test, which
# kills the mutant. The wall-clock limit only ends a run that the watchdog
# did not. It is make test's TOP_TIMEOUT, above the time to reach the
# longest watchdog (12 million cycles), and a time-out never counts as a kill.
TOP_TIMEOUT = 3600
TOP_PAR = 2


def top_tests(build):
    """Test names of one build, in list order."""
    names = []
    for text in (ROOT / "dv/tb/tests.txt").read_text().splitlines():
        fields = text.split("#", 1)[0].split()
        if fields and fields[0].startswith(f"top_{build}."):
            names.append(fields[0].split(".", 1)[1])
    return names


def top_verdict(build, name, status, output):
    """PASS or FAIL from a test's RESULT line; a crash fails, a time-out is no verdict."""
    if status is None:
        return "TIMEOUT"
    for text in output.splitlines():
        fields = text.split()
        if len(fields) >= 3 and fields[0] == "RESULT" and fields[1] == f"top_{build}.{name}":
            return fields[2] if status == 0 else "FAIL"
    return "FAIL"


def run_top(work, build, names, timeout, stop_at_fail):
    """Build one harness in a copy and run the named tests two at a time.

    With stop_at_fail the run ends at the first failing test, because one
    catch decides a mutant.
    """
    proc = subprocess.run(["make", "-C", str(work), f"tb-{build}", "TOP_JOBS=2", "TOP_COVERAGE="],
                          capture_output=True, text=True, timeout=timeout)
    binary = work / f"build/tb_{build}/Vtop"
    if proc.returncode != 0 or not binary.exists():
        return {}, proc, {}
    verdicts, seconds, queue, running = {}, {}, list(names), []
    while queue or running:
        while queue and len(running) < TOP_PAR:
            name = queue.pop(0)
            log = open(work / f"build/{build}.{name}.log", "w+")
            child = subprocess.Popen([str(binary), "--test", name, "--seed", "7"], cwd=work,
                                     stdout=log, stderr=subprocess.STDOUT)
            running.append((name, child, log, time.monotonic()))
        time.sleep(0.2)
        for entry in list(running):
            name, child, log, start = entry
            status = child.poll()
            late = status is None and time.monotonic() - start > TOP_TIMEOUT
            if status is None and not late:
                continue
            if late:
                child.kill()
                child.wait()
            running.remove(entry)
            log.seek(0)
            verdicts[name] = top_verdict(build, name, None if late else status, log.read())
            seconds[name] = time.monotonic() - start
            log.close()
        if stop_at_fail and "FAIL" in verdicts.values():
            for _, child, log, _ in running:
                child.kill()
                child.wait()
                log.close()
            break
    return {f"top_{build}.{n}": v for n, v in verdicts.items()}, proc, seconds


def run_target(work, target, timeout, watched=None):
    """Run a target in a copy and return its verdict per test."""
    if target.startswith("test-top-"):
        build = target[len("test-top-"):]
        names = top_tests(build) if watched is None else [t.split(".", 1)[1] for t in watched]
        verdicts, proc, _ = run_top(work, build, names, timeout, watched is not None)
        return verdicts, proc
    results = work / "build/results"
    results.mkdir(parents=True, exist_ok=True)
    # Two compiles and two tests at a time per mutant, so the parallel
    # mutants share the cores
    proc = subprocess.run(["make", "-C", str(work), target, f"RESULTS={results}", "TOP_PAR=2", "TOP_JOBS=2",
                           "TOP_COVERAGE="],
                          capture_output=True, text=True, timeout=timeout)
    verdicts = {}
    for log in results.glob("*.log"):
        for text in log.read_text(errors="replace").splitlines():
            fields = text.split()
            if len(fields) >= 3 and fields[0] == "RESULT":
                verdicts[fields[1]] = "FAIL" if verdicts.get(fields[1]) == "FAIL" else fields[2]
            # A test stopped by the wall-clock limit (status 124) has not
            # caught anything; only its own checks and watchdog count
            elif len(fields) == 5 and fields[1:4] == ["exited", "with", "status"] and fields[4] == "124":
                verdicts.setdefault(fields[0], "TIMEOUT")
    return verdicts, proc


def recorded(target):
    """Verdicts and seconds of a target's tests from the last make test.

    They stand in for a baseline run when every log is newer than every
    source file of the tree, so the tests run once per CI run, not twice.
    """
    results = ROOT / "build/results"
    if target.startswith("test-top-"):
        build = target[len("test-top-"):]
        logs = [results / f"top_{build}" / f"{name}.log" for name in top_tests(build)]
    else:
        logs = [results / f"{target[len('test-'):]}.log"]
    if not all(log.is_file() for log in logs):
        return None
    # The mutant and coverage tables do not change a test's verdict
    newest = max(f.stat().st_mtime for part in ("rtl", "dv", "sw") for f in (ROOT / part).rglob("*")
                 if f.is_file() and f.parent.name not in ("mutants", "coverage"))
    if min(log.stat().st_mtime for log in logs) < newest:
        return None
    verdicts, seconds = {}, {}
    for log in logs:
        for text in log.read_text(errors="replace").splitlines():
            fields = text.split()
            if len(fields) >= 3 and fields[0] == "RESULT":
                verdicts[fields[1]] = "FAIL" if verdicts.get(fields[1]) == "FAIL" else fields[2]
            elif len(fields) == 3 and fields[0] == "SECONDS":
                seconds[fields[1]] = int(fields[2])
    if target.startswith("test-top-") and len(seconds) < len(logs):
        return None
    return verdicts, seconds


def baseline(target, timeout, named=None):
    """Tests of a target that pass on the unmutated design; only these can kill.

    Top-level tests come shortest first, so a mutant run reaches a quick
    catch early. When every row of a top-level target names its tests, only
    those run here.
    """
    known = recorded(target)
    if known:
        verdicts, seconds = known
        passed = [t for t, verdict in verdicts.items() if verdict == "PASS"]
        print(f"BASELINE {target} from the logs of make test")
        return sorted(passed, key=lambda t: (seconds.get(t, 0), t))
    work = ROOT / "build/mutants" / f"base-{target}"
    copy_tree(work)
    if target.startswith("test-top-"):
        build = target[len("test-top-"):]
        names = top_tests(build) if named is None else [t.split(".", 1)[1] for t in sorted(named)]
        verdicts, _, seconds = run_top(work, build, names, timeout, False)
        passed = [t for t, verdict in verdicts.items() if verdict == "PASS"]
        return sorted(passed, key=lambda t: seconds[t.split(".", 1)[1]])
    verdicts, _ = run_target(work, target, timeout)
    return sorted(t for t, verdict in verdicts.items() if verdict == "PASS")


def run_one(row, timeout, equivalent, passing, placed):
    ident, unit, name, number, kind, old, new, target, test = row
    # A unit bench runs all its tests in one go, so "any" costs nothing
    # there. On the top-level harness it would run the whole suite.
    if target.startswith("test-top-") and test == "any":
        return ident, "no-test", "  a top-level row must name the tests that catch it"
    work = ROOT / "build/mutants" / ident
    copy_tree(work)
    path = work / name
    lines = path.read_text().splitlines(keepends=True)
    index = placed.get(ident)
    if index is None:
        return ident, "line-gone", ""
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    path.write_text("".join(lines))
    # A proof of equality settles a row claimed equivalent without a run,
    # because no test can tell the two designs apart
    if ident in equivalent and prove_equivalent(work, unit, equivalent[ident]):
        return ident, "equivalent", f"  proved equal to the original {equivalent[ident]} by eqy"
    # A test that passed before and now fails, or stops reporting because a
    # check aborted its run, has caught the fault. A top-level run stops at
    # its first catch, so only the tests it reached have a verdict.
    watched = [t for t in passing[target] if test == "any" or t in test.split()]
    if test != "any" and len(watched) != len(test.split()):
        missing = sorted(set(test.split()) - set(watched))
        return ident, "no-test", "  not passing on the unmutated design: " + " ".join(missing)
    try:
        verdicts, proc = run_target(work, target, timeout, watched)
    except subprocess.TimeoutExpired:
        return ident, "timeout", ""
    if not verdicts:
        return ident, "no-build", proc.stdout[-400:]
    if target.startswith("test-top-"):
        catchers = sorted(t for t in watched if verdicts.get(t) == "FAIL")
    else:
        catchers = sorted(t for t in watched if verdicts.get(t, "FAIL") == "FAIL")
    if catchers:
        return ident, "killed", "  caught by " + " ".join(catchers)
    if ident in equivalent:
        return ident, "survived", "  the equivalence proof failed"
    return ident, "survived", ""


def git(*args):
    proc = subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True)
    return proc.stdout if proc.returncode == 0 else None


def traced(rows):
    """Line index of each row's statement followed through the history.

    The file is taken as it was in the commit that added the row, and the
    recorded line is carried to the current file by a line diff. Rows whose
    commit or statement cannot be found there are left out.
    """
    found, versions = {}, {}
    for row in rows:
        commits = git("log", "--format=%H", "-S", f"{row[0]}\t{row[1]}\t", "--", str(TABLE.relative_to(ROOT)))
        if not commits or not commits.split():
            continue
        key = (commits.split()[-1], row[2])
        if key not in versions:
            text = git("show", f"{key[0]}:{row[2]}")
            current = (ROOT / row[2]).read_text().splitlines()
            versions[key] = None
            if text is not None:
                before = text.splitlines()
                matcher = difflib.SequenceMatcher(None, before, current, autojunk=False)
                versions[key] = (before, matcher.get_opcodes())
        if versions[key] is None:
            continue
        before, opcodes = versions[key]
        line = int(row[3]) - 1
        if line >= len(before) or before[line].split("//", 1)[0].strip() != row[5]:
            continue
        for tag, first, last, new_first, new_last in opcodes:
            if first <= line < last or (first == last == line):
                # inside a changed block the row keeps its offset in the block
                found[row[0]] = new_first + min(line - first, max(new_last - new_first - 1, 0))
                break
    return found


def place(rows):
    """Line index of each row's statement in the current RTL.

    A row is matched by its old text first and its line second. The line is
    the recorded one carried through the history of the file when git has
    it, so a copy of the statement added above it later does not draw the
    row away. Rows that share a file and old text were drawn on different
    statements, so the group keeps its order and takes distinct lines.
    Without history, the one shift of the recorded lines that lands the
    group nearest to equal lines wins, and a lone row whose text occurs more
    than once follows the shift of the nearest row of its file that is
    placed without doubt.
    """
    history = traced(rows)
    groups = {}
    for row in rows:
        groups.setdefault((row[2], row[5]), []).append(row)
    placed, shifts, loose = {}, {}, []
    for (name, old), group in groups.items():
        code = [line.split("//", 1)[0].strip() for line in (ROOT / name).read_text().splitlines()]
        found = [i for i, text in enumerate(code) if text == old]
        if len(found) < len(group):
            # fewer statements than rows: each row takes its nearest one, if any
            for row in group:
                if found:
                    want = history.get(row[0], int(row[3]) - 1)
                    placed[row[0]] = min(found, key=lambda i: abs(i - want))
            continue
        if all(row[0] in history for row in group):
            taken = []
            for row in sorted(group, key=lambda r: history[r[0]]):
                pick = min((i for i in found if i not in taken), key=lambda i: abs(i - history[row[0]]))
                taken.append(pick)
                placed[row[0]] = pick
            continue
        group = sorted(group, key=lambda r: int(r[3]))
        best = None
        for shift in sorted({i - (int(r[3]) - 1) for i in found for r in group}, key=abs):
            taken, cost = [], 0
            for row in group:
                want = int(row[3]) - 1 + shift
                free = [i for i in found if i not in taken]
                pick = min(free, key=lambda i: abs(i - want))
                taken.append(pick)
                cost += abs(pick - want)
            if best is None or cost < best[0]:
                best = (cost, taken, shift)
        for row, index in zip(group, best[1]):
            placed[row[0]] = index
        if len(found) == 1 or (len(group) > 1 and best[0] == 0):
            for row in group:
                shifts.setdefault(name, []).append((int(row[3]) - 1, best[2]))
        elif len(group) == 1:
            loose.append((group[0], found))

    for row, found in loose:
        anchors = shifts.get(row[2])
        if not anchors:
            continue
        line = int(row[3]) - 1
        shift = min(anchors, key=lambda a: abs(a[0] - line))[1]
        placed[row[0]] = min(found, key=lambda i: abs(i - (line + shift)))
    return placed, history


def run(args):
    rows = [r for r in read_tsv(TABLE) if not args.units or r[1] in args.units or r[0] in args.units]
    waived = {r[0] for r in read_tsv(WAIVERS)} if WAIVERS.exists() else set()
    equivalent = {r[0]: r[1] for r in read_tsv(EQUIVALENT)} if EQUIVALENT.exists() else {}
    if len(waived) > 2:
        sys.exit("at most two mutants may be waived")
    if not rows:
        sys.exit("no mutant rows for the requested units")
    placed, history = place(rows)
    for row in rows:
        if row[0] in placed:
            how = "through the history" if row[0] in history else "by its recorded line"
            print(f"PLACED {row[0]} {row[2]}:{placed[row[0]] + 1} {how}")
    targets = sorted({r[7] for r in rows})
    named = {}
    for target in targets:
        tests = [r[8] for r in rows if r[7] == target]
        named[target] = None if "any" in tests else {t for text in tests for t in text.split()}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        passing = dict(zip(targets, pool.map(lambda t: baseline(t, args.timeout, named[t]), targets)))
    for target in targets:
        print(f"BASELINE {target}: {len(passing[target])} passing tests")
        if not passing[target]:
            sys.exit(f"no test of {target} passes on the unmutated design")
    # Rows that may run a whole suite start first, then the top-level ones
    order = sorted(rows, key=lambda r: (r[0] not in waived, not r[7].startswith("test-top-"), r[0]))
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {r[0]: pool.submit(run_one, r, args.timeout, equivalent, passing, placed) for r in order}
        for row in rows:
            ident, verdict, detail = futures[row[0]].result()
            note = " (waived)" if verdict == "survived" and ident in waived else ""
            print(f"MUTANT {ident} {row[1]} {row[2]}:{row[3]} {verdict}{note}")
            if detail:
                print(detail)
            if verdict not in ("killed", "equivalent") and not note:
                bad += 1
    total = len(rows)
    print(f"{total - bad} passed, {bad} failed")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    one = sub.add_parser("draw")
    one.add_argument("unit")
    two = sub.add_parser("run")
    two.add_argument("units", nargs="*", help="units or row ids (all rows when none)")
    two.add_argument("--jobs", type=int, default=4)
    two.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
