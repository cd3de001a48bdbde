#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : ALU lane test vectors from Python integers
# =============================================================================
"""Write the ALU lane bench's vector file.

Expected results are computed here with Python integers from the operation
definitions, and digests with hashlib. Expected cycle counts come from the lane's published formula,
and register start banks are chosen so that the lane's own accesses never
meet in a bank, which is the condition under which the formula holds.
"""

import argparse
import hashlib
import random

WORD = 64
MASK64 = (1 << WORD) - 1
BANKS = 32
SIZES = (2, 4, 9, 16, 64)
REGION_END = 4000          # registers stay below the bench's scratch rows
RD_TO_WR = 4               # read grant to write grant of one beat
N0_CYCLES = 39
FWD_BEATS = 5

OPS = {
    "COPY": 0, "SETW": 1, "ADD": 2, "SUB": 3, "SUBADD": 4, "MODADD": 5,
    "MODSUB": 6, "MODDBL": 7, "HALVE": 8, "CSUB": 9, "CMPLT": 10,
    "ISZERO": 11, "BIT": 12, "EXT": 13, "BITLEN": 14, "N0": 15, "SEL": 16,
}

# Bitwise and constant operations of the X25519 program, kept apart so the
# random draws over OPS stay as they were
X25519_OPS = {"AND": 27, "OR": 28, "XOR": 29, "XCONST": 30}

# One-pass doubling chains, also kept apart from the random draws. Bit 0 of
# imm picks the chain, and bit 1 takes its borrow as clear, which starts it.
CHAIN_OPS = {"DBLSTEP": 17, "DBLEND": 18}
CHAIN_FIRST = 2

# Byte reversal and the hash instructions of the Ed25519 programs, also kept
# apart from the random draws. HASH takes bits 14:13 of its message byte
# count from the word count and the rest from imm.
ED25519_OPS = {"BSWAP": 19, "HSEG": 20, "HASH": 21}
CODES = {**OPS, **X25519_OPS, **CHAIN_OPS, **ED25519_OPS}
HASH_MSG_MAX = 16384
HASH_SEG_MAX = 15
HASH_FIRST_READ = 1        # first read request after the command
HASH_BLOCK = 83
HASH_SPAN = 29             # read stage cycles of HASH besides its blocks
HASH_LOW = 3900            # hash data stays below the bench's scratch rows

# XCONST entries by index, from their definitions
P25519 = 2 ** 255 - 19
ORDER_L = 2 ** 252 + 27742317777372353535851937790883648493
XCONST_TABLE = [P25519, P25519 << 131, 121665, 486662, 8 * ORDER_L,
                2 * (P25519 + 1) - 8 * ORDER_L, 2 ** 255 - 8, 2 ** 254,
                2 ** 255 - 1]

# Passes of each operation: (X source, Y source, writes)
PASSES = {
    "COPY": [("A", None, True)],
    "SETW": [(None, None, True)],
    "ADD": [("A", "B", True)],
    "SUB": [("A", "B", True)],
    "SUBADD": [("A", "B", True), ("D", "C", True)],
    "MODADD": [("A", "B", True), ("D", "C", True), ("D", "C", True)],
    "MODSUB": [("A", "B", True), ("D", "C", True)],
    "MODDBL": [("A", None, True), ("D", "C", True), ("D", "C", True)],
    "HALVE": [("A", "C", True), ("D", "SHIFT", True)],
    "CSUB": [("A", "C", True), ("D", "C", True)],
    "CMPLT": [("A", "B", False)],
    "ISZERO": [("A", None, False)],
    "BIT": [("A", None, False)],
    "EXT": [("A", None, False)],
    "BITLEN": [("A", None, False)],
    "N0": [("A", None, True)],
    "SEL": [("A", "B", True)],
    "AND": [("A", "B", True)],
    "OR": [("A", "B", True)],
    "XOR": [("A", "B", True)],
    "XCONST": [(None, None, True)],
    "DBLSTEP": [("A", "C", True)],
    "DBLEND": [("A", "C", True)],
    "BSWAP": [("A", None, True)],
}


# -----------------------------------------------------------------------------
# Timing model
# -----------------------------------------------------------------------------
def beats(op, words):
    return 1 if op == "N0" else (words + 1) // 2


def forwarded(op, words):
    """Passes of at most five beats take D from the pass before, not from memory."""
    return op != "N0" and words <= 2 * FWD_BEATS


def pass_spacing(op, words, ysrc):
    """Cycles from the start of one pass to the start of the next, which reads D."""
    nb = beats(op, words)
    if forwarded(op, words):
        if nb == 1 or (ysrc == "SHIFT" and nb == 2):
            return nb + 1
        return nb
    if nb == 1:
        return 5
    spacing = max(nb, 6)
    return spacing + {4: 2, 5: 1}.get(spacing % 8, 0)


def pass_starts(op, words):
    """Start of each pass relative to the first read of the operation."""
    starts = [0]
    for (_, ysrc, _) in PASSES[op][1:]:
        starts.append(starts[-1] + pass_spacing(op, words, ysrc))
    return starts


def hash_blocks(input_bytes):
    return (input_bytes + 144) // 128


def read_span(op, words):
    """Cycles the read stage spends on one operation.

    For HASH, words stands for the input byte count of the whole hash.
    """
    if op == "HSEG":
        return 1
    if op == "HASH":
        return HASH_SPAN + HASH_BLOCK * hash_blocks(words)
    if op == "N0":
        return N0_CYCLES - 1
    return pass_starts(op, words)[-1] + beats(op, words)


