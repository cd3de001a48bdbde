#!/usr/bin/env python3
# =============================================================================
# gen_ed25519.py : Ed25519 base-point product jobs for the core bench
# =============================================================================
"""Job pairs of the bench program in dv/tests/cases/ed25519_base_program.uc,
the check of their execute counts, and the bench's ROM with the assembler's
estimate.

  gen_ed25519.py vectors --seed N [--core 0] --out FILE
  gen_ed25519.py counts --log FILE
  gen_ed25519.py rom SOURCE.uc ... --out ROM.sv --step FILE

Expected points come from the reference model's double-and-add, and the
engine route of the model (blinded ladder, y-recovery and map) must agree.
Public keys of clamped scalars are also checked against the cryptography
package and RFC 8032.
"""

import argparse
import os
import random
import re
import sys

from cryptography.hazmat.primitives import serialization
from cryptography.hazmat.primitives.asymmetric import ed25519

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "ucode"))

import ipk_ed25519 as ed                      # noqa: E402
from gen_vectors import Job, words_of         # noqa: E402
from test_ed25519 import rfc8032_vectors      # noqa: E402

OPCODE = 0x28
L_BYTES = 32
MASK64 = (1 << 64) - 1
LADDER_STEPS = 318

# Copy 1 of a pair with this bit in its abort field stays idle, and copy 0
# must take as many cycles as the pair before it.
IDLE_FLAG = 1 << 29


# -----------------------------------------------------------------------------
# Expected values
# -----------------------------------------------------------------------------
def package_public(seed):
    key = ed25519.Ed25519PrivateKey.from_private_bytes(seed)
    return key.public_key().public_bytes(serialization.Encoding.Raw,
                                         serialization.PublicFormat.Raw)


def expected_point(scalar, blind, z):
    point = ed.point_mul(scalar % ed.L, ed.BASE)
    if ed.ladder_product(scalar, ed.BASE, blind, z | 1) != point:
        raise SystemExit(f"engine route of the model differs for x = {scalar:#x}")
    return point


def make_job(scalar, blind, z, public=None):
    if scalar + blind * ed.L >= 1 << LADDER_STEPS:
        raise SystemExit(f"blinded scalar of x = {scalar:#x} exceeds the ladder")
    job = Job(OPCODE, L_BYTES, 0)
    job.operand("N", scalar, L_BYTES)
    job.rand = [blind, z]
    point = expected_point(scalar, blind, z)
    encoding = ed.encode(point)
    if public is not None and encoding != public:
        raise SystemExit(f"public key differs for x = {scalar:#x}")
    job.result = (words_of(int.from_bytes(encoding, "little"), 4)
                  + words_of(point[0], 4) + words_of(point[1], 4))
    return job


# -----------------------------------------------------------------------------
# Job pairs
# -----------------------------------------------------------------------------
def build(rng, core):
    def entropy():
        return rng.getrandbits(64), rng.getrandbits(64)

    def clamped(seed):
        return ed.expand_seed(seed)[0], package_public(seed)

    def job(scalar, public=None, rand=None):
        blind, z = rand or entropy()
        return make_job(scalar, blind, z, public)

    rfc = rfc8032_vectors()[0]
    if package_public(rfc["secret"]) != rfc["public"]:
        raise SystemExit("RFC 8032 test 1 public key differs from the package")
    rfc_scalar, _ = clamped(rfc["secret"])
    seed_scalar, seed_public = clamped(rng.randbytes(32))

    # Ladder outputs at infinity: x = 0 and L give the identity, x = L - 1
    # and the clamped scalar 5L - 1 give -B
    largest = (1 << 255) - 8
    pairs = [
        (job(0), job(1)),
        (job(ed.L - 1), job(ed.L - 2)),
        (job(5 * ed.L - 1), job(rfc_scalar, rfc["public"])),
        (job(seed_scalar, seed_public), job(ed.L)),
        (job(largest, rand=(MASK64, MASK64)), job(rng.getrandbits(253), rand=(0, 0))),
    ]
    for _ in range(2):
        pairs.append((job(rng.getrandbits(253)), job(rng.getrandbits(253))))

    # copy 0 alone, with the other thread idle, which only the core bench
    # can do
    alone = (job(rng.getrandbits(253)), job(rng.getrandbits(253)))
    alone[1].abort = IDLE_FLAG
    if core:
        pairs.append(alone)
    return pairs


