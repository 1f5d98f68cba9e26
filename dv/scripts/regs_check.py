#!/usr/bin/env python3
"""Check the C register header against the register map of the interface specification."""

import argparse
import itertools
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# header prefixes that stand for other registers than their own name
ALIASES = {
    "IRQ": ["IRQ_STATUS"],
    "RING_SIZE": ["SQ_SIZE", "CQ_SIZE"],
    "RING_INDEX": ["SQ_TAIL", "SQ_HEAD", "CQ_HEAD", "CQ_TAIL"],
    "ITER": ["ITER_DEFAULT", "ITER_MAX"],
    "SYNDROME_THRESHOLD": ["GARBAGE_THRESHOLD", "WEIGHT_THRESHOLD1", "WEIGHT_THRESHOLD2", "WEIGHT_THRESHOLD3"],
    "LLR_READ": ["LLR_READ_SELECT"],
    "RECIPE": ["RECIPE_DATA"],
    "CAL_SELECT": ["CAL_COUNT_SELECT"],
    "PARAMS": ["IMAGE_PARAMS"],
    "COUNT": ["IMAGE_COUNT"],
    "COLUMN": ["IMAGE_COLUMN_VIEW"],
    "SCHEDULE": ["IMAGE_SCHEDULE"],
}

# header field names that are not the first words of the field in the tables
FIELD_ALIASES = {
    ("HALT_CLEAR", "FETCH"): "resume the fetch",
    ("HALT_CLEAR", "POST"): "resume posting",
    ("LLR_LOCK", "HELD"): "firmware holds",
    ("CQ_PHASE", "BIT"): "phase",
    ("CAL_COUNT_SELECT", "BIT"): "decoded bit",
    ("IMAGE_PARAMS", "Z256"): "Z",
}

# code image words, found by the first words of their row
IMAGE_WORDS = {"IMAGE_PARAMS": "0 Z", "IMAGE_COUNT": "9:0 circulant count",
               "IMAGE_COLUMN_VIEW": "column view entry", "IMAGE_SCHEDULE": "schedule entry"}

# limits read from the text of a register's row, or from the entries of an array
LIMITS = {
    "RING_SIZE_MIN": ("SQ_SIZE", r"(\d+) to \d+"),
    "RING_SIZE_MAX": ("SQ_SIZE", r"\d+ to (\d+)"),
    "TIMEOUT_MIN": ("TIMEOUT", r"writes below (\d+) store"),
    "CAL_COUNT_MAX": ("CAL_COUNT", r"saturating at (0x[0-9A-Fa-f]+)"),
    "DIES": ("DIE_CLASS", None),
}

# argument ranges of the function-like macros
ARGUMENTS = {"code": range(4), "version": range(2), "die": range(128), "die_class": range(32), "entry": range(8),
             "i": range(640)}

# limits and encodings given only in prose, and the formats outside the register map
NOT_COMPARED = re.compile(
    r"REGS_H|STATIC_ASSERT|FIELD_(MASK|GET|PUT)|CODE_COMMIT_CYCLES_MAX"
    r"|LLR_ENTRY_(MIN|MAX)|LLR_(CLASSES|PATTERNS)|RECIPES|CAL_ENTRY_MAX|DIE_NUMBER"
    r"|COMMIT_\w+|RESP_\w+|DEST_ALIGN|PASSES_MAX|CHANNELS|DIES_PER_CHANNEL|CODES|COMPLETION_PHASE"
    r"|EXCLUDED_[AB]|CAUSE_NONE|REQ_ID_\w+|XFER_\w+")

BORDER = re.compile(r"^=+( +=+)+\s*$")
BIT_FIELD = re.compile(r"^(?:.*?: )?(\d+)(?::(\d+))? (.+)$")


def tables(lines):
    """Simple tables of the document, each as its section title, header cells and rows of cells."""
    section = None
    index = 0
    while index < len(lines):
        line = lines[index]
        following = lines[index + 1] if index + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"([=~^-])\1+", following.strip()) and not BORDER.match(line):
            section = line.strip()
        if not BORDER.match(line):
            index += 1
            continue
        starts = [match.start() for match in re.finditer(r"=+", line)]

        def cells(text):
            bounds = starts[1:] + [None]
            return [text[start:end].strip() for start, end in zip(starts, bounds)]

        header = cells(lines[index + 1])
        rows = []
        index += 3
        while index < len(lines) and not BORDER.match(lines[index]):
            if lines[index].strip():
                row = cells(lines[index])
                if row[0] or not rows:
                    rows.append(row)
                else:
                    rows[-1] = [(a + " " + b).strip() for a, b in zip(rows[-1], row)]
            index += 1
        yield section, header, rows
        index += 1