def sequence_cycles(ops):
    """Cycles from the first issue handshake to o_idle for back-to-back issue."""
    start = 1
    for (op, words) in ops[:-1]:
        start += read_span(op, words)
    op, words = ops[-1]
    if op == "N0":
        return start + N0_CYCLES - 1
    if op == "HASH":
        return start + read_span(op, words)
    return start + read_span(op, words) + RD_TO_WR


def expected_cycles(op, words):
    """Cycles from the issue handshake to the first cycle of o_idle."""
    return sequence_cycles([(op, words)])


def expected_writes(op, words):
    if op == "N0":
        return 2
    if op == "HASH":
        return 8
    if op == "HSEG":
        return 0
    return sum(words for (_, _, writes) in PASSES[op] if writes)


def accesses(op, words, bases, start, used):
    """Add the addresses the lane touches in each cycle to used."""
    if op == "N0":
        used.setdefault(start, []).extend([bases["A"], bases["A"] + 1])
        used.setdefault(start + N0_CYCLES - 2, []).extend([bases["D"], bases["D"] + 1])
        return
    nb = beats(op, words)
    forward = forwarded(op, words)
    for (xsrc, ysrc, writes), offset in zip(PASSES[op], pass_starts(op, words)):
        for k in range(nb):
            lanes = [2 * k] + ([2 * k + 1] if 2 * k + 1 < words else [])
            reads = []
            from_memory = xsrc and not (forward and xsrc == "D")
            if from_memory:
                reads += [bases[xsrc] + j for j in lanes]
            if ysrc == "SHIFT":
                if 2 * k + 2 < words and from_memory:
                    reads.append(bases[xsrc] + 2 * k + 2)
            elif ysrc:
                reads += [bases[ysrc] + j for j in lanes]
            used.setdefault(start + offset + k, []).extend(reads)
            if writes:
                used.setdefault(start + offset + k + RD_TO_WR, []).extend(
                    bases["D"] + j for j in lanes)


def has_conflict(used):
    for addrs in used.values():
        banks = [a % BANKS for a in addrs]
        if len(banks) != len(set(banks)):
            return True
    return False


def schedule_conflicts(op, words, bases):
    """True when two of the lane's accesses share a bank in one cycle."""
    used = {}
    accesses(op, words, bases, 1, used)
    return has_conflict(used)


# -----------------------------------------------------------------------------
# Reference results
# -----------------------------------------------------------------------------
def chain_step(value, modulus):
    """One doubling of a chain on the signed value in [-C, C)."""
    return 2 * value - modulus if value >= 0 else 2 * value + modulus


def reference(op, words, a, b, c, imm, width, flag, borrow=None):
    """Return (D value or None, D words written, flag, xval).

    An xval of -1 means the operation leaves o_xval unchanged. borrow holds
    the lane's two chain borrows and is updated by the chain operations.
    """
    top = 1 << (WORD * words)
    d = None
    xval = -1
    if borrow is None:
        borrow = [0, 0]
    if op in CHAIN_OPS:
        chain = imm & 1
        negative = borrow[chain] and not imm & CHAIN_FIRST
        value = a - top if negative else a
        if op == "DBLSTEP":
            value = chain_step(value, c)
            borrow[chain] = int(value < 0)
        else:
            value = value + c if value < 0 else value
            borrow[chain] = 0
        return value % top, words, flag, xval
    if op == "COPY":
        d = a
    elif op == "SETW":
        d = imm
    elif op == "ADD":
        d = (a + b) % top
        flag = int(a + b >= top)
    elif op == "SUB":
        d = (a - b) % top
        flag = int(a < b)
    elif op == "SUBADD":
        d = (a - b + c) % top
    elif op == "MODADD":
        d = (a + b) % c
    elif op == "MODSUB":
        d = (a - b) % c
    elif op == "MODDBL":
        d = (2 * a) % c
    elif op == "HALVE":
        d = (a + (a & 1) * c) >> 1
    elif op == "CSUB":
        d = a - c if a >= c else a
    elif op == "CMPLT":
        flag = int(a < b)
    elif op == "ISZERO":
        flag = int(a == 0)
    elif op == "BIT":
        flag = (a >> imm) & 1
    elif op == "EXT":
        xval = (a >> imm) & ((1 << (width + 1)) - 1)
    elif op == "BITLEN":
        xval = a.bit_length()
    elif op == "N0":
        low = a % (1 << 128)
        d = (-pow(low, -1, 1 << 128)) % (1 << 128)
        return d, 2, flag, xval
    elif op == "SEL":
        d = a if flag else b
    elif op == "AND":
        d = a & b
    elif op == "OR":
        d = a | b
    elif op == "XOR":
        d = a ^ b
    elif op == "XCONST":
        index = imm % 16
        d = (XCONST_TABLE[index] if index < len(XCONST_TABLE) else 0) % top
    elif op == "BSWAP":
        d = sum(int.from_bytes(word.to_bytes(8, "little"), "big") << (WORD * i)
                for i, word in enumerate(to_words(a, words)))
    return d, (words if d is not None else 0), flag, xval


