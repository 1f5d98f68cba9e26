#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv, and run each against its test."""

import argparse
import concurrent.futures
import csv
import hashlib
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).parent))
import run_tests  # noqa: E402

TABLE = Path("dv/mutants/mutants.tsv")
ENABLED = Path("dv/mutants/units.txt")
WAIVERS = Path("dv/mutants/waivers.txt")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
CONTROL_NAMES = re.compile(r"state|valid|ready|fsm|_st\b|busy|full|empty|count|credit|grant|req",
                           re.I)


def invert_condition(text):
    start = text.find("if (")
    if start < 0:
        return None
    depth = 0
    for index in range(start + 3, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return text[:start + 4] + "!(" + text[start + 4:index] + ")" + text[index:]
    return None


def replace_after_assignment(old, new):
    """Replace the first comparison operator that follows any nonblocking assignment."""
    def apply(text):
        assignment = re.search(r"\w\s*<=\s", text)
        begin = assignment.end() if assignment else 0
        found = text.find(old, begin)
        return None if found < 0 else text[:found] + new + text[found + len(old):]
    return apply


def replace_first(pattern, new):
    def apply(text):
        result, count = re.subn(pattern, new, text, count=1)
        return result if count else None
    return apply


# fixed operator list, tried in turn from a place that depends on the row
OPERATORS = [
    ("eq-to-ne", replace_first(r"==", "!=")),
    ("ne-to-eq", replace_first(r"!=", "==")),
    ("and-to-or", replace_first(r"&&", "||")),
    ("or-to-and", replace_first(r"\|\|", "&&")),
    ("bitand-to-bitor", replace_first(r"(?<=\s)&(?=\s)", "|")),
    ("bitor-to-bitand", replace_first(r"(?<=\s)\|(?=\s)", "&")),
    ("add-to-sub", replace_first(r"(?<=\s)\+(?=\s)", "-")),
    ("sub-to-add", replace_first(r"(?<=\s)-(?=\s)", "+")),
    ("lt-to-le", replace_after_assignment(" < ", " <= ")),
    ("gt-to-ge", replace_after_assignment(" > ", " >= ")),
    ("ge-to-gt", replace_after_assignment(" >= ", " > ")),
    ("flip-one", replace_first(r"1'b1", "1'b0")),
    ("flip-zero", replace_first(r"1'b0", "1'b1")),
    ("flip-fill", replace_first(r"'0\b", "'1")),
    ("drop-term", replace_first(r"\s*&&\s*!?[\w.]+(\[[^\]]*\])?(?=\s*[);])", "")),
    ("invert-condition", invert_condition),
]


def candidate_lines(path):
    """Lines outside assertions, marked as control or data."""
    skip_depth = 0
    in_process = in_assign = opened = False
    depth = 0
    found = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        code = raw.split("//")[0]
        stripped = code.strip()
        if skip_depth or stripped.startswith("`ifndef SYNTHESIS"):
            if stripped.startswith(("`ifdef", "`ifndef")):
                skip_depth += 1
            elif stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if not in_process and re.match(r"always(_ff|_comb|_latch)?\b", stripped):
            in_process, depth, opened = True, 0, False
        if stripped.startswith("assign "):
            in_assign = True
        if stripped and any(apply(code) for _, apply in OPERATORS):
            control = (in_process or in_assign) and bool(CONTROL_NAMES.search(code))
            found.append((number, raw, "control" if control else "data"))
        if in_process:
            begins = len(re.findall(r"\bbegin\b", code))
            depth += begins - len(re.findall(r"\bend\b", code))
            opened = opened or begins > 0
            if depth <= 0 and (opened or ";" in code):
                in_process = False
        if in_assign and ";" in code:
            in_assign = False
    return found


def read_table():
    if not TABLE.is_file():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                escapechar="\\", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def unit_of(path):
    parts = Path(path).parts
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else "-"


def test_for(path, unit, tests):
    """The test named after the module if there is one, else the unit's first test."""
    names = [t["name"] for t in tests if t["files"].startswith(f"dv/unit/{unit}/")]
    own = f"tb_{Path(path).stem}"
    return own if own in names else (names[0] if names else "-")


def shuffled(items, count, seed):
    """Draw with shuf on a fixed random source, so a draw can be repeated."""
    with tempfile.NamedTemporaryFile("wb") as source:
        source.write(hashlib.sha256(str(seed).encode()).digest() * 4096)
        source.flush()
        text = "".join(f"{index}\n" for index in range(len(items)))
        result = subprocess.run(["shuf", "-n", str(count), "--random-source", source.name],
                                input=text, capture_output=True, text=True, check=True)
    return [items[int(word)] for word in result.stdout.split()]


def added_lines(path, since):
    """Line numbers of a file that are new or changed since a commit."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, length = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + length))
    return numbers


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    tests = run_tests.parse_tests("dv/tests.list")
    pools = {"control": [], "data": []}
    for path in args.files:
        new = added_lines(path, args.since) if args.since else None
        for number, text, kind in candidate_lines(path):
            if new is not None and number not in new:
                continue
            if (path, str(number)) not in taken:
                pools[kind].append((path, number, text))
    control_count = (args.count + 1) // 2
    picked = shuffled(pools["control"], min(control_count, len(pools["control"])), args.seed)
    picked += shuffled(pools["data"], min(args.count - len(picked), len(pools["data"])),
                       args.seed + 1)
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for path, number, text in picked:
        start = next_id % len(OPERATORS)
        for step in range(len(OPERATORS)):
            name, apply = OPERATORS[(start + step) % len(OPERATORS)]
            mutated = apply(text)
            if mutated and mutated != text:
                break
        unit = unit_of(path)
        rows.append({"id": f"M{next_id:03d}", "unit": unit, "file": path, "line": number,
                     "old": text.strip(), "new": mutated.strip(), "test": test_for(path, unit, tests)})
        print(f"M{next_id:03d} {path}:{number} {name}")
        next_id += 1
    write_table(rows)


# the line that a passed proof ends with, by the kind of its script
PROOF_PASS = {".eqy": "DONE (PASS, rc=0)", ".ys": "Equivalence successfully proven!"}


def proof_config(name):
    """The committed proof script of a mutant: an eqy configuration or a Yosys script."""
    for suffix in PROOF_PASS:
        config = Path("dv/mutants/equiv") / name / f"{name}{suffix}"
        if config.is_file():
            return config
    return None


def proved(row):
    """A survivor with a committed proof and its recorded pass, rerun by make mutant-proofs."""
    config = proof_config(row["id"])
    note = Path("dv/mutants/equiv") / row["id"] / "README.rst"
    lines = Path(row["file"]).read_text().splitlines()
    index = int(row["line"]) - 1
    # the proof speaks only of the line it was made on
    unchanged = index < len(lines) and lines[index].strip() == row["old"]
    return (unchanged and config is not None and note.is_file()
            and "(DONE, PASS)" in note.read_text())


def run_mutant(row, tests, args):
    if proved(row):
        return row, "equivalent"
    work = Path("build/mutants") / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, work / folder, ignore=shutil.ignore_patterns("mutants"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    matches = [t for t in tests if t["name"] == row["test"]]
    if not matches:
        return row, "no test"
    test = matches[0]
    fields = {"work": str((work / "build").resolve()), "files": test["files"], "top": test["top"],
              "seed": test["seed"], "module": test["module"]}
    build = shlex.split(args.sim_cmd.format(**fields)) + shlex.split(args.sim_build_only)
    if subprocess.run(build, cwd=work, capture_output=True).returncode != 0:
        return row, "no build"
    result = subprocess.run([sys.executable, str(Path(__file__).parent / "run_tests.py"),
                             "--root", str(work), "--out", str((work / "out").resolve()),
                             "--only", test["name"], "--simulators", "sim", "--jobs", "1",
                             "--known", "/dev/null", f"--sim-cmd={args.sim_cmd}",
                             f"--sim-random-init={args.sim_random_init}"],
                            capture_output=True, text=True)
    if result.returncode == 0:
        return row, "survived"
    # a wall-clock limit is no kill, only the test's own checks and cycle watchdog are
    return row, "timeout" if "exit timeout" in result.stdout else "killed"


def run(args):
    rows = read_table()
    enabled = set()
    if ENABLED.is_file():
        enabled = {line.split("#")[0].strip() for line in ENABLED.read_text().splitlines()} - {""}
    waived = {}
    if WAIVERS.is_file():
        for line in WAIVERS.read_text().splitlines():
            words = line.split(None, 1)
            if words and not words[0].startswith("#"):
                waived[words[0]] = words[1] if len(words) > 1 else ""
    rows = [row for row in rows if row["unit"] in enabled and (not args.ids or row["id"] in args.ids)]
    tests = run_tests.parse_tests("dv/tests.list")
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, row, tests, args) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict = future.result()
            if verdict == "survived" and row["id"] in waived:
                verdict = "waived"
            counts[verdict] = counts.get(verdict, 0) + 1
            print(f"{verdict:9} {row['id']} {row['file']}:{row['line']} {row['test']}", flush=True)
    summary = ", ".join(f"{value} {key}" for key, value in sorted(counts.items()))
    print(summary or "no mutants enabled")
    bad = sum(counts.get(key, 0) for key in ("survived", "timeout", "no build", "line gone", "no test"))
    sys.exit(1 if bad or not rows else 0)


def main():
    parser = argparse.ArgumentParser()
    modes = parser.add_subparsers(dest="mode", required=True)
    draw_mode = modes.add_parser("draw")
    draw_mode.add_argument("--count", type=int, required=True)
    draw_mode.add_argument("--seed", type=int, default=1)
    draw_mode.add_argument("--since", help="draw only from lines added or changed since this commit")
    draw_mode.add_argument("files", nargs="+")
    run_mode = modes.add_parser("run")
    run_mode.add_argument("--ids", nargs="*")
    run_mode.add_argument("--jobs", type=int, default=4)
    run_mode.add_argument("--sim-cmd", required=True)
    run_mode.add_argument("--sim-build-only", required=True)
    run_mode.add_argument("--sim-random-init", default="")
    args = parser.parse_args()
    if args.mode == "draw":
        draw(args)
    else:
        run(args)


if __name__ == "__main__":
    main()
