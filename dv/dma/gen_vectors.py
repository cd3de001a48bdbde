#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : command list for the DMA testbench
# =============================================================================
"""Write the DMA testbench command list.

Each line is an operation letter and four hexadecimal fields:

    R thread addr len raw     read a byte string
    W thread addr len 0       write a byte string
    C 0 addr 0 0              write one completion record
    E lo hi resp 0            respond with resp to beats touching [lo, hi)
    X 0 0 0 0                 remove every error range
    B level 0 0 0             backpressure off (0) or random (1)
    T 0 0 0 0                 start a read-throughput window
    Z wait addr len 0         reset after wait cycles, then read in the first cycle
    S 0 0 0 0                 wait until every client and the memory are idle
    P phase 0 0 0             start a numbered test phase
"""

import argparse
import random

PAGE = 4096
THREADS = 2

# Address windows kept apart so that concurrent commands never overlap
READ_BASE = [0x0000_0001_0000_0000, 0x0000_0002_0000_0000]
WRITE_BASE = [0x0000_0003_0000_0000, 0x0000_0004_0000_0000]
RECORD_BASE = 0x0000_0005_0000_0000
ERROR_BASE = 0x0000_0006_0000_0000


class Writer:
    def __init__(self, path):
        self.lines = []
        self.path = path
        self.phase = 0

    def op(self, letter, a=0, b=0, c=0, d=0):
        self.lines.append(f"{letter} {a:x} {b:x} {c:x} {d:x}")

    def begin(self):
        self.phase += 1
        self.op("P", self.phase)

    def sync(self):
        self.op("S")

    def save(self):
        with open(self.path, "w", encoding="ascii") as out:
            out.write("\n".join(self.lines) + "\n")


def sweep(w, rng):
    """Every length 1..64 at every start alignment 0..15, both directions."""
    w.begin()
    w.op("B", 1)
    for length in range(1, 65):
        for align in range(16):
            thread = (length + align) % THREADS
            page = rng.randrange(1, 256) * PAGE
            w.op("R", thread, READ_BASE[thread] + page + 0x100 + align, length, 0)
        w.sync()
    for length in range(1, 65):
        for align in range(16):
            thread = (length + align) % THREADS
            slot = (length * 16 + align) * 0x200
            w.op("W", thread, WRITE_BASE[thread] + slot + align, length, 0)
        w.sync()


def random_lengths(w, rng, count):
    """Random lengths to 512 bytes, raw reads and 4 KB crossings."""
    w.begin()
    w.op("B", 1)
    for index in range(count):
        thread = rng.randrange(THREADS)
        length = rng.randrange(1, 513)
        if index % 4 == 0:
            # Straddle a 4 KB page
            page = rng.randrange(1, 1024) * PAGE
            addr = page - rng.randrange(1, length + 16)
        else:
            addr = rng.randrange(0, 1 << 24)
        w.op("R", thread, READ_BASE[thread] + addr, length, 0)
        if index % 3 == 0:
            raw_len = 8 * rng.randrange(1, 65)
            raw_addr = rng.randrange(0, 1 << 24) & ~7
            w.op("R", thread, READ_BASE[thread] + raw_addr, raw_len, 1)
        waddr = (index * 0x400) + rng.randrange(0, 0x100)
        if index % 4 == 1:
            waddr = (index + 1) * PAGE - rng.randrange(1, length + 16)
        w.op("W", thread, WRITE_BASE[thread] + (1 << 28) + waddr, length, 0)
        if index % 16 == 15:
            w.sync()
    w.sync()


def descriptors(w, rng):
    """Raw reads of 64-byte descriptors on 8-byte and 64-byte boundaries."""
    w.begin()
    w.op("B", 1)
    for index in range(64):
        thread = index % THREADS
        addr = READ_BASE[thread] + (2 << 28) + index * 64
        if index % 2:
            addr += 8 * rng.randrange(1, 8)
        w.op("R", thread, addr, 64, 1)
    w.sync()


def throughput(w):
    """Back-to-back 512-byte reads on both threads without backpressure."""
    w.begin()
    w.op("B", 0)
    w.sync()
    w.op("T")
    for index in range(32):
        for thread in range(THREADS):
            w.op("R", thread, READ_BASE[thread] + (3 << 28) + index * 512, 512, 0)
    w.sync()


