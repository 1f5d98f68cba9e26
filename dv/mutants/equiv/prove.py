#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the RTL with eqy, or with a Yosys equivalence script."""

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
        config = mutants.proof_config(name)
        if name not in rows or config is None:
            sys.exit(f"{name}: no such mutant or no proof in dv/mutants/equiv/{name}")
        work = Path("build/equiv") / name
        shutil.rmtree(work, ignore_errors=True)
        mutate(rows[name], work)
        if config.suffix == ".eqy":
            command = ["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "eqy"), str(config)]
        else:
            command = ["yosys", "-q", "-l", str(work / "yosys.log"), str(config)]
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
        output = result.stdout
        if (work / "yosys.log").is_file():
            output += (work / "yosys.log").read_text()
        log = work / "proof.log"
        log.write_text(output)
        # only a finished proof of every partition or equivalence cell counts
        proved = result.returncode == 0 and mutants.PROOF_PASS[config.suffix] in output
        print(f"{'PASS' if proved else 'FAIL'} {name} equivalence, log {log}", flush=True)
        if not proved:
            failed.append(name)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
