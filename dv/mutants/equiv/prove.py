#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the RTL with eqy."""

import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import mutants  # noqa: E402


def mutate(row, work):
    """Copy the mutated file to build/equiv/<id>/, the path that the .eqy file reads."""
    source = Path(row["file"])
    target = work / source
    target.parent.mkdir(parents=True, exist_ok=True)
    lines = source.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        sys.exit(f"{row['id']}: line {row['line']} of {row['file']} no longer holds the mutated text")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    os.chdir(Path(__file__).resolve().parents[3])
    rows = {row["id"]: row for row in mutants.read_table()}
    failed = []
    for name in args.ids:
        config = Path("dv/mutants/equiv") / name / f"{name}.eqy"
        if name not in rows or not config.is_file():
            sys.exit(f"{name}: no such mutant or no {config}")
        work = Path("build/equiv") / name
        shutil.rmtree(work, ignore_errors=True)
        mutate(rows[name], work)
        result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "eqy"),
                                 str(config)], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
        (work / "eqy.log").write_text(result.stdout)
        # only a finished proof of every partition counts
        proved = result.returncode == 0 and "DONE (PASS, rc=0)" in result.stdout
        print(f"{'PASS' if proved else 'FAIL'} {name} equivalence, log {work / 'eqy.log'}",
              flush=True)
        if not proved:
            failed.append(name)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
