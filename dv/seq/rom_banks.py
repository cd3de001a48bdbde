#!/usr/bin/env python3
# =============================================================================
# rom_banks.py : ROM bank conflicts against the assembler report
# =============================================================================
"""Decode the ROM, find every pair of ALU operands that the lane reads in one
cycle from one start bank and every operand whose bank depends on s, and
require the assembler report to list each of them."""

import argparse
import re
import sys

NUM_BANKS = 32
REGION_BASE = {126: 4096 - 2 * 144, 127: 4096 - 144}
FIELDS = (("cls", 2), ("op", 5), ("len", 4), ("rows", 4), ("a", 17), ("b", 17),
          ("c", 17), ("d", 17), ("imm", 13), ("aux", 8), ("target", 11))
CLS_ALU = 1
OFFSETS = {1: "SM1", 2: "E1", 3: "S2"}

# Operands read together in each pass of an ALU operation. D is read from
# memory in a later pass only above ten words, so those pairs depend on s.
PASS_READS = {
    2: [("a", "b")], 3: [("a", "b")], 10: [("a", "b")], 16: [("a", "b")],
    27: [("a", "b")], 28: [("a", "b")], 29: [("a", "b")],
    4: [("a", "b"), ("d", "c")], 5: [("a", "b"), ("d", "c")],
    6: [("a", "b"), ("d", "c")], 7: [("d", "c")],
    8: [("a", "c")], 9: [("a", "c"), ("d", "c")], 17: [("a", "c")], 18: [("a", "c")],
}

ROM_LINE = re.compile(r"^\s*11'd(\d+):\s+word = (\d+)'h([0-9a-f]+);\s*//\s*(.*)$")
REPORT_LINE = re.compile(r"^\s*(\d+)  .*: (.*)$")
ENTRY_LINE = re.compile(r"^\s*(\d+)  (\w+)$")


def fields(word, width):
    values = {}
    position = width
    for name, size in FIELDS:
        position -= size
        values[name] = (word >> position) & ((1 << size) - 1)
    return values


def operand(value):
    return {"used": value >> 16, "mode": (value >> 14) & 3, "id": (value >> 7) & 127,
            "bank": (value >> 2) & 31, "offset": value & 3}


def start_bank(op):
    base = REGION_BASE[op["id"]] if op["mode"] == 3 else 0
    return (base + op["bank"]) % NUM_BANKS


def label_of(address, entries):
    below = [(start, name) for start, name in entries if start <= address]
    start, name = max(below) if below else (0, "rom")
    return f"{name}+{address - start}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rom", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Assembler report
    listed = {}
    entries = []
    section = None
    with open(args.report, encoding="ascii") as handle:
        for line in handle:
            if line.startswith("Entry points"):
                section = "entry"
            elif line.startswith("Bank conflicts"):
                section = "banks"
            elif not line.startswith(" "):
                section = None
            elif section == "entry" and ENTRY_LINE.match(line):
                match = ENTRY_LINE.match(line)
                entries.append((int(match.group(1)), match.group(2)))
            elif section == "banks" and REPORT_LINE.match(line):
                match = REPORT_LINE.match(line)
                listed.setdefault(int(match.group(1)), []).append(match.group(2))

    # Conflicts found in the ROM
    found = []
    with open(args.rom, encoding="ascii") as handle:
        for line in handle:
            match = ROM_LINE.match(line)
            if not match:
                continue
            address, text = int(match.group(1)), match.group(4)
            word = fields(int(match.group(3), 16), int(match.group(2)))
            ops = {key: operand(word[key]) for key in "abcd"}
            for key, op in ops.items():
                if op["used"] and op["offset"] and word["cls"] != 0:
                    found.append((address, text, f"offset_{key}",
                                  f"operand {key} offset {OFFSETS[op['offset']]}"))
            if word["cls"] != CLS_ALU:
                continue
            for first, second in PASS_READS.get(word["op"], []):
                one, other = ops[first], ops[second]
                if not (one["used"] and other["used"]) or one["offset"] or other["offset"]:
                    continue
                if start_bank(one) != start_bank(other):
                    continue
                same = (one["mode"], one["id"]) == (other["mode"], other["id"])
                if same and one["mode"] in (0, 3):
                    continue
                found.append((address, text, f"bank_{first}{second}",
                              f"{first} and {second} start in bank {start_bank(one)}"))

    lines = []
    passed = failed = 0
    for address, text, kind, what in found:
        name = f"{kind}_{label_of(address, entries)}"
        key = what if kind.startswith("offset") else "start in bank"
        if any(key in entry for entry in listed.get(address, [])):
            passed += 1
            continue
        lines.append(f"{address:4d}  {text}: {what}, not in the report")
        lines.append(f"FAIL {name}")
        failed += 1
    lines.append(f"{len(found)} conflicts in the ROM, "
                 f"{sum(len(entry) for entry in listed.values())} lines in the report")
    lines.append(f"{passed} passed, {failed} failed")
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
