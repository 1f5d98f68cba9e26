#!/usr/bin/env python3
"""Measure line and branch coverage of the RTL under Verilator and collect the test plan's cover points."""

import argparse
import collections
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import time
from argparse import Namespace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import flist  # noqa: E402
import run_tests  # noqa: E402

RTL_DIR = "rtl/"
MACRO_DIR = "rtl/common/macros/"
BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
COVER_LINE = re.compile(r"^\s*cover (.+): (\d+)\s*$")


def build(key, tests, args, root):
    """Build through the test runner, so that the builds of the test run are reused."""
    test = next(t for t in tests if (t["files"], t["top"]) == key)
    work, binary = run_tests.verilator_work(args.tests_out, test)
    log = Path(args.out).resolve() / "builds" / f"{work.name}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text("")
    start = time.monotonic()
    if not (root / test["files"]).is_file():
        return key, f"missing file list {test['files']}", binary, 0.0
    settings = Namespace(out=args.tests_out, jobs=args.jobs)
    status, binary, _ = run_tests.verilator_build(test, settings, root, log, args.build_cpu_seconds)
    verdict = None if status == 0 else f"build exit {status}, log {log}"
    return key, verdict, binary, time.monotonic() - start


def reusable(test, binary, digest, args):
    """The run of the test target, if it ran this very binary with the same command."""
    work = Path(args.tests_out).resolve() / test["name"] / "verilator"
    record = work / "run.json"
    if not record.is_file():
        return None
    try:
        noted = json.loads(record.read_text())
    except ValueError:
        return None
    commands = [[str(word) for word in c] for c in
                run_tests.verilator_commands(test, binary, work / "coverage.dat")]
    if noted.get("binary") != digest or noted.get("commands") != commands:
        return None
    if noted.get("verdict") is None and not (work / "coverage.dat").is_file():
        return None
    return noted.get("verdict"), work / "coverage.dat", work.parent / "verilator.log"


def run_one(test, binary, digest, args):
    root = Path(args.root).resolve()
    work = Path(args.out).resolve() / "tests" / test["name"]
    work.mkdir(parents=True, exist_ok=True)
    log = work / "verilator.log"
    data = work / "coverage.dat"
    data.unlink(missing_ok=True)
    (work / "reused").unlink(missing_ok=True)
    start = time.monotonic()

    earlier = reusable(test, binary, digest, args)
    if earlier:
        verdict, earlier_data, earlier_log = earlier
        shutil.copyfile(earlier_log, log)
        if earlier_data.is_file():
            shutil.copyfile(earlier_data, data)
        (work / "reused").write_text(f"{earlier_log}\n")
        return test, verdict, time.monotonic() - start, data, read_covers(log), True

    log.write_text("")
    verdict = None
    command = run_tests.verilator_commands(test, binary, data)[0]
    status = run_tests.execute([str(word) for word in command], log, root,
                               test["timeout"] or args.timeout)
    if status != 0:
        verdict = f"exit {status}"
    if verdict is None:
        verdict = run_tests.verdict_of(log, test)
    if verdict is None and not data.is_file():
        verdict = "no coverage data"
    return test, verdict, time.monotonic() - start, data, read_covers(log), False


def read_covers(log):
    covers = {}
    lines = log.read_text(errors="replace").splitlines() if log.is_file() else []
    for line in lines:
        match = COVER_LINE.match(line)
        if match:
            covers[match.group(1)] = covers.get(match.group(1), 0) + int(match.group(2))
    return covers


def unparsed_covers(log):
    lines = log.read_text(errors="replace").splitlines() if log.is_file() else []
    return [line.strip() for line in lines
            if line.strip().startswith("cover ") and not COVER_LINE.match(line)]


def parse_points(path):
    points = collections.Counter()
    unparsed = []
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        key, _, count = raw[3:].rpartition("' ")
        fields = dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)
        if not raw.startswith("C '") or not count.strip().isdigit() or not {"f", "l"} <= set(fields):
            unparsed.append(f"{path}:{number}")
            continue
        identity = (fields["f"], int(fields["l"]), int(fields.get("n", 0)),
                    fields.get("o", ""), fields.get("S", ""))
        points[identity] += int(count)
    return points, unparsed


