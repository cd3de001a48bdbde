#!/usr/bin/env python3
# =============================================================================
# split_vectors.py : share sequencer job pairs among parallel runs
# =============================================================================

import argparse
import sys
from pathlib import Path

IDLE_BIT = 29
FLAG_KEY_SLOT = 1


def read_pairs(path):
    """Job pairs in file order, each as the lines of both copies."""
    jobs = []
    for line in Path(path).read_text().splitlines():
        if line.startswith("job "):
            jobs.append([line])
        elif line.strip() == "eof":
            break
        elif line.strip():
            if not jobs:
                raise ValueError(f"{path}: line before the first job: {line[:40]}")
            jobs[-1].append(line)
    if len(jobs) % 2:
        raise ValueError(f"{path}: {len(jobs)} jobs, not whole pairs")
    return [jobs[index] + jobs[index + 1] for index in range(0, len(jobs), 2)]


def needs_previous(pair):
    """A pair with one copy idle is checked against the pair before it, and a
    slot job without a slot image of its own reads the image that the pair
    before it left."""
    jobs = [line.split() for line in pair if line.startswith("job ")]
    images = [int(line.split()[1], 16) for line in pair if line.startswith("slot ")]
    if any(int(job[8], 16) >> IDLE_BIT & 1 for job in jobs):
        return True
    return any(int(job[9], 16) & FLAG_KEY_SLOT for job in jobs) and not any(images)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vectors", required=True)
    parser.add_argument("--parts", type=int, required=True)
    parser.add_argument("--out", required=True, help="file name with %%d for the part")
    args = parser.parse_args()

    pairs = read_pairs(args.vectors)
    groups = []
    for pair in pairs:
        if groups and needs_previous(pair):
            groups[-1].extend(pair)
        else:
            groups.append(list(pair))
    if args.parts < 1 or args.parts > len(groups):
        print(f"{args.vectors}: {len(groups)} groups of job pairs cannot fill {args.parts} parts")
        return 1

    # Dealt in turn, so the long job kinds, which the generator writes
    # together, spread over every part
    parts = [[] for _ in range(args.parts)]
    for index, group in enumerate(groups):
        parts[index % args.parts].extend(group)
    for number, lines in enumerate(parts, 1):
        Path(args.out % number).write_text("\n".join(lines + ["eof"]) + "\n")
    print(f"{len(pairs)} job pairs of {args.vectors} in {args.parts} parts")
    return 0


if __name__ == "__main__":
    sys.exit(main())