def write_vectors(seed, core, path):
    pairs = build(random.Random(seed), core)
    with open(path, "w", encoding="ascii") as handle:
        for pair in pairs:
            for copy, job in enumerate(pair):
                handle.write("\n".join(job.lines(copy)) + "\n")
        handle.write("eof\n")
    print(f"{len(pairs)} job pairs written to {path}")
    return 0


# -----------------------------------------------------------------------------
# Execute counts
# -----------------------------------------------------------------------------
JOB_LINE = re.compile(r"^job (\w+) L=\d+ E=\d+ status \w+/\w+ exec (\d+)/(\d+) cycles")
STEP_LINE = re.compile(r"^step start (\d+)$")


def check_counts(path):
    """Every job of the log, both copies, must take one execute count. The
    idle copy of a job shows 0. The step starts that the bench prints before
    each job line give the ladder's length."""
    counts, steps, starts = [], [], []
    with open(path, encoding="ascii", errors="replace") as handle:
        for line in handle:
            match = STEP_LINE.match(line)
            if match:
                starts.append(int(match.group(1)))
                continue
            match = JOB_LINE.match(line)
            if match and int(match.group(1), 16) == OPCODE:
                counts.extend(int(value) for value in match.group(2, 3) if value != "0")
                steps.extend(later - earlier for earlier, later in zip(starts, starts[1:]))
            if match:
                starts = []
    if not counts:
        print(f"{path}: no base-point product job")
        return 1
    if len(set(counts)) != 1:
        print(f"{path}: execute counts differ: {sorted(set(counts))}")
        return 1
    print(f"base-point product: {counts[0]} execute cycles in all {len(counts)} runs")
    if steps:
        steps.sort()
        print(f"ladder step: median {steps[len(steps) // 2]}, "
              f"{steps[0]} to {steps[-1]} cycles")
    return 0


def write_rom(sources, path, step_path):
    """The ROM without the schedule walks of every shipped job, which the
    report of the shipped sources with this one behind them makes. The
    address of the ladder step goes to step_path for the bench."""
    import ipk_asm
    try:
        prog = ipk_asm.assemble(sources)
        words = [ipk_asm.encode(prog, ins) for ins in prog.instrs]
    except ipk_asm.AsmError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    ipk_asm.write_rom(prog, words, path, ", ".join(sources))
    with open(step_path, "w", encoding="ascii") as handle:
        handle.write(f"{prog.labels['ed25519_step']}\n")
    result = ipk_asm.schedule(prog, OPCODE, 4, 0, mark="ed25519_step")
    marks = result["marks"]
    step = (marks[-1] - marks[1]) / (len(marks) - 2)
    print(f"base-point product: {result['exec']} execute cycles estimated, "
          f"{result['products']} products, ladder step {step:.1f}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("mode", choices=("vectors", "counts", "rom"))
    parser.add_argument("sources", nargs="*")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--core", type=int, default=1,
                        help="0 leaves out the run with the other thread idle")
    parser.add_argument("--out")
    parser.add_argument("--log")
    parser.add_argument("--step", help="file for the address of the ladder step")
    args = parser.parse_args()
    if args.mode == "vectors":
        return write_vectors(args.seed, args.core, args.out)
    if args.mode == "counts":
        return check_counts(args.log)
    return write_rom(args.sources, args.out, args.step)


if __name__ == "__main__":
    sys.exit(main())