def span_lines(span):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def parse_exclusions(root, path):
    exclusions = []
    for number, raw in enumerate((root / path).read_text().splitlines(), 1):
        text = raw.split("#")[0].strip()
        if not text:
            continue
        match = re.match(r'^(\S+):(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(\S.*)$', text)
        if not match:
            raise SystemExit(f"{path}:{number}: expected FILE:FIRST[-LAST] \"TEXT\" REASON")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        source = root / match.group(1)
        lines = source.read_text().splitlines() if source.is_file() else []
        # the quoted text must stand on the first line, so an entry cannot drift onto other code
        matches = first <= len(lines) and match.group(4) in lines[first - 1]
        exclusions.append({"file": match.group(1), "first": first, "last": last,
                           "reason": match.group(5), "where": f"{path}:{number}",
                           "used": 0 if matches else -1})
    return exclusions


def assertion_regions(root, paths):
    regions = []
    for path in paths:
        stack = []
        for number, raw in enumerate((root / path).read_text(errors="replace").splitlines(), 1):
            words = raw.split()
            if not words:
                continue
            if words[0] in ("`ifdef", "`ifndef"):
                stack.append((words[0] == "`ifndef" and words[1:2] == ["SYNTHESIS"], number))
            elif words[0] == "`endif" and stack:
                assertion_only, first = stack.pop()
                if assertion_only:
                    regions.append({"file": path, "first": first, "last": number,
                                    "reason": "assertion-only code", "where": "rule", "used": 0})
    return regions


def in_scope(path):
    return path.startswith(RTL_DIR) and not path.startswith(MACRO_DIR) and path.endswith(".sv")


def measure(points, exclusions):
    files = collections.defaultdict(lambda: {"lines": {}, "branches": []})
    excluded = 0
    for (path, line, column, kind, span), count in points.items():
        if not in_scope(path):
            continue
        rule = next((e for e in exclusions if e["file"] == path and e["first"] <= line <= e["last"]
                     and e["used"] >= 0), None)
        if rule:
            rule["used"] += 1
            excluded += 1
            continue
        record = files[path]
        for number in span_lines(span):
            record["lines"][number] = record["lines"].get(number, 0) + count
        if kind in BRANCH_KINDS:
            record["branches"].append((line, column, kind, count))
    return files, excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(files):
    rows = {}
    for path, record in files.items():
        lines = record["lines"]
        branches = record["branches"]
        rows[path] = (sum(1 for c in lines.values() if c), len(lines),
                      sum(1 for b in branches if b[3]), len(branches))
    return rows


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top level files"


def add(totals, row):
    return tuple(a + b for a, b in zip(totals, row))


def holes(files, limit):
    found = []
    for path, record in files.items():
        missed = sorted(n for n, c in record["lines"].items() if c == 0)
        missed_branches = {b[0] for b in record["branches"] if b[3] == 0}
        ranges = []
        for number in sorted(set(missed) | missed_branches):
            if ranges and number - ranges[-1][1] <= 3:
                ranges[-1][1] = number
            else:
                ranges.append([number, number])
        for first, last in ranges:
            weight = sum(1 for n in missed if first <= n <= last) + sum(
                1 for b in record["branches"] if b[3] == 0 and first <= b[0] <= last)
            found.append((weight, path, first, last))
    return sorted(found, key=lambda h: (-h[0], h[1], h[2]))[:limit]


def list_tables(text):
    """Rows of every list-table of a reStructuredText file, each row a list of cell texts."""
    tables = []
    rows = None
    for raw in text.splitlines() + [""]:
        if raw.strip().startswith(".. list-table::"):
            rows = []
            tables.append(rows)
            continue
        if rows is None:
            continue
        item = re.match(r"^\s*(\*)?\s*- ?(.*)$", raw)
        if item and raw.lstrip().startswith(("* -", "- ")):
            if item.group(1):
                rows.append([])
            if rows:
                rows[-1].append(item.group(2).strip())
        elif raw.strip() and raw.startswith("      ") and rows and rows[-1]:
            rows[-1][-1] = (rows[-1][-1] + " " + raw.strip()).strip()
        elif raw.strip() and not raw.startswith(" "):
            rows = None
    return tables