def split_top(text):
    """Pieces of a fields cell, split at commas and semicolons outside parentheses."""
    pieces, depth, current = [], 0, ""
    for position, char in enumerate(text):
        depth += (char == "(") - (char == ")")
        if depth == 0 and char in ",;" and text[position + 1:position + 2] == " ":
            pieces.append(current.strip())
            current = ""
        else:
            current += char
    return pieces + [current.strip()]


def parse_fields(text):
    """Offset formula of an array and the bit fields of a fields cell as (high, low, words, note)."""
    formula = None
    at = re.match(r"at (.+?): (.*)$", text)
    if at:
        formula, text = at.group(1), at.group(2)
    fields = []
    for piece in split_top(text):
        note = re.search(r"\(bit ([^()]+)\)", piece)
        match = BIT_FIELD.match(re.sub(r"\s*\([^()]*\)", "", piece))
        if not match:
            continue
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high

        # a number that falls on an earlier field is prose, such as the range of SQ_SIZE
        if high > 31 or low > high or any(low <= h and l <= high for h, l, _, _ in fields):
            continue
        fields.append((high, low, match.group(3).split(), note.group(1) if note else None))
    return formula, fields


def spec_expression(text):
    text = text.replace(" x ", " * ")
    return re.sub(r"\b(\d+)(?!x[0-9A-Fa-f])(?=[a-z(])", r"\1 * ", text)


def read_spec(path):
    lines = path.read_text().splitlines()
    registers, regions, enums = {}, {}, {}
    for line in lines:
        match = re.match(r"Region 0x([0-9A-Fa-f]+), (.+)$", line)
        if match:
            regions[int(match.group(1), 16)] = match.group(2)
    for section, header, rows in tables(lines):
        if header[:5] == ["offset", "name", "access", "reset", "fields"]:
            for offset, name, access, reset, text in rows:
                array = re.match(r"(\w+?)(\d+)\.\.(\d+)$", name)
                formula, fields = parse_fields(text)
                registers[array.group(1) if array else name] = {
                    "offset": int(offset, 16), "reset": reset, "text": text, "fields": fields,
                    "formula": formula, "count": int(array.group(3)) + 1 if array else None,
                    "section": section}
        elif header[:2] == ["address", "contents"]:
            for address, text in rows:
                for name, words in IMAGE_WORDS.items():
                    if text.startswith(words):
                        base = address.split(",")[0]
                        formula, fields = parse_fields(text)
                        registers[name] = {"offset": int(base.split()[0], 16), "reset": None, "text": text,
                                           "fields": fields, "formula": base if "+" in base else None,
                                           "count": None, "section": section}
        elif header[:2] in (["status", "name"], ["cause", "name"], ["bit", "flag"]):
            prefix = {"status": "STATUS", "cause": "CAUSE", "bit": "FLAG"}[header[0]]
            for row in rows:
                value = int(row[0]) if prefix != "FLAG" else 1 << int(row[0])
                enums[f"{prefix}_{row[1]}"] = value
    return registers, regions, enums


def read_header(path):
    """Values of the object-like defines and functions of the function-like ones."""
    namespace, order = {}, []
    for line in path.read_text().splitlines():
        match = re.match(r"#define (KS_\w+)(?:\(([^)]*)\))?(?: +(.+))?$", line)
        if not match or not match.group(3):
            continue
        name, arguments, body = match.groups()
        body = re.sub(r"\(uint32_t\)", "", body)
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uUlL]+\b", r"\1", body)
        try:
            if arguments is None:
                namespace[name] = eval(body, namespace)
            else:
                namespace[name] = eval(f"lambda {arguments}: {body}", namespace)
                namespace[name].arguments = [a.strip() for a in arguments.split(",")]
        except Exception as error:
            namespace[name] = error
        order.append(name)
    return {name: namespace[name] for name in order}


