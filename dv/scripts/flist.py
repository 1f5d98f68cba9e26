#!/usr/bin/env python3
"""Flatten a file list that includes others with -f, for tools that need one flat list."""

import argparse
import re
import sys
from pathlib import Path

MACRO_DIR = "rtl/common/macros/"


def flatten(path, seen):
    entries = []
    for raw in Path(path).read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        words = line.split()
        if words[0] in ("-f", "-F") and len(words) == 2:
            if words[1] in seen:
                raise SystemExit(f"{path}: {words[1]} is included twice")
            if not Path(words[1]).is_file():
                raise SystemExit(f"{path}: missing file list {words[1]}")
            seen.add(words[1])
            entries += flatten(words[1], seen)
        else:
            entries.append(line)
    return entries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("list")
    parser.add_argument("--top", help="fail unless this module is declared")
    parser.add_argument("--macros", action="store_true", help="print only the macro models")
    parser.add_argument("--design", action="store_true", help="print all but the macro models")
    args = parser.parse_args()

    entries = flatten(args.list, {args.list})
    sources = [e for e in entries if not e.startswith(("-", "+"))]
    missing = [s for s in sources if not Path(s).is_file()]
    if missing:
        raise SystemExit(f"{args.list}: missing source {missing[0]}")

    if args.top:
        pattern = re.compile(rf"^\s*module\s+{re.escape(args.top)}\b", re.M)
        if not any(pattern.search(Path(s).read_text()) for s in sources):
            raise SystemExit(f"{args.list}: no module {args.top}")

    if args.macros:
        entries = [e for e in sources if e.startswith(MACRO_DIR)]
    elif args.design:
        entries = [e for e in entries if not e.startswith(MACRO_DIR)]
    sys.stdout.write("".join(e + "\n" for e in entries))


if __name__ == "__main__":
    main()