def expand_points(cell):
    points = []
    for item in (i.strip() for i in cell.split(",")):
        need = 1
        if item.endswith("(twice)"):
            item, need = item[:-len("(twice)")].strip(), 2
        causes = re.match(r"^(status \d+) and causes (\d+) to (\d+)$", item)
        outcomes = re.match(r"^outcomes? (.+)$", item)
        if not item or item == "none":
            continue
        if causes:
            points.append((causes.group(1), need))
            points += [(f"reject cause {c}", need)
                       for c in range(int(causes.group(2)), int(causes.group(3)) + 1)]
        elif outcomes:
            points += [("replica outcome OUT_" + o.strip().upper().replace(" ", "_"), need)
                       for o in outcomes.group(1).split(" and ")]
        else:
            points.append((item, need))
    return points


def plan_cover_points(path):
    """Cover points of every table of the test plan that has a cover points column."""
    required = {}
    for rows in list_tables(Path(path).read_text()):
        if not rows:
            continue
        header = [cell.lower() for cell in rows[0]]
        column = next((i for i, cell in enumerate(header) if "cover point" in cell), None)
        if column is None or header[0] != "test":
            continue
        for row in rows[1:]:
            if len(row) != len(header):
                raise SystemExit(f"{path}: row {row[:1]} has {len(row)} cells, "
                                 f"expected {len(header)}")
            required[row[0]] = expand_points(row[column])
    return required


def plan_test(name, tests):
    """The test of the test list that runs the test plan's test NAME."""
    for test in tests:
        if test["name"] in (name, f"tb_top_{name}"):
            return test["name"]
    for test in tests:
        if f"+test={name}" in test["plus"]:
            return test["name"]
    return None


