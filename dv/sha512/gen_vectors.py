#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : SHA-512 core cases with hashlib digests
# =============================================================================
"""Write the case file of tb_sha512. Every expected digest comes from Python's
hashlib, and the FIPS 180-4 examples from the fixture file.

Usage: gen_vectors.py --seed N --fixture FILE --out FILE
"""

import argparse
import hashlib
import random

MEM_WORDS = 4096
SEG_WORDS_MAX = 15
MSG_BYTES_MAX = 16384
DIGEST_WORDS = 8

# Cycles from the command handshake to idle with every grant given, and to
# the first digest write
FILL_CYCLES = 28
BLOCK_CYCLES = 83
FIRST_WRITE = 20


def blocks(input_bytes):
    return (input_bytes + 17 + 127) // 128


def expected_cycles(input_bytes):
    return FILL_CYCLES + BLOCK_CYCLES * blocks(input_bytes)


def stream_words(data, rng):
    """Big-endian stream words. Bytes past the end of the last word are
    random, because the core must mask them."""
    words = []
    for start in range(0, len(data), 8):
        chunk = data[start:start + 8]
        chunk += bytes(rng.randrange(1, 256) for _ in range(8 - len(chunk)))
        words.append(int.from_bytes(chunk, "big"))
    return words


class Allocator:
    """Word regions of one core's memory, given out in address order."""

    def __init__(self, rng):
        self.rng = rng
        self.next = rng.randrange(0, 64)

    def take(self, words):
        base = self.next
        self.next += words + self.rng.randrange(1, 24)
        assert self.next <= MEM_WORDS, "group does not fit the partition"
        return base


class Case:
    def __init__(self, name, core, refuse, pieces, message, rng, alloc, pattern=0, match="-"):
        """pieces: byte strings of the segments, message: bytes. A nonzero
        pattern seeds the bench's grant draws at the handshake, and match
        names an earlier case whose cycle count must be equal."""
        assert len(pieces) <= 2 and len(message) <= MSG_BYTES_MAX
        self.name = name
        self.core = core
        self.refuse = refuse
        self.pattern = pattern
        self.match = match
        self.segments = []
        self.load = []
        for piece in pieces:
            assert len(piece) % 8 == 0 and len(piece) // 8 <= SEG_WORDS_MAX
            words = stream_words(piece, rng)
            base = alloc.take(len(words)) if words else rng.randrange(MEM_WORDS)
            self.segments.append((base, len(words)))
            self.load.append((base, words))
        while len(self.segments) < 2:
            self.segments.append((rng.randrange(MEM_WORDS), 0))
        words = stream_words(message, rng)
        self.msg_base = alloc.take(len(words)) if words else rng.randrange(MEM_WORDS)
        self.msg_bytes = len(message)
        self.load.append((self.msg_base, words))
        self.dst = alloc.take(DIGEST_WORDS)
        data = b"".join(pieces) + message
        self.cycles = expected_cycles(len(data)) if refuse == 0 else -1
        self.digest = hashlib.sha512(data).digest()

    def lines(self):
        (s0b, s0w), (s1b, s1w) = self.segments
        out = [f"case {self.name} {self.core} {self.refuse} {s0b} {s0w} {s1b} {s1w} "
               f"{self.msg_base} {self.msg_bytes} {self.dst} {self.cycles} {self.pattern} {self.match}"]
        for base, words in self.load:
            if words:
                out.append(f"load {base} {len(words)}")
                out.append(" ".join(f"{w:016x}" for w in words))
        digest = [self.digest[8 * i:8 * i + 8].hex() for i in range(DIGEST_WORDS)]
        out.append("digest " + " ".join(digest))
        return out


class Group:
    def __init__(self, name, rng, cut=0):
        self.name = name
        self.cut = cut
        self.writes = 0
        self.rng = rng
        self.cases = []
        self.alloc = [Allocator(rng), Allocator(rng)]

    def add(self, name, core, refuse, pieces, message, pattern=0, match="-"):
        self.cases.append(Case(name, core, refuse, pieces, message, self.rng, self.alloc[core],
                               pattern, match))

    def lines(self):
        out = [f"group {self.name} {self.cut} {self.writes} {len(self.cases)}"]
        for case in self.cases:
            out += case.lines()
        out.append("endgroup")
        return out


