#!/usr/bin/env python3
"""Check the result of every task of a proof folder, and that each property has its simulator form."""

import argparse
import re
import sys
from pathlib import Path

LABEL = re.compile(r"(?:^\s*|\)\s*)([am]_\w+)\s*:(?!:)")


def tasks_of(config):
    names = []
    section = None
    for raw in config.read_text().splitlines():
        line = raw.split("#")[0].strip()
        header = re.match(r"^\[(\w+)\b", line)
        if header:
            section = header.group(1)
        elif section == "tasks" and line:
            names.append(line.split()[0].rstrip(":"))
    return names


def labels_by_form(path):
    """Property and assumption labels of the proof form (FORMAL) and of the simulator form."""
    forms = {"proof": set(), "simulator": set()}
    stack = []
    for raw in path.read_text().splitlines():
        words = raw.split()
        if words[:1] in (["`ifdef"], ["`ifndef"]):
            stack.append([words[1] if len(words) > 1 else "", words[0] == "`ifdef"])
        elif words[:1] == ["`else"] and stack:
            stack[-1][1] = not stack[-1][1]
        elif words[:1] == ["`endif"] and stack:
            stack.pop()
        else:
            match = LABEL.search(raw)
            formal = [active for name, active in stack if name == "FORMAL"]
            if match and formal:
                forms["proof" if formal[-1] else "simulator"].add(match.group(1))
    return forms


def simulator_tests(folder, test_list):
    bind = f"{folder}/bind.f"
    tests = []
    for raw in test_list.read_text().splitlines():
        words = raw.split("#")[0].split()
        if len(words) >= 2 and words[1] == bind:
            tests.append(words[0])
    return tests


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name")
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--list", default="dv/tests.list")
    args = parser.parse_args()

    folder = Path("dv/formal") / args.name
    problems = []

    # every task must have ended in PASS
    tasks = tasks_of(folder / f"{args.name}.sby")
    for task in tasks or [None]:
        work = Path(args.out) / (f"{args.name}_{task}" if task else args.name)
        status = (work / "status").read_text().split() if (work / "status").is_file() else []
        result = status[0] if status else "no status"
        print(f"{'PASS' if result == 'PASS' else 'FAIL'} formal {args.name} {task or ''} {result}")
        if result != "PASS":
            problems.append(f"task {task} {result}")

    # every proved property and assumption has a concurrent form for the simulator
    for props in sorted(folder.glob("ks_*_props.sv")):
        forms = labels_by_form(props)
        for label in sorted(forms["proof"] - forms["simulator"]):
            print(f"FAIL formal {args.name}: {label} has no simulator form in {props.name}")
            problems.append(f"{label} without a simulator form")
        if not forms["proof"]:
            problems.append(f"no properties found in {props.name}")
    if not list(folder.glob("ks_*_props.sv")):
        problems.append("no property module")
    if not simulator_tests(folder, Path(args.list)):
        print(f"FAIL formal {args.name}: no test of {args.list} runs {folder}/bind.f")
        problems.append("no simulator test")

    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