def read_errors(w):
    """SLVERR and DECERR on the first, middle and last burst of a command."""
    w.begin()
    w.op("B", 0)
    case = 0
    for resp in (2, 3):
        for burst in range(3):
            for thread in range(THREADS):
                base = ERROR_BASE + case * 0x10000 + 0x1000
                case += 1
                # 512 bytes at offset 8 take bursts of 16, 16 and 1 beats
                addr = base + 8
                bad = base + burst * 256
                w.op("E", bad, bad + 16, resp)
                w.op("R", thread, addr, 512, 0)
                w.op("R", thread, base + 0x2000 + 3, 200, 0)
                w.op("R", thread, base + 0x3000, 64, 1)
                w.sync()
                w.op("X")
    # Error while the command still waits for read IDs behind an earlier one
    for thread in range(THREADS):
        base = ERROR_BASE + 0x0080_0000 + thread * 0x10000
        w.op("E", base + 0x1000, base + 0x1010, 3)
        w.op("R", thread, base + 8, 512, 0)
        w.op("R", thread, base + 0x1008, 512, 0)
        w.op("R", thread, base + 0x3004, 300, 0)
        w.sync()
        w.op("X")
    # A short failed read queued behind a long clean one is drained before
    # the long one delivers its last word
    w.op("B", 1)
    for thread in range(THREADS):
        base = ERROR_BASE + 0x0140_0000 + thread * 0x10000
        w.op("E", base + 0x2000, base + 0x2010, 3)
        w.op("R", thread, base + 0x100, 512, 0)
        w.op("R", thread, base + 0x2004, 8, 0)
        w.op("R", thread, base + 0x3000, 40, 0)
        w.sync()
        w.op("X")
    # Error with backpressure and a raw read
    w.op("B", 1)
    for thread in range(THREADS):
        base = ERROR_BASE + 0x0100_0000 + thread * 0x10000
        w.op("E", base + 0x130, base + 0x131, 2)
        w.op("R", thread, base + 0x100, 256, 1)
        w.op("R", thread, base + 0x4005, 77, 0)
        w.sync()
        w.op("X")


def write_errors(w):
    """Write errors on the first, middle and last burst of a command."""
    w.begin()
    for level in (0, 1):
        w.op("B", level)
        case = 0
        for resp in (2, 3):
            for burst in range(3):
                for thread in range(THREADS):
                    base = ERROR_BASE + 0x0200_0000 + (level * 64 + case) * 0x10000
                    case += 1
                    addr = base + 8
                    bad = base + burst * 256
                    w.op("E", bad, bad + 16, resp)
                    w.op("W", thread, addr, 512, 0)
                    w.sync()
                    w.op("X")
                    w.op("W", thread, base + 0x8003, 100, 0)
                    w.sync()
    # Record write error
    w.op("E", RECORD_BASE + 0x100, RECORD_BASE + 0x110, 3)
    w.op("C", 0, RECORD_BASE + 0x100)
    w.sync()
    w.op("X")


def concurrent(w, rng, count):
    """Both threads and the record channel at once."""
    w.begin()
    w.op("B", 1)
    for index in range(count):
        for thread in range(THREADS):
            length = rng.randrange(1, 513)
            addr = READ_BASE[thread] + (4 << 28) + rng.randrange(0, 1 << 20)
            w.op("R", thread, addr, length, 0)
            waddr = WRITE_BASE[thread] + (2 << 28) + index * 0x400 + rng.randrange(0, 0x100)
            w.op("W", thread, waddr, rng.randrange(1, 513), 0)
        w.op("C", 0, RECORD_BASE + index * 16)
    w.sync()


def reset_traffic(w, rng):
    """Reset in mid-traffic on every client, then a read right after it."""
    w.begin()
    w.op("B", 1)
    for case, wait in enumerate((3, 40, 90, 170)):
        for thread in range(THREADS):
            base = (5 << 28) + case * 0x10000
            w.op("R", thread, READ_BASE[thread] + base + 3, 512, 0)
            w.op("R", thread, READ_BASE[thread] + base + 0x1000, 200, 1)
            w.op("W", thread, WRITE_BASE[thread] + base + 5, 400, 0)
        w.op("C", 0, RECORD_BASE + 0x10000 + case * 16)
        w.op("Z", wait, READ_BASE[0] + (6 << 28) + case * 0x1000 + 7, rng.randrange(1, 513))
        w.op("W", 1, WRITE_BASE[1] + (6 << 28) + case * 0x1000 + 9, 100, 0)
        w.op("R", 1, READ_BASE[1] + (6 << 28) + case * 0x1000 + 1, 33, 0)
        w.sync()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--long", action="store_true", help="larger random sets")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    w = Writer(args.out)
    scale = 8 if args.long else 1
    sweep(w, rng)
    random_lengths(w, rng, 96 * scale)
    descriptors(w, rng)
    throughput(w)
    read_errors(w)
    write_errors(w)
    concurrent(w, rng, 48 * scale)
    reset_traffic(w, rng)
    w.save()


if __name__ == "__main__":
    main()