# -----------------------------------------------------------------------------
# Case construction
# -----------------------------------------------------------------------------
def to_words(value, count):
    return [(value >> (WORD * i)) & MASK64 for i in range(count)]


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.count = 0
        self.borrow = [0, 0]

    def pick_bases(self, op, words, overlap, spread):
        """Random non-overlapping windows whose schedule has no bank conflict."""
        span = words + 2
        for _ in range(2000):
            slots = self.rng.sample(range(1, REGION_END // spread - 1), 4)
            bases = {name: slot * spread + self.rng.randrange(BANKS)
                     for name, slot in zip("ABCD", slots)}
            starts = sorted(bases.values())
            if any(high - low < span for low, high in zip(starts, starts[1:])):
                continue
            if overlap:
                bases["D"] = bases[overlap[0]] + overlap[1]
            if max(bases.values()) + span >= REGION_END or min(bases.values()) < 1:
                continue
            if not schedule_conflicts(op, words, bases):
                return bases
        raise RuntimeError(f"no conflict-free bases for {op} words={words}")

    def case(self, name, op, words, a=0, b=0, c=0, imm=0, width=0, flag=0,
             overlap=None, stall=0, group=0, bases=None, xval_seen=-1):
        if bases is None:
            bases = self.pick_bases(op, words, overlap, max(80, words + 2 + BANKS))
        d, dwords, flag_out, xval = reference(op, words, a, b, c, imm, width, flag,
                                              self.borrow)
        if xval < 0:
            xval = xval_seen
        cycles = expected_cycles(op, words)
        writes = expected_writes(op, words) if d is not None else 0
        self.count += 1
        self.lines.append(
            f"case {name} {CODES[op]} {words} {bases['A']} {bases['B']} {bases['C']} "
            f"{bases['D']} {imm} {width} {flag} {stall} {group}")

        # Memory image: D window with random fill, sources, then guards
        src_words = 2 if op == "N0" else words
        image = {}
        for offset in range(words):
            image[bases["D"] + offset] = self.rng.getrandbits(WORD)
        for reg, value in (("A", a), ("B", b), ("C", c)):
            for offset, word in enumerate(to_words(value, src_words)):
                image[bases[reg] + offset] = word
        window = set(range(bases["D"], bases["D"] + words))
        if overlap:
            window |= set(range(bases[overlap[0]], bases[overlap[0]] + src_words))
        low = min(window)
        high = max(window)
        image[low - 1] = self.rng.getrandbits(WORD)
        image[high + 1] = self.rng.getrandbits(WORD)
        for addr in sorted(image):
            self.load(addr, [image[addr]])

        expect = dict(image)
        if d is not None:
            for offset, word in enumerate(to_words(d, dwords)):
                expect[bases["D"] + offset] = word
        span = list(range(low - 1, high + 2))
        self.lines.append(f"expect_d {low - 1} {len(span)} "
                          + " ".join(f"{expect[addr]:016x}" for addr in span))
        self.lines.append(f"expect {flag_out} {xval} {cycles} {writes}")
        self.lines.append("end")
        return flag_out, xval

    def load(self, addr, values):
        self.lines.append(f"load {addr} {len(values)} "
                          + " ".join(f"{w:016x}" for w in values))


# -----------------------------------------------------------------------------
# Operand sets
# -----------------------------------------------------------------------------
def random_modulus(rng, bits, full_top=False):
    value = rng.getrandbits(bits) | 1
    value |= 1 << (bits - 1)
    if full_top:
        value |= ((1 << 32) - 1) << (bits - 32)
    return value


def cases_for_size(out, rng, s, extra):
    words = s + 3
    top = 1 << (WORD * words)
    ones = top - 1
    carry_chain = ones ^ ((1 << (WORD * (words - 1))) - 1) | ((1 << (WORD * (words - 1))) - 1)
    moduli = [random_modulus(rng, WORD * s), random_modulus(rng, WORD * words, True),
              ones]
    rand = lambda: rng.getrandbits(WORD * words)
    tag = f"s{s}"

    def c(name, op, **kw):
        out.case(f"{name}_{tag}", op, words, **kw)

    # copies and constants
    c("copy_rand", "COPY", a=rand())
    c("copy_ones", "COPY", a=ones)
    c("copy_same", "COPY", a=rand(), overlap=("A", 0))
    c("copy_down", "COPY", a=rand(), overlap=("A", -3))
    c("setw_max", "SETW", imm=8191)
    c("setw_zero", "SETW", imm=0)

    # plain add and subtract
    c("add_chain", "ADD", a=carry_chain, b=1)
    c("add_ones", "ADD", a=ones, b=ones)
    c("add_zero", "ADD", a=0, b=0)
    c("add_rand", "ADD", a=rand(), b=rand())
    c("add_over_a", "ADD", a=rand(), b=rand(), overlap=("A", 0))
    c("add_over_b", "ADD", a=rand(), b=rand(), overlap=("B", 0))
    c("sub_borrow", "SUB", a=0, b=1)
    c("sub_equal", "SUB", a=ones, b=ones)
    c("sub_rand", "SUB", a=rand(), b=rand())
    c("sub_over_b", "SUB", a=rand(), b=rand(), overlap=("B", 0))
    c("subadd_rand", "SUBADD", a=rand(), b=rand(), c=rand(), flag=1)
    c("subadd_wrap", "SUBADD", a=0, b=1, c=1)

    for index, n in enumerate(moduli):
        def below():
            return rng.randrange(n)
        m = f"m{index}"
        c(f"modadd_top_{m}", "MODADD", a=n - 1, b=n - 1, c=n)
        c(f"modadd_exact_{m}", "MODADD", a=n - 1, b=1, c=n)
        c(f"modadd_zero_{m}", "MODADD", a=0, b=0, c=n)
        c(f"modadd_rand_{m}", "MODADD", a=below(), b=below(), c=n)
        c(f"modsub_under_{m}", "MODSUB", a=0, b=n - 1, c=n)
        c(f"modsub_equal_{m}", "MODSUB", a=n - 1, b=n - 1, c=n)
        c(f"modsub_rand_{m}", "MODSUB", a=below(), b=below(), c=n)
        c(f"moddbl_top_{m}", "MODDBL", a=n - 1, c=n)
        c(f"moddbl_one_{m}", "MODDBL", a=1, c=n)
        c(f"moddbl_rand_{m}", "MODDBL", a=below(), c=n)
        c(f"halve_odd_{m}", "HALVE", a=n - 2, c=n)
        c(f"halve_top_{m}", "HALVE", a=n - 1, c=n)
        c(f"halve_one_{m}", "HALVE", a=1, c=n)
        c(f"halve_rand_{m}", "HALVE", a=below(), c=n)
        c(f"csub_equal_{m}", "CSUB", a=n, c=n)
        c(f"csub_below_{m}", "CSUB", a=n - 1, c=n)
        c(f"csub_ones_{m}", "CSUB", a=ones, c=n)
        c(f"csub_zero_{m}", "CSUB", a=0, c=n)
        c(f"dblstep_top_{m}", "DBLSTEP", a=n - 1, c=n, imm=CHAIN_FIRST)
        c(f"dblstep_zero_{m}", "DBLSTEP", a=0, c=n, imm=CHAIN_FIRST | 1)
        c(f"dblstep_rand_{m}", "DBLSTEP", a=below(), c=n, imm=1)
        c(f"dblend_rand_{m}", "DBLEND", a=rand(), c=n, imm=1)
        c(f"dblend_again_{m}", "DBLEND", a=below(), c=n, imm=1)
    n = moduli[0]
    c("modadd_over_a", "MODADD", a=rng.randrange(n), b=rng.randrange(n), c=n, overlap=("A", 0))
    c("modsub_over_b", "MODSUB", a=rng.randrange(n), b=rng.randrange(n), c=n, overlap=("B", 0))
    c("halve_over_a", "HALVE", a=rng.randrange(n), c=n, overlap=("A", 0))
    c("moddbl_over_a", "MODDBL", a=rng.randrange(n), c=n, overlap=("A", 0))

    # compare and tests
    a = rand()
    c("cmplt_equal", "CMPLT", a=a, b=a)
    c("cmplt_low", "CMPLT", a=a ^ 1 if a & 1 else a, b=a | 1)
    c("cmplt_high", "CMPLT", a=a & ~(1 << (WORD * words - 1)), b=a | (1 << (WORD * words - 1)))
    c("cmplt_greater", "CMPLT", a=a | 1, b=a & ~1)
    c("iszero_zero", "ISZERO", a=0)
    c("iszero_one", "ISZERO", a=1)
    c("iszero_top", "ISZERO", a=1 << (WORD * words - 1))
    for imm in (0, 63, 64, WORD * words - 1, WORD * words, 8191):
        c(f"bit_{imm}_set", "BIT", a=ones, imm=imm)
        c(f"bit_{imm}_rand", "BIT", a=rand(), imm=imm)
    for imm, width in ((0, 0), (60, 7), (63, 1), (WORD * words - 4, 7), (8000, 3),
                       (rng.randrange(WORD * words), rng.randrange(8))):
        c(f"ext_{imm}_{width}", "EXT", a=rand(), imm=imm, width=width)
        c(f"ext_{imm}_{width}_ones", "EXT", a=ones, imm=imm, width=width)
    c("bitlen_zero", "BITLEN", a=0)
    c("bitlen_one", "BITLEN", a=1)
    c("bitlen_top", "BITLEN", a=ones)
    c("bitlen_word", "BITLEN", a=1 << 64)
    c("bitlen_rand", "BITLEN", a=rng.getrandbits(rng.randrange(1, WORD * words)))

    # n0' and select
    c("n0_one", "N0", a=1)
    c("n0_ones", "N0", a=(1 << 128) - 1)
    c("n0_rand", "N0", a=rng.getrandbits(128) | 1)
    c("sel_set", "SEL", a=rand(), b=rand(), flag=1)
    c("sel_clear", "SEL", a=rand(), b=rand(), flag=0)

    for index in range(extra):
        op = rng.choice(sorted(OPS))
        n = random_modulus(rng, WORD * s)
        c(f"rand{index}", op, a=rng.randrange(n) | (op == "N0"), b=rng.randrange(n), c=n,
          imm=rng.randrange(8192), width=rng.randrange(8), flag=rng.randrange(2))


def x25519_cases(out, rng):
    """Bitwise operations and every constant at the program's and other sizes."""
    for words in (1, 2, 3, 4, 5, 7, 12, 19, 67):
        top = 1 << (WORD * words)
        ones = top - 1
        rand = lambda: rng.getrandbits(WORD * words)
        for op in ("AND", "OR", "XOR"):
            name = op.lower()
            out.case(f"{name}_rand_w{words}", op, words, a=rand(), b=rand())
            out.case(f"{name}_ones_w{words}", op, words, a=ones, b=rand())
            out.case(f"{name}_zero_w{words}", op, words, a=0, b=rand(), flag=1)
            out.case(f"{name}_over_a_w{words}", op, words, a=rand(), b=rand(),
                     overlap=("A", 0))
            out.case(f"{name}_over_b_w{words}", op, words, a=rand(), b=rand(),
                     overlap=("B", 0))
        for index in (0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 15, 16 + 1):
            out.case(f"xconst_{index}_w{words}", "XCONST", words, imm=index,
                     flag=rng.randrange(2))


def operands(rng, op, words):
    """Random operands that meet the operation's preconditions."""
    bits = WORD * words
    n = rng.getrandbits(bits) | 1 | (1 << (bits - 1))
    a = rng.randrange(n)
    if op == "N0":
        a |= 1
    return dict(a=a, b=rng.randrange(n), c=n, imm=rng.randrange(bits + 70),
                width=rng.randrange(8))


def small_cases(out, rng):
    """One- to four-word operands, where a pass is one or two beats."""
    for words in (1, 2, 3, 4):
        for op in sorted(OPS):
            for rep in range(2):
                kw = operands(rng, op, words)
                if op in ("HALVE",) and rep == 0:
                    kw["a"] = kw["c"] - 2
                if op in ("MODADD", "MODDBL") and rep == 0:
                    kw["a"] = kw["b"] = kw["c"] - 1
                out.case(f"small_{op.lower()}_w{words}_{rep}", op, words,
                         flag=rng.randrange(2), **kw)
        for op in sorted(CHAIN_OPS):
            for rep in range(3):
                kw = operands(rng, op, words)
                out.case(f"small_{op.lower()}_w{words}_{rep}", op, words, **kw)


def spacing_cases(out, rng):
    """Word counts around raised pass spacings and around the forwarding limit."""
    for words in (9, 10, 11, 12, 23, 24, 25, 26, 39, 40, 41, 42, 55, 56, 57, 58):
        for op in ("SUBADD", "MODADD", "MODSUB", "HALVE", "CSUB"):
            out.case(f"spacing_{op.lower()}_w{words}", op, words, **operands(rng, op, words))


def sequence_bases(rng, plan):
    """Disjoint windows for every operation of a plan, free of bank conflicts, or None."""
    for _ in range(5000):
        taken = []
        all_bases = []
        ok = True
        for (op, words) in plan:
            span = max(words, 2) + 2
            bases = {}
            for reg in "ABCD":
                for _ in range(200):
                    base = rng.randrange(2, REGION_END - span)
                    if all(base + span <= low or base >= high for (low, high) in taken):
                        break
                else:
                    ok = False
                    break
                bases[reg] = base
                taken.append((base - 2, base + span))
            if not ok:
                break
            all_bases.append(bases)
        if not ok:
            continue
        used = {}
        start = 1
        for (op, words), bases in zip(plan, all_bases):
            accesses(op, words, bases, start, used)
            start += read_span(op, words)
        if not has_conflict(used):
            return all_bases
    return None


def sequence_cases(out, rng, count):
    """Operations issued back to back without waiting for o_idle."""
    plans = [[("CMPLT", 7), ("SEL", 7)], [("ISZERO", 5), ("SEL", 3), ("SEL", 12)],
             [("N0", 7), ("COPY", 5)], [("MODADD", 7), ("ADD", 2), ("HALVE", 1)]]
    choices = sorted(op for op in OPS if op != "N0")
    placed = []
    for plan in plans:
        all_bases = sequence_bases(rng, plan)
        if all_bases is None:
            raise RuntimeError(f"no conflict-free windows for {plan}")
        placed.append((plan, all_bases))
    # A random plan whose windows cannot be placed without a bank conflict is
    # replaced by the next draw, so the count of sequences stays fixed.
    while len(placed) < len(plans) + count:
        plan = [(rng.choice(choices), rng.choice((1, 2, 3, 5, 7, 12, 19, 30)))
                for _ in range(rng.randint(2, 6))]
        if rng.randrange(4) == 0:
            plan.insert(rng.randrange(len(plan) + 1), ("N0", 7))
        all_bases = sequence_bases(rng, plan)
        if all_bases is not None:
            placed.append((plan, all_bases))
    for index, (plan, all_bases) in enumerate(placed):
        out.lines.append(f"seq seq{index} {len(plan)} {sequence_cycles(plan)}")
        flag = rng.randrange(2)
        xval_seen = -1
        for step, ((op, words), bases) in enumerate(zip(plan, all_bases)):
            kw = operands(rng, op, words)
            if op == "ISZERO" and rng.randrange(2):
                kw["a"] = 0
            flag, xval_seen = out.case(f"seq{index}_{step}_{op.lower()}", op, words,
                                       flag=flag, bases=bases, xval_seen=xval_seen, **kw)
        out.lines.append("endseq")
        out.count += 1 - len(plan)


def stall_cases(out, rng, extra):
    """Pairs with the same addresses and different data under array traffic.

    Traffic pattern 1 walks the lane's banks, pattern 2 is dense and
    pseudo-random, pattern 3 holds the first two banks of D while the first
    beat is written, pattern 4 holds the first two banks of C in the cycle in
    which a forwarded second pass of one beat reads them, and pattern 5 holds
    the banks of the last beat of D through most of the second pass. The
    bench derives each from the group number and the word count.
    """
    group = 1
    plans = [(op, s + 3, 1) for s in (2, 9, 64)
             for op in ("ADD", "MODADD", "HALVE", "SEL", "N0", "CMPLT")]
    plans += [(op, words, 2) for op in sorted(OPS) for words in (1, 4, 7, 12, 19, 67)]
    plans += [(op, words, 3) for op in ("SUBADD", "MODADD", "MODSUB", "MODDBL", "HALVE", "CSUB")
              for words in (1, 2, 3, 4)]
    plans += [(op, words, 4) for op in ("SUBADD", "MODADD", "MODSUB", "MODDBL", "CSUB")
              for words in (1, 2)]
    plans += [(op, words, 5) for op in ("SUBADD", "MODADD", "HALVE", "CSUB")
              for words in (11, 12, 19, 24, 67)]
    plans += [(op, words, 2) for op in sorted(CHAIN_OPS) for words in (1, 4, 7, 12, 19, 67)]
    plans += [(rng.choice(sorted(OPS)), rng.randint(1, 67), 2) for _ in range(extra)]
    plans = [(op, words, pattern, None) for (op, words, pattern) in plans]
    plans += [(op, words, 2, overlap) for op in ("COPY", "ADD", "SUB", "MODADD", "MODSUB", "HALVE")
              for words in (3, 12, 67) for overlap in (("A", 0), ("B", -2))
              if not (overlap[0] == "B" and op in ("COPY", "HALVE"))]
    for op, words, pattern, overlap in plans:
        bases = out.pick_bases(op, words, overlap, max(80, words + 2 + BANKS))
        tag = f"_over{overlap[0].lower()}" if overlap else ""
        for rep in range(2):
            kw = operands(rng, op, words)
            out.case(f"stall{pattern}_{op.lower()}_w{words}{tag}_{rep}", op, words,
                     flag=rep, stall=pattern, group=group, bases=bases, overlap=overlap, **kw)
        group += 1


def chain_cases(out, rng, extra):
    """Doubling chains, one or two side by side, against 2^count a mod C.

    Each chain starts with a step marked first and ends with DBLEND. Moduli
    have a top word of 1, all ones or random bits. A chain with a reset
    point is cut by reset in that step, after a step that left a borrow, and
    the bench then checks that DBLEND sees no borrow and runs the whole chain
    again.
    """
    plans = [(words, count, chains, False)
             for words in (2, 3, 4, 5, 7, 9, 12, 16, 19, 33, 64)
             for count in (1, 2, 3, 7, 64, 86, 200)
             for chains in (1, 2)]
    plans += [(words, 90, 1, True) for words in (16, 19, 64)]
    plans += [(rng.randint(2, 64), rng.randint(1, 200), rng.randint(1, 2), False)
              for _ in range(extra)]
    for index, (words, count, chains, reset) in enumerate(plans):
        bits = WORD * words
        kinds = ["top1", "ones", "rand"]
        regs = []
        for lane in range(chains):
            kind = kinds[(index + lane) % 3]
            if kind == "top1":
                n = (1 << (bits - WORD)) | rng.getrandbits(bits - WORD) | 1
            elif kind == "ones":
                n = (1 << bits) - 1
            else:
                n = random_modulus(rng, bits)
            start = rng.choice([1 << (bits - WORD), 0, n - 1, rng.randrange(n)])
            if reset:
                start = rng.randrange(n)
            if start >= n:
                start = n - 1
            regs.append((n, start))

        # Reset point: a step after which chain 0 holds a borrow
        reset_at = 0
        if reset:
            value, modulus = regs[0][1], regs[0][0]
            for step in range(count):
                value = chain_step(value, modulus)
                if value < 0 and step >= 10:
                    reset_at = step + 1
                    break
            if reset_at == 0:
                raise RuntimeError("no borrow in the chain before its reset point")

        # Windows of R and C for every chain, free of bank conflicts
        span = words + 2
        for _ in range(2000):
            slots = rng.sample(range(1, REGION_END // 80 - 1), 2 * chains)
            bases = [slot * 80 + rng.randrange(BANKS) for slot in slots]
            if max(bases) + span >= REGION_END:
                continue
            ordered = sorted(bases)
            if any(high - low < span + 2 for low, high in zip(ordered, ordered[1:])):
                continue
            if not any(schedule_conflicts("DBLSTEP", words, {
                    "A": bases[2 * lane], "C": bases[2 * lane + 1], "D": bases[2 * lane]})
                    for lane in range(chains)):
                break
        else:
            raise RuntimeError(f"no conflict-free chain windows at {words} words")

        name = f"chain{index}_w{words}_n{count}_c{chains}" + ("_reset" if reset else "")
        fields = " ".join(f"{bases[2 * lane]} {bases[2 * lane + 1]}" for lane in range(chains))
        out.lines.append(f"chain {name} {words} {count} {chains} {reset_at} "
                         f"{expected_cycles('DBLSTEP', words)} {fields}")
        expects = []
        for lane, (n, start) in enumerate(regs):
            r_base, c_base = bases[2 * lane], bases[2 * lane + 1]
            image = {r_base - 1: rng.getrandbits(WORD), r_base + words: rng.getrandbits(WORD)}
            for offset, word in enumerate(to_words(start, words)):
                image[r_base + offset] = word
            for offset, word in enumerate(to_words(n, words)):
                image[c_base + offset] = word
            for addr in sorted(image):
                out.load(addr, [image[addr]])
            value = start
            for _ in range(count):
                value = chain_step(value, n)
            result = value + n if value < 0 else value
            if result != (start << count) % n:
                raise RuntimeError("chain reference disagrees with 2^count a mod C")
            expect = dict(image)
            for offset, word in enumerate(to_words(result, words)):
                expect[r_base + offset] = word
            expects.append(f"expect_d {r_base - 1} {words + 2} " + " ".join(
                f"{expect[addr]:016x}" for addr in range(r_base - 1, r_base + words + 1)))
        out.lines.extend(expects)
        out.lines.append("endchain")
        out.count += 1
    out.borrow = [0, 0]


# -----------------------------------------------------------------------------
# Byte reversal and hashing
# -----------------------------------------------------------------------------
def bswap_cases(out, rng):
    """BSWAP at the program's sizes and others, alone and in place."""
    for words in (1, 2, 3, 4, 5, 7, 8, 12, 19, 67):
        top = 1 << (WORD * words)
        pattern = sum(0x0102030405060708 << (WORD * i) for i in range(words))
        out.case(f"bswap_rand_w{words}", "BSWAP", words, a=rng.getrandbits(WORD * words))
        out.case(f"bswap_pattern_w{words}", "BSWAP", words, a=pattern, flag=1)
        out.case(f"bswap_ones_w{words}", "BSWAP", words, a=top - 1)
        out.case(f"bswap_zero_w{words}", "BSWAP", words, a=0)
        out.case(f"bswap_same_w{words}", "BSWAP", words, a=rng.getrandbits(WORD * words),
                 overlap=("A", 0))


def word_bytes(words):
    return b"".join(word.to_bytes(8, "big") for word in words)


class HashPlan:
    """Operations of one back-to-back sequence with their windows and data."""

    def __init__(self, name):
        self.name = name
        self.steps = []

    def add(self, op, named=None, **fields):
        """A HASH takes the newest named segments, by default all since the last HASH."""
        step = dict(op=op, **fields)
        if op == "HASH":
            queued = []
            for earlier in reversed(self.steps):
                if earlier["op"] == "HASH":
                    break
                if earlier["op"] == "HSEG":
                    queued.insert(0, earlier["words"])
            step["named"] = min(len(queued), 2) if named is None else named
            step["segments"] = queued[len(queued) - step["named"]:]
        self.steps.append(step)


def hash_input(step):
    return 8 * sum(step["segments"]) + step["bytes"]


def hash_stream_reads(step, bases):
    """Addresses of the input words the core reads, in stream order."""
    reads = []
    for words, base in zip(step["segments"], bases["segs"]):
        reads += [base + j for j in range(words)]
    reads += [bases["C"] + j for j in range((step["bytes"] + 7) // 8)]
    return reads


def plan_timing(plan):
    """(op, size) pairs for the cycle formulas, HSEG folded into its HASH."""
    pairs = []
    for step in plan.steps:
        if step["op"] == "HASH":
            pairs.append(("HASH", hash_input(step)))
        elif step["op"] == "HSEG":
            pairs.append(("HSEG", step["words"]))
        else:
            pairs.append((step["op"], step["words"]))
    return pairs


def place_plan(rng, plan):
    """Disjoint windows for every step, with no bank conflict in the formulas."""
    for _ in range(5000):
        taken = []

        def window(span):
            for _ in range(400):
                base = rng.randrange(2, HASH_LOW - span - 2)
                if all(base + span + 2 <= low or base >= high for (low, high) in taken):
                    taken.append((base - 2, base + span + 2))
                    return base
            return None

        placed = []
        ok = True
        for step in plan.steps:
            bases = {}
            if step["op"] == "HSEG":
                bases["A"] = window(step["words"])
            elif step["op"] == "HASH":
                bases["C"] = window(max(1, (step["bytes"] + 7) // 8 + 1))
                bases["D"] = window(8)
            else:
                for reg in "AD":
                    bases[reg] = window(step["words"])
            if any(value is None for value in bases.values()):
                ok = False
                break
            placed.append(bases)
        if not ok:
            continue

        # Segments belong to the HASH that follows them
        pending = []
        for step, bases in zip(plan.steps, placed):
            if step["op"] == "HSEG":
                pending.append(bases["A"])
            elif step["op"] == "HASH":
                bases["segs"] = pending[len(pending) - step["named"]:]
                pending = []

        used = {}
        start = 1
        for (op, size), step, bases in zip(plan_timing(plan), plan.steps, placed):
            if op == "HASH":
                for index, addr in enumerate(hash_stream_reads(step, bases)[:16]):
                    used.setdefault(start + HASH_FIRST_READ + index, []).append(addr)
            elif op != "HSEG":
                accesses(op, size, {"A": bases["A"], "B": bases["A"], "C": bases["A"],
                                    "D": bases["D"]}, start, used)
            start += read_span(op, size)
        if not has_conflict(used):
            return placed
    raise RuntimeError(f"no conflict-free windows for {plan.name}")


def emit_plan(out, rng, plan):
    """Write one plan as a back-to-back sequence with every expected word."""
    placed = place_plan(rng, plan)
    flag = rng.randrange(2)
    out.lines.append(f"seq {plan.name} {len(plan.steps)} {sequence_cycles(plan_timing(plan))}")
    segment_data = []
    for index, (step, bases) in enumerate(zip(plan.steps, placed)):
        if step["op"] == "HASH":
            segment_data = segment_data[len(segment_data) - step["named"]:]
        op = step["op"]
        name = f"{plan.name}_{index}_{op.lower()}"
        if op == "HSEG":
            words = [rng.getrandbits(WORD) for _ in range(step["words"])]
            segment_data.append(words)
            base = bases["A"]
            out.lines.append(f"case {name} {CODES[op]} {step['words']} {base} 0 0 0 0 0 "
                             f"{flag} 0 0")
            image = {base + j: word for j, word in enumerate(words)}
            image[base - 1] = rng.getrandbits(WORD)
            image[base + len(words)] = rng.getrandbits(WORD)
            low, writes = base - 1, 0
        elif op == "HASH":
            count = step["bytes"]
            message = bytes(rng.getrandbits(8) for _ in range(count))
            # Bytes past the end of the message hold nonzero filler
            padded = message + bytes(rng.randrange(1, 256) for _ in range(-count % 8 + 8))
            msg_words = [int.from_bytes(padded[8 * j:8 * j + 8], "big")
                         for j in range(len(padded) // 8)]
            digest = hashlib.sha512(b"".join(word_bytes(seg) for seg in segment_data)
                                    + message).digest()
            segment_data = []
            c_base, d_base = bases["C"], bases["D"]
            named = (bases["segs"] + [0, 0])[:2]
            words = (step["named"] << 2) | (count >> 13)
            out.lines.append(f"case {name} {CODES[op]} {words} {named[0]} {named[1]} {c_base} "
                             f"{d_base} {count & 0x1FFF} 0 {flag} 0 0")
            for j, word in enumerate(msg_words):
                out.load(c_base + j, [word])
            image = {d_base + j: rng.getrandbits(WORD) for j in range(-1, 9)}
            for addr in sorted(image):
                out.load(addr, [image[addr]])
            expect = dict(image)
            for j in range(8):
                expect[d_base + j] = int.from_bytes(digest[8 * j:8 * j + 8], "big")
            span = list(range(d_base - 1, d_base + 9))
            out.lines.append(f"expect_d {d_base - 1} {len(span)} "
                             + " ".join(f"{expect[addr]:016x}" for addr in span))
            out.lines.append(f"expect {flag} -1 0 8")
            out.lines.append("end")
            continue
        else:
            words = step["words"]
            a = rng.getrandbits(WORD * words)
            d, _, _, _ = reference(op, words, a, 0, 0, 0, 0, flag)
            out.lines.append(f"case {name} {CODES[op]} {words} {bases['A']} {bases['A']} "
                             f"{bases['A']} {bases['D']} 0 0 {flag} 0 0")
            for j, word in enumerate(to_words(a, words)):
                out.load(bases["A"] + j, [word])
            image = {bases["D"] + j: rng.getrandbits(WORD) for j in range(-1, words + 1)}
            for addr in sorted(image):
                out.load(addr, [image[addr]])
            for j, word in enumerate(to_words(d, words)):
                image[bases["D"] + j] = word
            low, writes = bases["D"] - 1, words
        if op == "HSEG":
            for addr in sorted(image):
                out.load(addr, [image[addr]])
        span = sorted(image)
        out.lines.append(f"expect_d {low} {len(span)} "
                         + " ".join(f"{image[addr]:016x}" for addr in span))
        out.lines.append(f"expect {flag} -1 0 {writes}")
        out.lines.append("end")
    out.lines.append("endseq")
    out.count += 1


def hash_cases(out, rng, long):
    """Hashes through the lane against hashlib, alone and back to back."""
    shapes = [(), (4,), (8,), (4, 4), (15, 15), (1,), (4, 8)]
    lengths = [0, 1, 7, 8, 9, 15, 16, 17, 31, 32, 33, 63, 64, 79, 80, 100, 111, 112,
               113, 119, 120, 127, 128, 129, 200, 239, 240, 255, 256, 300, 383, 384, 500]
    if long:
        lengths += [rng.randrange(1, 1200) for _ in range(40)]
    index = 0
    for count in lengths:
        for shape in (shapes[index % len(shapes)], shapes[(index + 3) % len(shapes)]):
            plan = HashPlan(f"hash{index}_l{count}_s{len(shape)}")
            for words in shape:
                plan.add("HSEG", words=words)
            plan.add("HASH", bytes=count)
            emit_plan(out, rng, plan)
            index += 1

    # Segments alone, the seed as message, and the longest message
    for shape in ((4,), (8,), (4, 4), (15, 15), (15,)):
        plan = HashPlan(f"hash_segments_{'_'.join(map(str, shape))}")
        for words in shape:
            plan.add("HSEG", words=words)
        plan.add("HASH", bytes=0)
        emit_plan(out, rng, plan)
    plan = HashPlan("hash_seed")
    plan.add("HASH", bytes=32)
    emit_plan(out, rng, plan)
    plan = HashPlan("hash_long")
    plan.add("HSEG", words=4)
    plan.add("HSEG", words=4)
    plan.add("HASH", bytes=HASH_MSG_MAX)
    emit_plan(out, rng, plan)

    # Back to back, with lane operations before and after
    sequences = [
        [("HASH", 10), ("HASH", 130)],
        [("HSEG", 4), ("HASH", 64), ("HSEG", 4), ("HSEG", 4), ("HASH", 256)],
        [("BSWAP", 4), ("HSEG", 4), ("HASH", 0), ("COPY", 8)],
        [("HSEG", 8), ("HASH", 111), ("BSWAP", 8), ("HSEG", 15), ("HASH", 1)],
        [("COPY", 5), ("HASH", 33), ("BSWAP", 67)],
        [("BSWAP", 12), ("BSWAP", 3), ("HSEG", 2), ("HSEG", 3), ("HASH", 7), ("HASH", 0)],
    ]
    for number, steps in enumerate(sequences):
        plan = HashPlan(f"hashseq{number}")
        for op, size in steps:
            if op == "HASH":
                plan.add(op, bytes=size)
            else:
                plan.add(op, words=size)
        emit_plan(out, rng, plan)

    # Segments left queued, as by a job cut between HSEG and HASH, which the
    # next HASH must not take unless it names them
    for number, (queued, named, count) in enumerate(((3, 2, 40), (1, 0, 24), (2, 1, 129),
                                                      (3, 0, 0))):
        plan = HashPlan(f"hashstale{number}")
        for index in range(queued):
            plan.add("HSEG", words=3 + index)
        plan.add("HASH", named=named, bytes=count)
        emit_plan(out, rng, plan)


def reset_hash_case(out):
    """Digest expected after a hash is cut by reset and one runs on cleared memory."""
    digest = hashlib.sha512(bytes(2 * 8 + 20)).digest()
    out.lines.append("reset_hash " + " ".join(
        f"{int.from_bytes(digest[8 * j:8 * j + 8], 'big'):016x}" for j in range(8)))
    out.count += 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--long", action="store_true", help="add random cases")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    out = Writer(rng)
    for s in SIZES:
        cases_for_size(out, rng, s, 40 if args.long else 4)
    small_cases(out, rng)
    spacing_cases(out, rng)
    stall_cases(out, rng, 200 if args.long else 0)
    sequence_cases(out, rng, 200 if args.long else 24)
    chain_cases(out, rng, 60 if args.long else 6)
    x25519_cases(out, rng)
    bswap_cases(out, rng)
    hash_cases(out, rng, args.long)
    reset_hash_case(out)
    plan = HashPlan("hash_after_reset")
    plan.add("HSEG", words=4)
    plan.add("HASH", bytes=77)
    emit_plan(out, rng, plan)
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(out.lines) + "\n")
        handle.write("done\n")
    print(f"{out.count} cases written to {args.out}")


if __name__ == "__main__":
    main()
