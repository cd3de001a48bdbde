#!/usr/bin/env python3
# =============================================================================
# same_banks.py : programs unchanged by an added program
# =============================================================================
"""Three steps of the check that an added program moves nothing else:
pick the first job pair of one opcode and length from a vector file, compare
two assembler reports and compare the step and job lines of two core-bench
logs. A report or log must hold every line of the shipped one in order, and
may add lines only."""

import argparse
import difflib
import re
import sys
from pathlib import Path

KEPT = re.compile(r"^(step start \d+|job .*)$")
# A section's count covers every program, so an added one may raise it
COUNT = re.compile(r"^(Bank conflicts) \(\d+\)$")


def pick(vectors, out, opcode, length):
    blocks = []
    for line in Path(vectors).read_text().splitlines():
        if line.startswith("job "):
            blocks.append([line])
        elif line.strip() == "eof":
            break
        elif blocks:
            blocks[-1].append(line)
    for first, second in zip(blocks[0::2], blocks[1::2]):
        fields = first[0].split()
        if int(fields[2], 16) == opcode and int(fields[3], 16) == length:
            Path(out).write_text("\n".join(first + second) + "\neof\n")
            return 0
    print(f"{vectors}: no job pair of opcode {opcode:#x} and length {length}")
    return 1


def compare(shipped, added, only_kept):
    old = [COUNT.sub(r"\1", line) for line in Path(shipped).read_text().splitlines()]
    new = [COUNT.sub(r"\1", line) for line in Path(added).read_text().splitlines()]
    if only_kept:
        old = [line for line in old if KEPT.match(line)]
        new = [line for line in new if KEPT.match(line)]
    if not old:
        print(f"{shipped}: nothing to compare")
        return 1
    lost = [line for line in difflib.ndiff(old, new) if line.startswith("- ")]
    for line in lost[:20]:
        print(f"changed: {line[2:]}")
    print(f"{len(old)} lines of {shipped}, {len(lost)} changed in {added}")
    return 1 if lost else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("pick", "report", "log"))
    parser.add_argument("first")
    parser.add_argument("second")
    parser.add_argument("--opcode", type=lambda text: int(text, 0), default=0x10)
    parser.add_argument("--length", type=int, default=32)
    args = parser.parse_args()
    if args.mode == "pick":
        return pick(args.first, args.second, args.opcode, args.length)
    return compare(args.first, args.second, args.mode == "log")


if __name__ == "__main__":
    sys.exit(main())