def read_fixture(path):
    """Lines of name, message in hex and digest in hex."""
    cases = []
    with open(path) as fixture:
        for line in fixture:
            if line.strip() and not line.startswith("#"):
                name, message, digest = line.split()
                message = bytes.fromhex(message)
                if hashlib.sha512(message).hexdigest() != digest:
                    raise SystemExit(f"fixture {name}: hashlib disagrees with the listed digest")
                cases.append((name, message))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--fixture", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    def data(length):
        return bytes(rng.randrange(256) for _ in range(length))

    groups = []

    # FIPS 180-4 examples, with and without refused grants
    group = Group("fips", rng)
    for name, message in read_fixture(args.fixture):
        group.add(f"fips_{name}", 0, 0, [], message)
        group.add(f"fips_{name}_refused", 1, 50, [], message)
    groups.append(group)

    # Every length from 0 to 300 bytes, two back to back on each core
    refusals = [0, 25, 60]
    for first in range(0, 301, 4):
        group = Group(f"lengths_{first}", rng)
        for length in range(first, min(first + 4, 301)):
            core = (length - first) % 2
            group.add(f"len_{length}", core, refusals[length % 3], [], data(length))
        groups.append(group)

    # Longest message
    group = Group("long", rng)
    group.add("len_16384", 0, 0, [], data(MSG_BYTES_MAX))
    group.add("len_16384_refused", 1, 50, [], data(MSG_BYTES_MAX))
    groups.append(group)
    group = Group("long_odd", rng)
    group.add("len_16383", 0, 25, [], data(MSG_BYTES_MAX - 1))
    group.add("len_16377", 1, 0, [], data(MSG_BYTES_MAX - 7))
    groups.append(group)

    # Splits of one input into segments and message. The input is 25 words
    # and 3 bytes, so every split leaves a tail byte count in the message.
    source = data(8 * 25 + 3)
    counts = [1, 2, 4, 7, 8, 15]
    splits = [(0, 0)]
    splits += [(w, 0) for w in range(1, SEG_WORDS_MAX + 1)]
    splits += [(0, w) for w in range(1, SEG_WORDS_MAX + 1)]
    splits += [(w0, w1) for w0 in counts for w1 in counts if w0 + w1 <= 25]
    for index in range(0, len(splits), 4):
        group = Group(f"splits_{index}", rng)
        for number, (w0, w1) in enumerate(splits[index:index + 4]):
            pieces = [source[:8 * w0], source[8 * w0:8 * (w0 + w1)]]
            message = source[8 * (w0 + w1):]
            group.add(f"split_{w0}_{w1}", number % 2, refusals[number % 3], pieces, message)
        groups.append(group)

    # Reads refused so often that a block waits for its words
    group = Group("starved", rng)
    group.add("starved_300", 0, 95, [], data(300))
    group.add("starved_split_4_8", 1, 97, [data(32), data(64)], data(77))
    groups.append(group)

    # Equal lengths, other data and addresses, and one grant pattern give
    # equal cycle counts
    for index, (w0, w1, length) in enumerate([(0, 0, 0), (0, 0, 111), (0, 0, 112), (4, 0, 200),
                                              (4, 4, 256), (15, 15, 1000)]):
        name = f"timing_{w0}_{w1}_{length}"
        group = Group(name, rng)
        pattern = 1000 + index
        # Copy d runs beside a, so c and b compare with a finished case
        for copy, core in (("a", 0), ("b", 0), ("d", 1), ("c", 1)):
            pieces = [data(8 * w0), data(8 * w1)]
            match = "-" if copy in "ad" else f"{name}_a"
            group.add(f"{name}_{copy}", core, 40, pieces, data(length), pattern, match)
        groups.append(group)

    # Inputs of the signing steps, and segments with an empty message
    prefix, r_enc, a_enc = data(32), data(32), data(32)
    group = Group("signing", rng)
    group.add("seed_only", 0, 0, [], data(32))
    group.add("prefix_message", 1, 0, [prefix], data(256))
    group.add("r_a_message", 0, 25, [r_enc + a_enc], data(256))
    group.add("r_then_a_message", 1, 25, [r_enc, a_enc], data(256))
    group.add("segments_only", 0, 0, [data(120), data(120)], b"")
    group.add("segment_only", 1, 60, [data(8)], b"")
    groups.append(group)

    # Reset in the fill, in each block and between digest writes of a
    # three-block hash, then a correct hash from the first cycle after reset.
    # The hash ends its cycle C when the reset is asserted.
    first_write = FIRST_WRITE + BLOCK_CYCLES * blocks(32 + 300)
    for cut in (5, 90, 150, 200, first_write, first_write + 3):
        group = Group(f"reset_{cut}", rng, cut=cut)
        group.writes = min(max(cut - first_write + 1, 0), DIGEST_WORDS)
        group.add(f"reset_cut_{cut}", 0, 0, [prefix], data(300))
        group.add(f"reset_after_{cut}", 0, 0, [r_enc, a_enc], data(200))
        groups.append(group)

    with open(args.out, "w") as out:
        for group in groups:
            out.write("\n".join(group.lines()) + "\n")
        out.write("done\n")


if __name__ == "__main__":
    main()