def built_sources(tests, root):
    sources = set()
    for test in tests:
        if (root / test["files"]).is_file():
            entries = flist.flatten(test["files"], {test["files"]})
            sources.update(e for e in entries if not e.startswith(("-", "+")))
    return sources


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--root", default=".")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--only", action="append", help="run only this test")
    parser.add_argument("--tests-out", default="build/shared/tests",
                        help="output folder of the test run, whose builds and runs are reused")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--build-cpu-seconds", type=int, default=3600)
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--testplan", default="doc/testplan.rst")
    parser.add_argument("--min-lines", type=float, default=90.0)
    parser.add_argument("--min-branches", type=float, default=90.0)
    parser.add_argument("--holes", type=int, default=20)
    parser.add_argument("--report-only", action="store_true",
                        help="use the coverage data of the last run")
    args = parser.parse_args()

    os.chdir(args.root)
    args.root = "."
    root = Path(".")
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    tests = run_tests.parse_tests(root / args.list)
    if args.only:
        missing = set(args.only) - {t["name"] for t in tests}
        if missing:
            raise SystemExit(f"not in {args.list}: {' '.join(sorted(missing))}")
        tests = [t for t in tests if t["name"] in args.only]
    results = []

    # a test with the settings of an earlier one takes that test's run, as in the test target
    leaders = {}
    for test in tests:
        leaders.setdefault(run_tests.run_key(test, "verilator"), test)
    followers = [t for t in tests if leaders[run_tests.run_key(t, "verilator")] is not t]

    if args.report_only:
        for test in tests:
            work = out / "tests" / leaders[run_tests.run_key(test, "verilator")]["name"]
            state = (work / "verdict").read_text().strip() if (work / "verdict").is_file() else "not run"
            results.append((test, None if state == "pass" else state, 0.0,
                            work / "coverage.dat", read_covers(work / "verilator.log"), True))
    else:
        tests = [t for t in tests if t not in followers]
        keys = sorted({(t["files"], t["top"]) for t in tests},
                      key=lambda k: (not k[0].startswith("dv/tb/"), k))
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as builds, \
                concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as runs:
            futures = [builds.submit(build, k, tests, args, root) for k in keys]
            started = []
            for future in concurrent.futures.as_completed(futures):
                key, verdict, binary, seconds = future.result()
                print(f"{'built' if verdict is None else 'FAIL'} {key[1]} from {key[0]} "
                      f"{seconds:.0f}s{'' if verdict is None else ' ' + verdict}", flush=True)
                digest = run_tests.file_digest(binary) if verdict is None else None
                for test in (t for t in tests if (t["files"], t["top"]) == key):
                    if verdict is None:
                        started.append(runs.submit(run_one, test, binary, digest, args))
                    else:
                        work = out / "tests" / test["name"]
                        work.mkdir(parents=True, exist_ok=True)
                        (work / "coverage.dat").unlink(missing_ok=True)
                        results.append((test, verdict, 0.0, work / "coverage.dat", {}, False))
            for future in concurrent.futures.as_completed(started):
                test, verdict, seconds, data, _, reused = future.result()
                results.append(future.result())
                how = "from the test run" if reused else f"{seconds:.1f}s"
                print(f"{'PASS' if verdict is None else 'FAIL ' + verdict} {test['name']} "
                      f"{how}", flush=True)
        for test, verdict, _, data, _, _ in results:
            (data.parent / "verdict").write_text((verdict or "pass") + "\n")
        by_leader = {r[0]["name"]: r for r in results}
        for test in followers:
            leader = by_leader[leaders[run_tests.run_key(test, "verilator")]["name"]]
            results.append((test,) + leader[1:])
            print(f"{'PASS' if leader[1] is None else 'FAIL ' + leader[1]} {test['name']} "
                  f"from the run of {leader[0]['name']}", flush=True)
        own = results[:len(results) - len(followers)]
        reused = sum(1 for r in own if r[5])
        print(f"{reused} of {len(own)} runs taken from the test run, {len(own) - reused} run here, "
              f"{len(followers)} tests share the run of another")

    # merge the data of the passing tests only
    passing = [r for r in results if r[1] is None]
    failing = [r for r in results if r[1] is not None]
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    if not passing:
        print("FAIL coverage: no test passed, nothing to merge")
        sys.exit(1)
    merge = subprocess.run(["verilator_coverage", "--write", str(merged)]
                           + sorted({str(r[3]) for r in passing}), capture_output=True, text=True)
    if merge.returncode != 0 or not merged.is_file():
        print(merge.stdout + merge.stderr)
        print("FAIL coverage: merging the coverage data failed")
        sys.exit(1)
    info = subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"),
                           str(merged)], capture_output=True, text=True)
    if info.returncode != 0 or not (out / "merged.info").is_file():
        print(info.stdout + info.stderr)
        print("FAIL coverage: writing the lcov report failed")
        sys.exit(1)

    points, unparsed = parse_points(merged)
    exclusions = parse_exclusions(root, args.exclusions)
    regions = assertion_regions(root, sorted({p[0] for p in points if in_scope(p[0])}))
    files, excluded = measure(points, exclusions + regions)
    rows = summarize(files)
    stale = [e for e in exclusions if e["used"] <= 0]

    # report per file and per unit
    report = ["file lines_hit lines branches_hit branches lines% branches%"]
    units = collections.defaultdict(lambda: (0, 0, 0, 0))
    total = (0, 0, 0, 0)
    for path in sorted(rows):
        row = rows[path]
        units[unit_of(path)] = add(units[unit_of(path)], row)
        total = add(total, row)
        report.append(f"{path} {row[0]} {row[1]} {row[2]} {row[3]} "
                      f"{percent(row[0], row[1]):.1f} {percent(row[2], row[3]):.1f}")
    (out / "files.txt").write_text("\n".join(report) + "\n")

    print(f"\n{'unit':<16}{'lines':>16}{'branches':>18}")
    for unit in sorted(units):
        row = units[unit]
        print(f"{unit:<16}{row[0]:>6}/{row[1]:<6}{percent(row[0], row[1]):5.1f}%"
              f"{row[2]:>6}/{row[3]:<6}{percent(row[2], row[3]):5.1f}%")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':<16}{total[0]:>6}/{total[1]:<6}{line_total:5.1f}%"
          f"{total[2]:>6}/{total[3]:<6}{branch_total:5.1f}%")
    sources = built_sources(tests, root)
    in_rtl = sorted(str(p.relative_to(root)) for p in (root / RTL_DIR).rglob("*.sv")
                    if in_scope(str(p.relative_to(root))))
    unbuilt = [path for path in in_rtl if path not in sources]
    silent = [path for path in in_rtl if path not in rows and path in sources]
    print(f"per file: {out / 'files.txt'}, lcov: {out / 'merged.info'}")
    print(f"{len(silent)} RTL files hold no coverage point: {' '.join(Path(p).name for p in silent)}")
    print(f"{len(exclusions)} listed exclusions and {sum(1 for r in regions if r['used'])} "
          f"assertion-only regions removed {excluded} coverage points")

    print("\nlargest uncovered ranges (missed lines and branches):")
    for weight, path, first, last in holes(files, args.holes):
        print(f"  {path}:{first}-{last} {weight}")

    # cover points of the test plan
    counts = collections.Counter()
    failing_counts = collections.Counter()
    for test, verdict, _, _, covers, _ in results:
        (counts if verdict is None else failing_counts).update(covers)
    required = plan_cover_points(root / args.testplan)
    by_name = {r[0]["name"]: r for r in results}
    every_test = run_tests.parse_tests(root / args.list)
    known = run_tests.parse_known(root / args.known)
    print("\ncover points of the test plan not reached:")
    missed = 0
    for plan_name, points in required.items():
        test_name = plan_test(plan_name, every_test)
        result = by_name.get(test_name)
        # a test listed as a known failure fails the test target's count, not this one
        excused = bool(result and result[1] is not None
                       and (known.get(f"{test_name}:verilator") or known.get(test_name)))
        for point, need in points:
            # a failing test reaches nothing
            seen = result[4].get(point, 0) if result and result[1] is None else 0
            if seen < need:
                missed += 0 if excused else 1
                where = ("not in the test list" if not test_name else "not run" if not result
                         else "passed" if result[1] is None
                         else "failed, a known failure, not counted" if excused else "failed")
                print(f"  {test_name or plan_name} ({where}): {point} {seen} of {need}, "
                      f"{counts[point]} in all passing tests")
    if not missed:
        print("  none")
    never = sorted({p for points in required.values() for p, _ in points if counts[p] == 0})
    print("cover points with count 0 over all passing tests: "
          + (", ".join(f"{p} ({failing_counts[p]} in failing tests)" for p in never) or "none"))

    problems = []
    if not required:
        problems.append(f"no cover points found in {args.testplan}")
    if missed:
        problems.append(f"{missed} cover points of the test plan not reached")
    for test, verdict, *_ in failing:
        reason = known.get(f"{test['name']}:verilator") or known.get(test["name"])
        note = f", known failure: {reason}" if reason else ""
        print(f"FAIL {test['name']} {verdict}, its coverage is not counted{note}")
        if not reason:
            problems.append(f"test {test['name']} failed")
    for rule in stale:
        problem = "does not match the source" if rule["used"] < 0 else "covers no coverage point"
        print(f"FAIL exclusion {rule['where']} {rule['file']}:{rule['first']}-{rule['last']} "
              f"{problem}")
        problems.append(f"exclusion {rule['where']} is stale")
    if unparsed:
        print(f"FAIL unparsed coverage data at {', '.join(unparsed[:5])}")
        problems.append(f"{len(unparsed)} unparsed lines of coverage data")
    for test, verdict, _, data, *_ in results:
        for line in unparsed_covers(data.parent / "verilator.log"):
            print(f"FAIL {test['name']}: unparsed cover line: {line}")
            problems.append(f"unparsed cover line in {test['name']}")
    for path in unbuilt:
        print(f"FAIL {path} is built by no test, so it is not measured")
        problems.append(f"{path} not measured")
    if line_total < args.min_lines:
        problems.append(f"lines below {args.min_lines:.0f}%")
    if branch_total < args.min_branches:
        problems.append(f"branches below {args.min_branches:.0f}%")
    figures = f"lines {line_total:.1f}%, branches {branch_total:.1f}%"
    if problems:
        print(f"FAIL coverage: {figures}; " + "; ".join(problems))
    else:
        print(f"PASS coverage: {figures}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