class Checker:
    def __init__(self, registers, regions, enums):
        self.registers = registers
        self.regions = regions
        self.enums = enums
        self.failures = []
        self.compared = 0

    def fail(self, name, text):
        self.failures.append(f"FAIL {name}: {text}")

    def targets(self, stem):
        """Registers named by a header stem, and the rest of the stem after the register."""
        candidates = [(key, [key]) for key in self.registers] + list(ALIASES.items())
        found = [(key, names) for key, names in candidates if stem == key or stem.startswith(key + "_")]
        if not found:
            return [], None
        key, names = max(found, key=lambda item: len(item[0]))
        return [self.registers[n] | {"name": n} for n in names], stem[len(key) + 1:]

    def field(self, register, token):
        fields = register["fields"]
        if not token:
            return fields[0] if len(fields) == 1 else None
        if token == "ALL":
            return None
        wanted = FIELD_ALIASES.get((register["name"], token))
        for field in fields:
            words = field[2]
            if wanted:
                if " ".join(words).startswith(wanted):
                    return field
                continue
            leading = ["".join(words[:count]).upper().replace("_", "") for count in range(1, len(words) + 1)]
            if token.replace("_", "") in leading:
                return field
        return None

    def check_offset(self, name, value, register):
        self.compared += 1
        if callable(value):
            formula = register["formula"]
            if not formula:
                return self.fail(name, f"{register['name']} is not an array in the specification")
            grid = list(itertools.product(*(ARGUMENTS[a] for a in value.arguments)))
            if register["count"] and len(grid) != register["count"]:
                return self.fail(name, f"{len(grid)} entries where {register['name']} has {register['count']}")
            for point in grid:
                expected = eval(spec_expression(formula), dict(zip(value.arguments, point)))
                if value(*point) != expected:
                    return self.fail(name, f"{value(*point):#x} at {point} where {formula} gives {expected:#x}")
        elif register["formula"]:
            self.fail(name, f"{register['name']} is an array in the specification")
        elif value != register["offset"]:
            self.fail(name, f"offset {value:#x} where {register['name']} is at {register['offset']:#x}")

    def check_field(self, name, value, register, token, kind):
        self.compared += 1
        if token == "ALL" and kind == "bit":
            union = sum(((1 << (h + 1)) - (1 << l)) for h, l, _, _ in register["fields"])
            if value != union:
                self.fail(name, f"{value:#x} where the fields of {register['name']} give {union:#x}")
            return
        if token == "GO" and kind == "bit":
            if not register["text"].startswith("writing 1") or value != 1:
                self.fail(name, f"{value:#x} where {register['name']} takes a write of 1")
            return
        field = self.field(register, token)
        if field is None:
            return self.fail(name, f"no field {token or '(single)'} in {register['name']}")
        high, low, words, note = field
        label = f"{register['name']} field {' '.join(words)} {high}:{low}"
        if kind == "mask":
            expected = (1 << (high + 1)) - (1 << low)
            if value != expected:
                self.fail(name, f"{value:#x} where {label} gives {expected:#x}")
        elif kind == "shift":
            if value != low:
                self.fail(name, f"{value} where {label} starts at bit {low}")
        elif callable(value):
            grid = list(itertools.product(*(ARGUMENTS[a] for a in value.arguments)))
            for position, point in enumerate(grid):
                bit = low + position
                if note:
                    bit = eval(spec_expression(note), dict(zip(value.arguments, point)))
                if value(*point) != 1 << bit or bit > high:
                    return self.fail(name, f"{value(*point):#x} at {point} where {label} gives bit {bit}")
            if len(grid) != high - low + 1:
                self.fail(name, f"{len(grid)} bits where {label} has {high - low + 1}")
        elif high != low or value != 1 << low:
            self.fail(name, f"{value:#x} where {label} is not that one bit")

    def check_reset(self, name, value, register):
        self.compared += 1
        try:
            expected = int(register["reset"], 0)
        except ValueError:
            return self.fail(name, f"{register['name']} has a reset of {register['reset']}")
        if value != expected:
            self.fail(name, f"{value} where {register['name']} resets to {expected}")

    def check_define(self, name, value):
        stem = name[3:]
        if isinstance(value, Exception):
            return self.fail(name, f"cannot be evaluated ({value})")
        if stem.startswith("REGION_"):
            self.compared += 1
            matches = [n for n, title in self.regions.items()
                       if any(w.upper().startswith(stem[7:]) for w in title.split())]
            if len(matches) != 1:
                return self.fail(name, "names no region of the specification")
            if value != matches[0] << 12:
                title = self.regions[matches[0]]
                self.fail(name, f"{value:#x} where region {title} starts at {matches[0] << 12:#x}")
            return
        if stem in self.registers:
            return self.check_offset(name, value, self.registers[stem] | {"name": stem})
        if stem in LIMITS:
            self.compared += 1
            register, pattern = LIMITS[stem]
            expected = self.registers[register]["count"]
            if pattern:
                found = re.search(pattern, self.registers[register]["text"])
                if not found:
                    return self.fail(name, f"no limit in the row of {register}")
                expected = int(found.group(1), 0)
            if value != expected:
                self.fail(name, f"{value} where {register} gives {expected}")
            return
        if stem in self.enums:
            self.compared += 1
            if value != self.enums[stem]:
                self.fail(name, f"{value:#x} where the specification gives {self.enums[stem]:#x}")
            return
        reset = re.match(r"(\w+)_(RESET|VALUE)$", stem)
        if reset:
            registers, rest = self.targets(reset.group(1))
            if not registers or rest:
                return self.fail(name, "names no register of the specification")
            for register in registers:
                self.check_reset(name, value, register)
            return
        kind = next((k for k in ("mask", "shift") if stem.endswith("_" + k.upper())), "bit")
        if kind != "bit":
            stem = stem[:-len(kind) - 1]
        registers, token = self.targets(stem)
        if not registers:
            return self.fail(name, "names no register of the specification")
        for register in registers:
            self.check_field(name, value, register, token, kind)

    def check_llr_entries(self, header):
        """Entry e of LLR_DATA0 and LLR_DATA1 in bits 8e + 6 down to 8e, counted within its word."""
        for word, first in (("LLR_DATA0", 0), ("LLR_DATA1", 4)):
            text = self.registers[word]["text"]
            match = re.search(r"entry e in bits (.+) down to (.+)$", text)
            if not match:
                return self.fail("KS_LLR_ENTRY_MASK", f"no entry layout in {word}")
            for entry in range(first, first + 4):
                high, low = (eval(spec_expression(m), {"e": entry}) for m in match.groups())
                expected = (1 << (high + 1)) - (1 << low)
                self.compared += 1
                mask, shift = header["KS_LLR_ENTRY_MASK"](entry), header["KS_LLR_ENTRY_SHIFT"](entry)
                if mask != expected or shift != low:
                    self.fail("KS_LLR_ENTRY_MASK", f"entry {entry} where {word} has bits {high}:{low}")

    def run(self, header):
        skipped = 0
        for name, value in header.items():
            if NOT_COMPARED.fullmatch(name[3:]):
                skipped += 1
            elif name.startswith("KS_LLR_ENTRY_"):
                continue
            else:
                try:
                    self.check_define(name, value)
                except Exception as error:
                    self.fail(name, f"cannot be compared ({error})")
        try:
            self.check_llr_entries(header)
        except Exception as error:
            self.fail("KS_LLR_ENTRY_MASK", f"cannot be compared ({error})")

        # every register, region and table entry in the header
        for name, register in self.registers.items():
            if "KS_" + name not in header:
                self.fail(name, f"at {register['offset']:#x} in {register['section']} but not in the header")
        for number, title in self.regions.items():
            if not any(n.startswith("KS_REGION_") and v == number << 12 for n, v in header.items()):
                self.fail(f"region {number:#x}", f"{title} has no KS_REGION_ define")
        for name in self.enums:
            if "KS_" + name not in header:
                self.fail(name, "in the specification but not in the header")
        return skipped


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("header", nargs="?", default=ROOT / "sw/include/ks_regs.h", type=Path)
    parser.add_argument("--spec", default=ROOT / "doc/interface.rst", type=Path)
    parser.add_argument("--cc", default="gcc")
    args = parser.parse_args()

    checker = Checker(*read_spec(args.spec))
    skipped = checker.run(read_header(args.header))

    # the header must build as C99 on its own
    command = [args.cc, "-std=c99", "-Wall", "-Werror", "-fsyntax-only", "-x", "c", str(args.header)]
    try:
        compiled = subprocess.run(command, capture_output=True, text=True)
        if compiled.returncode != 0:
            checker.fail(args.header.name, "does not compile:\n" + compiled.stderr.rstrip())
    except OSError as error:
        checker.fail(args.header.name, f"{args.cc} did not run ({error})")

    for line in checker.failures:
        print(line)
    words = sum(name.startswith("IMAGE_") for name in checker.registers)
    print(f"{args.header}: {checker.compared} values compared with {len(checker.registers) - words} registers, "
          f"{words} code image words, {len(checker.regions)} regions and {len(checker.enums)} status, cause and "
          f"flag codes of {args.spec.name}, {skipped} defines of other limits and formats not compared, "
          f"{len(checker.failures)} mismatches")
    return 1 if checker.failures else 0


if __name__ == "__main__":
    sys.exit(main())
