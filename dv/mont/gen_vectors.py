#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : Montgomery array test vectors from Python integers
# =============================================================================
"""Writes the command file read by tb_mont.

Expected results follow the row recurrences of the architecture document
(section 3, number representation), computed on Python integers, and each is
cross-checked against the closed form (congruence, bound or exact product).

Lines of the command file:
  P t addr value        preload a word of thread t's partition
  I t op sel words rows count_m1 b_chain a0..a3 b0..b3 d0..d3
                        (sel packs the modulus entry of operation m in bits
                        2m+1:2m; MLOAD loads entry bits 1:0)
  S t                   wait until thread t's array work has drained
  A t addr              wait until the word at addr is written after the last issue
  E t addr value        expected word after the last sync
  G t id                start (id > 0) or end (id = 0) of a measured stream
  L t on                ALU lane requests of thread t on random banks (1) or none (0)
  K t family name pass  start of a named case, judged with its family; pass = 1
                        asks the family for a write that passes a waiting word
                        of another register ("K t - - 0" ends the case)
  C t addr count        at the write that brings the register at addr to count
                        words, words 0 to count - 1 must be written
  W t addr count        wait until the register at addr has count words written
"""

import argparse
import random

from wq_model import pass_placement, placement

WORD = 64
MASK = (1 << WORD) - 1
MEM_WORDS = 4096
BANKS = 32
RECENT_BANKS = 6
ROW_ITEMS_MAX = 240
PRE_CELLS = {0: 1, 1: 6, 2: 0}
OP_MM, OP_MMX, OP_MUL, OP_MLOAD = 0, 1, 2, 3
# Placements of wq_model.py --seed 7 --banks 16 --lane 1.0 --yield-max 4 at
# which the head-of-line writer of release 1.0 went past eight words, and the
# one at which it filled all eight with --yield-max 1 (1156, two operations).
# They keep their start banks, which lie in the lower half of the 32 banks.
WQ_MODEL_SEED = 7
WQ_MODEL_BANKS = 16
WQ_MODEL_LENGTH = 12
WQ_PICKS = (
    (2, (60, 71, 144, 283, 870, 895, 1156, 1225, 1375, 1380, 1462, 1475, 1595, 1677, 1686,
         1901, 1904)),
    (4, (114, 176, 295, 358, 419, 444, 546, 569, 588, 617, 631, 683, 718, 743, 748, 849,
         889, 958, 1054, 1095, 1104, 1121, 1124, 1150, 1189, 1241, 1263, 1375, 1457, 1480,
         1487, 1586, 1674, 1737, 1750, 1779, 1805, 1864, 1914, 1985)),
)
# Placements of wq_model.py --passing --seed 1 at which a writer that takes the
# oldest free word would write a destination of the first train out of order
PASS_MODEL_SEED = 1
PASS_PICKS = (85, 124, 970)
# The train fed while D0 (bank 0) and D1 (bank 16) are written reads B from
# banks 30 and 14 and A from banks 27 and 11, so its reads hold banks 0 and 16
# for two cycles, then banks 1 and 17, one bank further every slot
ROW32_TRAINS = (
    ((5, 9, 0), (21, 25, 16)),
    ((3, 20, 8), (19, 4, 24)),
    ((27, 30, 12), (11, 14, 28)),
    ((22, 2, 6), (6, 18, 22)),
)


# -----------------------------------------------------------------------------
# Reference arithmetic
# -----------------------------------------------------------------------------
def digits(value, count):
    return [(value >> (WORD * i)) & MASK for i in range(count)]


def n0_prime(modulus):
    return (-pow(modulus, -1, 1 << 128)) % (1 << 128)


def scaled_modulus(modulus):
    nhat = n0_prime(modulus) * modulus
    assert nhat & ((1 << 128) - 1) == (1 << 128) - 1
    return nhat


def ref_mm(a, b, nhat, words, rows):
    t = 0
    for a_i in digits(a, rows):
        u = t + a_i * b
        q = u & MASK
        t = (u + q * nhat) >> WORD
    return t


def ref_mmx(a, b, modulus, rows):
    n0 = n0_prime(modulus) & MASK
    t = 0
    for a_i in digits(a, rows):
        u = t + a_i * b
        q = ((u & MASK) * n0) & MASK
        t = (u + q * modulus) >> WORD
    assert t < 2 * modulus
    return t - modulus if t >= modulus else t


def check_mm(a, b, modulus, words, result):
    r_inv = pow(1 << (WORD * (words + 3)), -1, modulus)
    assert result % modulus == (a * b * r_inv) % modulus
    assert result < (1 << (WORD * (words + 2) + 1))


def check_mmx(a, b, modulus, rows, result):
    r_inv = pow(1 << (WORD * rows), -1, modulus)
    assert result == (a * b * r_inv) % modulus


# -----------------------------------------------------------------------------
# Command writer
# -----------------------------------------------------------------------------
class Stream:
    def __init__(self, thread, rng, vrng):
        self.thread = thread
        self.rng = rng
        self.vrng = vrng
        self.lines = []
        self.next_free = 0
        self.floor = 0
        self.used = bytearray(MEM_WORDS)
        self.recent = []
        self.expect = {}
        self.mod_entry = 0

    def reset_space(self):
        self.next_free = self.rng.randrange(BANKS)
        self.floor = self.next_free
        self.used = bytearray(MEM_WORDS)
        self.recent = []

    def taken(self, base, count):
        return base + count > MEM_WORDS or any(self.used[base:base + count])

    def claim(self, base, count):
        self.used[base:base + count] = bytes([1]) * count
        self.recent = ([base % BANKS] + self.recent)[:RECENT_BANKS]

    def alloc(self, count):
        # A register starts in a bank that none of the last few registers
        # starts in, so the operations of a two-lane train read in different
        # banks in every slot, as the assembler requires
        base = self.next_free
        while base % BANKS in self.recent or self.taken(base, count):
            base += 1
            assert base < MEM_WORDS, "partition full"
        self.claim(base, count)
        self.next_free = base + count + self.rng.randrange(1, 6)
        assert self.next_free < MEM_WORDS, "partition full"
        return base

    def alloc_in_bank(self, count, bank):
        """A register that starts in the given bank, whatever came before. It
        takes the lowest free place of that bank, because a gap of up to 31
        words for each register would fill the partition."""
        base = self.floor + (bank - self.floor) % BANKS
        while self.taken(base, count):
            base += BANKS
            assert base < MEM_WORDS, "partition full"
        self.claim(base, count)
        return base

    def load(self, base, value, count):
        for i, word in enumerate(digits(value, count)):
            self.lines.append(f"P {self.thread} {base + i:x} {word:x}")

    def issue(self, op, sel, words, rows, a_bases, b_bases, d_bases, chain=0):
        pad = lambda v: (list(v) + [0, 0, 0, 0])[:4]
        fields = pad(a_bases) + pad(b_bases) + pad(d_bases)
        count_m1 = max(len(a_bases), 1) - 1
        sels = list(sel) if isinstance(sel, (list, tuple)) else [sel] * 4
        sels = (sels + [sels[-1]] * 4)[:4]
        packed = sum(entry << (2 * m) for m, entry in enumerate(sels))
        self.lines.append(
            f"I {self.thread} {op} {packed} {words} {rows} {count_m1} {chain} "
            + " ".join(f"{v:x}" for v in fields))

    def expect_value(self, base, value, count):
        for i, word in enumerate(digits(value, count)):
            self.expect[base + i] = word

    def sync(self):
        self.lines.append(f"S {self.thread}")
        for addr in sorted(self.expect):
            self.lines.append(f"E {self.thread} {addr:x} {self.expect[addr]:x}")
        self.expect = {}

    def mload(self, modulus, scaled):
        """Loads N^ (scaled) or N into the next modulus entry."""
        words_total = (modulus.bit_length() + WORD - 1) // WORD
        sel = self.mod_entry
        self.mod_entry = (self.mod_entry + 1) % 4
        value = scaled_modulus(modulus) if scaled else modulus
        count = words_total + 2 if scaled else words_total
        base = self.alloc(count)
        self.load(base, value, count)
        n0_base = self.alloc(1)
        self.load(n0_base, n0_prime(modulus) & MASK, 1)
        self.issue(OP_MLOAD, sel, count, 0, [base], [n0_base], [0])
        return sel


# -----------------------------------------------------------------------------
# Operands
# -----------------------------------------------------------------------------
def random_modulus(rng, words, kind="random"):
    bits = WORD * words
    if kind == "n0_max" and words < 3:
        kind = "n0_one"
    if kind == "n0_one":
        value = rng.getrandbits(bits) | (1 << (bits - 1))
        return value | MASK
    if kind == "n0_max":
        value = rng.getrandbits(bits) | (1 << (bits - 1))
        return (value >> 128 << 128) | 1
    if kind == "short":
        return rng.getrandbits(bits - 64 + 3) | (1 << (bits - 64 + 2)) | 1
    return rng.getrandbits(bits) | (1 << (bits - 1)) | 1


def mm_operand(rng, modulus, words, corner=None):
    bound = 1 << (WORD * (words + 2) + 16)
    choices = {
        "zero": 0,
        "one": 1,
        "nm1": modulus - 1,
        "xm1": bound - 1,
        "near_x": bound - 1 - rng.getrandbits(64),
    }
    if corner is not None:
        return choices[corner]
    pick = rng.randrange(10)
    if pick == 0:
        return bound - 1 - rng.getrandbits(rng.randrange(1, 200))
    if pick == 1:
        return rng.randrange(modulus)
    return rng.randrange(bound)


def mmx_a(rng, modulus, words, rows, corner=None):
    if rows == words:
        bound = modulus
    else:
        bound = 1 << (WORD * (words + 2) + 16)
    if corner == "zero":
        return 0
    if corner == "one":
        return 1
    if corner in ("nm1", "xm1", "near_x"):
        return bound - 1
    return rng.randrange(bound)


def mmx_b(rng, modulus, corner=None):
    if corner == "zero":
        return 0
    if corner == "one":
        return 1
    if corner in ("nm1", "xm1", "near_x"):
        return modulus - 1
    return rng.randrange(modulus)


# -----------------------------------------------------------------------------
# Groups
# -----------------------------------------------------------------------------
def group_train(st, op, words, count, kind="random", corners=None, sync=True, mod=None,
                rows=None):
    rng, vrng = st.rng, st.vrng
    modulus = mod if mod is not None else random_modulus(vrng, words, kind)
    regs = words + 3
    if op == OP_MUL:
        rows = rows if rows is not None else rng.randrange(1, words + 5)
        a_vals = [vrng.getrandbits(WORD * rows) for _ in range(count)]
        b_vals = [vrng.getrandbits(WORD * words) for _ in range(count)]
        if corners:
            a_vals = [(1 << (WORD * rows)) - 1] * count
            b_vals = [(1 << (WORD * words)) - 1] * count
        a_b, b_b, d_b = [], [], []
        for a_val, b_val in zip(a_vals, b_vals):
            a_b.append(st.alloc(rows))
            b_b.append(st.alloc(words))
            d_b.append(st.alloc(rows + words))
            st.load(a_b[-1], a_val, rows)
            st.load(b_b[-1], b_val, words)
            st.expect_value(d_b[-1], a_val * b_val, rows + words)
        st.issue(OP_MUL, 0, words, rows, a_b, b_b, d_b)
        if sync:
            st.sync()
        return
    scaled = op == OP_MM
    sel = st.mload(modulus, scaled)
    if op == OP_MM:
        rows = words + 3
    elif rows is None:
        rows = rng.choice([words, words + 3])
    a_b, b_b, d_b = [], [], []
    for m in range(count):
        corner_a = corner_b = None
        if corners:
            corner_a, corner_b = corners[m % len(corners)]
        # A squaring reads A and B from one register; for MMX both are below N
        square = rng.randrange(4) == 0 and not corners
        if op == OP_MM:
            a_val = mm_operand(vrng, modulus, words, corner_a)
            b_val = a_val if square else mm_operand(vrng, modulus, words, corner_b)
            result = ref_mm(a_val, b_val, scaled_modulus(modulus), words, rows)
            check_mm(a_val, b_val, modulus, words, result)
        else:
            a_val = mmx_b(vrng, modulus) if square else mmx_a(vrng, modulus, words, rows, corner_a)
            b_val = a_val if square else mmx_b(vrng, modulus, corner_b)
            result = ref_mmx(a_val, b_val, modulus, rows)
            check_mmx(a_val, b_val, modulus, rows, result)
        a_b.append(st.alloc(regs))
        st.load(a_b[-1], a_val, regs)
        if square:
            b_b.append(a_b[-1])
        else:
            b_b.append(st.alloc(regs))
            st.load(b_b[-1], b_val, regs)
        d_b.append(st.alloc(regs))
        st.expect_value(d_b[-1], result, regs)
    st.issue(op, sel, words, rows, a_b, b_b, d_b)
    if sync:
        st.sync()


def group_mixed(st, op, words, count):
    """One train whose operations use different modulus entries."""
    rng, vrng = st.rng, st.vrng
    entries = min(count, 1 + rng.randrange(4))
    moduli = [random_modulus(vrng, words) for _ in range(max(entries, 2))]
    sels = [st.mload(modulus, op == OP_MM) for modulus in moduli]
    regs = words + 3
    rows = words + 3 if op == OP_MM else rng.choice([words, words + 3])
    a_b, b_b, d_b, op_sels = [], [], [], []
    for m in range(count):
        pick = (m + 1) % len(moduli) if m == 0 else rng.randrange(len(moduli))
        modulus = moduli[pick]
        op_sels.append(sels[pick])
        if op == OP_MM:
            a_val = mm_operand(vrng, modulus, words)
            b_val = mm_operand(vrng, modulus, words)
            result = ref_mm(a_val, b_val, scaled_modulus(modulus), words, rows)
            check_mm(a_val, b_val, modulus, words, result)
        else:
            a_val = mmx_a(vrng, modulus, words, rows)
            b_val = mmx_b(vrng, modulus)
            result = ref_mmx(a_val, b_val, modulus, rows)
            check_mmx(a_val, b_val, modulus, rows, result)
        a_b.append(st.alloc(regs))
        b_b.append(st.alloc(regs))
        d_b.append(st.alloc(regs))
        st.load(a_b[-1], a_val, regs)
        st.load(b_b[-1], b_val, regs)
        st.expect_value(d_b[-1], result, regs)
    st.issue(op, op_sels, words, rows, a_b, b_b, d_b)
    st.sync()


def group_chain(st, words, producer_count):
    """A k = 2 or 4 producer feeding k = 1 consumers that read its results."""
    vrng = st.vrng
    modulus = random_modulus(vrng, words)
    nhat = scaled_modulus(modulus)
    regs = words + 3
    rows = words + 3
    sel = st.mload(modulus, True)
    a_b, b_b, d_b, results = [], [], [], []
    for _ in range(producer_count):
        a_val = mm_operand(vrng, modulus, words)
        b_val = mm_operand(vrng, modulus, words)
        a_b.append(st.alloc(regs))
        b_b.append(st.alloc(regs))
        d_b.append(st.alloc(regs))
        st.load(a_b[-1], a_val, regs)
        st.load(b_b[-1], b_val, regs)
        results.append(ref_mm(a_val, b_val, nhat, words, rows))
        st.expect_value(d_b[-1], results[-1], regs)
    st.issue(OP_MM, sel, words, rows, a_b, b_b, d_b)
    st.sync()
    for m in range(producer_count):
        other = results[(m + 1) % producer_count]
        value = ref_mm(results[m], other, nhat, words, rows)
        check_mm(results[m], other, modulus, words, value)
        dest = st.alloc(regs)
        st.issue(OP_MM, sel, words, rows, [d_b[m]], [d_b[(m + 1) % producer_count]], [dest])
        st.expect_value(dest, value, regs)
    st.sync()


def group_stream(st, words, count, ident):
    """Independent MMs back to back, for the completion period."""
    vrng = st.vrng
    modulus = random_modulus(vrng, words)
    nhat = scaled_modulus(modulus)
    regs = words + 3
    rows = words + 3
    sel = st.mload(modulus, True)
    st.sync()
    st.lines.append(f"G {st.thread} {ident}")
    for _ in range(count):
        a_val = mm_operand(vrng, modulus, words)
        b_val = mm_operand(vrng, modulus, words)
        a_base, b_base, d_base = st.alloc(regs), st.alloc(regs), st.alloc(regs)
        st.load(a_base, a_val, regs)
        st.load(b_base, b_val, regs)
        st.issue(OP_MM, sel, words, rows, [a_base], [b_base], [d_base])
        st.expect_value(d_base, ref_mm(a_val, b_val, nhat, words, rows), regs)
    st.sync()
    st.lines.append(f"G {st.thread} 0")


def group_dependent(st, words, count, ident):
    """Squaring chain, each MM issued once the previous result is written."""
    vrng = st.vrng
    modulus = random_modulus(vrng, words)
    nhat = scaled_modulus(modulus)
    regs = words + 3
    rows = words + 3
    sel = st.mload(modulus, True)
    value = mm_operand(vrng, modulus, words)
    regs_pair = [st.alloc(regs), st.alloc(regs)]
    st.load(regs_pair[0], value, regs)
    st.sync()
    st.lines.append(f"G {st.thread} {ident}")
    for i in range(count):
        src, dst = regs_pair[i % 2], regs_pair[(i + 1) % 2]
        value = ref_mm(value, value, nhat, words, rows)
        st.issue(OP_MM, sel, words, rows, [src], [src], [dst])
        st.expect_value(dst, value, regs)
        st.sync()
    st.lines.append(f"G {st.thread} 0")


def max_count(op, words):
    """Largest train whose row fits the link queues of the PEs."""
    return min(4, ROW_ITEMS_MAX // (PRE_CELLS[op] + words + 4))


def group_early(st, words, count, ops, ident):
    """Squaring chains of one or two operations; each train is issued once word
    1 of its source is written, as the sequencer's scoreboard allows."""
    vrng = st.vrng
    modulus = random_modulus(vrng, words)
    nhat = scaled_modulus(modulus)
    regs = words + 3
    rows = words + 3
    sel = st.mload(modulus, True)
    values = [mm_operand(vrng, modulus, words) for _ in range(ops)]
    pairs = [[st.alloc(regs), st.alloc(regs)] for _ in range(ops)]
    # Both registers of a pair hold valid inputs, because the issue-time bound
    # check of the testbench sees the destination before it is written
    for m in range(ops):
        st.load(pairs[m][0], values[m], regs)
        st.load(pairs[m][1], values[m], regs)
    st.sync()
    st.lines.append(f"G {st.thread} {ident}")
    for i in range(count):
        src = [pairs[m][i % 2] for m in range(ops)]
        dst = [pairs[m][(i + 1) % 2] for m in range(ops)]
        if i > 0:
            st.lines.append(f"A {st.thread} {src[0] + 1:x}")
        st.issue(OP_MM, sel, words, rows, src, src, dst)
        for m in range(ops):
            values[m] = ref_mm(values[m], values[m], nhat, words, rows)
    for m in range(ops):
        st.expect_value(pairs[m][count % 2], values[m], regs)
    st.sync()
    st.lines.append(f"G {st.thread} 0")


def group_bchain(st, words, count, length, mixed=False, late=(), fresh=True, ident=0,
                 mload_at=0, multiply=None):
    """An MM train followed by chained trains that square or multiply its
    results. Each chained train takes B from the train before it, and A as
    well for a squaring. Trains listed in late are issued once word 1 of their
    source is written ("A") or after the thread has drained ("S"), so they
    miss the link and read the memory. An MLOAD of an unused entry goes ahead
    of chained train mload_at. Operations picked by multiply take A from a
    register of their own instead: "random" picks each with odds of one in
    three, and a set of train numbers picks every operation of those trains."""
    rng, vrng = st.rng, st.vrng
    regs = words + 3
    rows = words + 3
    entries = 1 + (rng.randrange(min(count, 4)) if mixed else 0)
    if mixed and count > 1:
        entries = max(entries, 2)
    moduli = [random_modulus(vrng, words) for _ in range(entries)]
    sels = [st.mload(modulus, True) for modulus in moduli]
    picks = [m % entries for m in range(count)]
    if mixed:
        rng.shuffle(picks)
    nhats = [scaled_modulus(moduli[k]) for k in picks]
    values = []
    a_b, b_b = [], []
    for m in range(count):
        corner = "near_x" if rng.randrange(3) == 0 else None
        a_val = mm_operand(vrng, moduli[picks[m]], words, corner)
        b_val = mm_operand(vrng, moduli[picks[m]], words)
        a_b.append(st.alloc(regs))
        b_b.append(st.alloc(regs))
        st.load(a_b[-1], a_val, regs)
        st.load(b_b[-1], b_val, regs)
        values.append(ref_mm(a_val, b_val, nhats[m], words, rows))
    if fresh:
        dests = [[st.alloc(regs) for _ in range(count)] for _ in range(length + 1)]
    else:
        pair = [[st.alloc(regs) for _ in range(count)] for _ in range(2)]
        dests = [pair[i % 2] for i in range(length + 1)]
    st.sync()
    if ident:
        st.lines.append(f"G {st.thread} {ident}")
    op_sels = [sels[k] for k in picks]
    st.issue(OP_MM, op_sels, words, rows, a_b, b_b, dests[0])
    for m in range(count):
        st.expect_value(dests[0][m], values[m], regs)
    for i in range(1, length + 1):
        src = dests[i - 1]
        if i == mload_at and entries < 4:
            st.mload(random_modulus(vrng, words), True)
        if i in late:
            if late[i] == "S":
                st.lines.append(f"S {st.thread}")
            else:
                st.lines.append(f"A {st.thread} {src[0] + 1:x}")
        a_src = list(src)
        for m in range(count):
            factor = values[m]
            if multiply == "random":
                pick_multiply = rng.randrange(3) == 0
            else:
                pick_multiply = multiply is not None and i in multiply
            if pick_multiply:
                factor = mm_operand(vrng, moduli[picks[m]], words,
                                    "near_x" if rng.randrange(3) == 0 else None)
                a_src[m] = st.alloc(regs)
                st.load(a_src[m], factor, regs)
            result = ref_mm(factor, values[m], nhats[m], words, rows)
            check_mm(factor, values[m], moduli[picks[m]], words, result)
            values[m] = result
        st.issue(OP_MM, op_sels, words, rows, a_src, src, dests[i], chain=1)
        for m in range(count):
            st.expect_value(dests[i][m], values[m], regs)
    st.sync()
    if ident:
        st.lines.append(f"G {st.thread} 0")


def group_mul_consumer(st, words, rows):
    """A MUL whose result is squared by an MM issued once word 1 of the product
    is written. The MM reads the rows + words product words at one per slot."""
    rng, vrng = st.rng, st.vrng
    size = rows + words - 3
    modulus = random_modulus(vrng, size)
    nhat = scaled_modulus(modulus)
    sel = st.mload(modulus, True)
    a_val = vrng.getrandbits(WORD * (rows - 1) + 15)
    b_val = vrng.getrandbits(WORD * words)
    if rng.randrange(2):
        a_val |= (1 << (WORD * (rows - 1) + 14)) | 1
    product = a_val * b_val
    a_base, b_base = st.alloc(rows), st.alloc(words)
    product_base, dest = st.alloc(rows + words), st.alloc(size + 3)
    st.load(a_base, a_val, rows)
    st.load(b_base, b_val, words)
    # The bound check at issue reads the product register before it is written
    st.load(product_base, 0, rows + words)
    st.issue(OP_MUL, 0, words, rows, [a_base], [b_base], [product_base])
    st.lines.append(f"A {st.thread} {product_base + 1:x}")
    value = ref_mm(product, product, nhat, size, size + 3)
    check_mm(product, product, modulus, size, value)
    st.issue(OP_MM, sel, size, size + 3, [product_base], [product_base], [dest])
    st.expect_value(product_base, product, rows + words)
    st.expect_value(dest, value, size + 3)
    st.sync()


def group_early_reader(st, op, words, count):
    """A train of MM, MMX (s or s + 3 rows) or MUL whose last result is read by
    an MM issued once word 1 of that result is written. The destination holds
    other values beforehand, so a word read before it is written shows."""
    rng, vrng = st.rng, st.vrng
    regs = words + 3
    modulus = random_modulus(vrng, words)
    nhat = scaled_modulus(modulus)
    if op == OP_MUL:
        rows = words + 3
        a_vals = [vrng.getrandbits(WORD * (rows - 1) + 15) for _ in range(count)]
        b_vals = [vrng.getrandbits(WORD * words) for _ in range(count)]
        results = [a * b for a, b in zip(a_vals, b_vals)]
        size = 2 * words
        width = rows + words
    else:
        sel = st.mload(modulus, op == OP_MM)
        # the reader is an MM, which takes the scaled modulus
        reader_sel = sel if op == OP_MM else st.mload(modulus, True)
        rows = words + 3 if op == OP_MM else rng.choice([words, words + 3])
        if op == OP_MM:
            a_vals = [mm_operand(vrng, modulus, words) for _ in range(count)]
            b_vals = [mm_operand(vrng, modulus, words) for _ in range(count)]
            results = [ref_mm(a, b, nhat, words, rows) for a, b in zip(a_vals, b_vals)]
        else:
            a_vals = [mmx_a(vrng, modulus, words, rows) for _ in range(count)]
            b_vals = [mmx_b(vrng, modulus) for _ in range(count)]
            results = [ref_mmx(a, b, modulus, rows) for a, b in zip(a_vals, b_vals)]
        size = words
        width = regs
    a_b = [st.alloc(width) for _ in range(count)]
    b_b = [st.alloc(width) for _ in range(count)]
    d_b = [st.alloc(width) for _ in range(count)]
    for m in range(count):
        st.load(a_b[m], a_vals[m], width)
        st.load(b_b[m], b_vals[m], width)
        # stale contents below X, so the issue-time check of the reader passes
        st.load(d_b[m], vrng.getrandbits(WORD * (width - 1)), width)
        st.expect_value(d_b[m], results[m], width)
    if op == OP_MUL:
        st.issue(OP_MUL, 0, words, rows, a_b, b_b, d_b)
        modulus = random_modulus(vrng, size)
        nhat = scaled_modulus(modulus)
        reader_sel = st.mload(modulus, True)
        operand = results[-1]
    else:
        st.issue(op, sel, words, rows, a_b, b_b, d_b)
        operand = results[-1]
    reader = st.alloc(size + 3)
    st.lines.append(f"A {st.thread} {d_b[-1] + 1:x}")
    value = ref_mm(operand, operand, nhat, size, size + 3)
    check_mm(operand, operand, modulus, size, value)
    st.issue(OP_MM, reader_sel, size, size + 3, [d_b[-1]], [d_b[-1]], [reader])
    st.expect_value(reader, value, size + 3)
    st.sync()


def group_latency(st, words, count, ident):
    """Single MMs issued on an idle thread, for the latency of one product."""
    vrng = st.vrng
    modulus = random_modulus(vrng, words)
    nhat = scaled_modulus(modulus)
    regs = words + 3
    sel = st.mload(modulus, True)
    st.sync()
    st.lines.append(f"G {st.thread} {ident}")
    for _ in range(count):
        a_val = mm_operand(vrng, modulus, words)
        b_val = mm_operand(vrng, modulus, words)
        a_base, b_base, d_base = st.alloc(regs), st.alloc(regs), st.alloc(regs)
        st.load(a_base, a_val, regs)
        st.load(b_base, b_val, regs)
        st.issue(OP_MM, sel, words, regs, [a_base], [b_base], [d_base])
        st.expect_value(d_base, ref_mm(a_val, b_val, nhat, words, regs), regs)
        st.sync()
    st.lines.append(f"G {st.thread} 0")


def group_lanes(st, words):
    """Two-lane trains of two to four operations, with one-lane trains and
    modulus loads between them and no sync, so that trains follow each other
    on the feeder. MMX at s = 5 takes s + 3 rows, eight like MM."""
    rng = st.rng
    for count in (2, 3, 4):
        for op in (OP_MM, OP_MMX):
            rows = words + 3 if words == 5 or rng.randrange(2) else words
            group_train(st, op, words, count, sync=False, rows=rows)
            if rng.randrange(2):
                group_train(st, OP_MUL, words, 1, sync=False)
            else:
                group_train(st, rng.choice([OP_MM, OP_MMX]), words, 1, sync=False)
    st.sync()


def group_lane_mix(st):
    """A two-lane MMX, a two-lane MM and a one-row MUL back to back at s = 4,
    which brings the result words of both lanes next to those of one row."""
    for count in (2, 4):
        group_train(st, OP_MMX, 4, count, sync=False, rows=7)
        group_train(st, OP_MM, 4, count, sync=False)
        group_train(st, OP_MUL, 4, 1, sync=False, rows=1)
        group_train(st, OP_MM, 4, count, sync=False)
    st.sync()


def group_lane_clash(st, words, count):
    """Trains whose lanes would read one bank. The first has the B registers
    of operations 2k and 2k + 1 in one start bank and runs on one lane. The
    second runs on two lanes, and the chained train after it multiplies by A
    registers in one start bank, so it reads the result through the memory."""
    rng, vrng = st.rng, st.vrng
    modulus = random_modulus(vrng, words)
    nhat = scaled_modulus(modulus)
    regs = words + 3
    rows = words + 3
    sel = st.mload(modulus, True)
    bank = rng.randrange(BANKS)
    for clash in (True, False):
        a_b, b_b, d_b, values = [], [], [], []
        for m in range(count):
            a_val = mm_operand(vrng, modulus, words)
            b_val = mm_operand(vrng, modulus, words)
            a_b.append(st.alloc(regs))
            b_b.append(st.alloc_in_bank(regs, bank) if clash else st.alloc(regs))
            d_b.append(st.alloc(regs))
            st.load(a_b[-1], a_val, regs)
            st.load(b_b[-1], b_val, regs)
            values.append(ref_mm(a_val, b_val, nhat, words, rows))
            st.expect_value(d_b[-1], values[-1], regs)
        st.issue(OP_MM, sel, words, rows, a_b, b_b, d_b)
    a_src, dests = [], []
    for m in range(count):
        factor = mm_operand(vrng, modulus, words)
        a_src.append(st.alloc_in_bank(regs, (bank + 5) % BANKS))
        dests.append(st.alloc(regs))
        st.load(a_src[-1], factor, regs)
        result = ref_mm(factor, values[m], nhat, words, rows)
        check_mm(factor, values[m], modulus, words, result)
        st.expect_value(dests[-1], result, regs)
    st.issue(OP_MM, sel, words, rows, a_src, d_b, dests, chain=1)
    st.sync()


def group_lane_stream(st, words, count, length, ident):
    """Independent two-lane MM trains back to back, for the feeder rate."""
    vrng = st.vrng
    modulus = random_modulus(vrng, words)
    nhat = scaled_modulus(modulus)
    regs = words + 3
    sel = st.mload(modulus, True)
    st.sync()
    st.lines.append(f"G {st.thread} {ident}")
    for _ in range(length):
        a_b, b_b, d_b = [], [], []
        for _ in range(count):
            a_val = mm_operand(vrng, modulus, words)
            b_val = mm_operand(vrng, modulus, words)
            a_b.append(st.alloc(regs))
            b_b.append(st.alloc(regs))
            d_b.append(st.alloc(regs))
            st.load(a_b[-1], a_val, regs)
            st.load(b_b[-1], b_val, regs)
            st.expect_value(d_b[-1], ref_mm(a_val, b_val, nhat, words, regs), regs)
        st.issue(OP_MM, sel, words, regs, a_b, b_b, d_b)
    st.sync()
    st.lines.append(f"G {st.thread} 0")


def wq_placements(seed, count, length, picks, banks):
    """Start banks of the placements that wq_model.py draws with this seed."""
    rng = random.Random(seed)
    chosen = []
    for index in range(max(picks) + 1):
        trains = placement(rng, count, length, banks)
        rng.randrange(1 << 30)
        if index in picks:
            chosen.append(trains)
    return chosen


def two_lane_train(st, modulus, sel, banks, stale=False):
    """Issues one two-lane MM train at s = 4 on the given (A, B, D) start
    banks and returns its destinations and results. Stale destinations hold
    values below X beforehand, so a word read before it is written shows."""
    vrng = st.vrng
    words, regs = 4, 7
    nhat = scaled_modulus(modulus)
    a_b, b_b, d_b, results = [], [], [], []
    for a_bank, b_bank, d_bank in banks:
        a_val = mm_operand(vrng, modulus, words)
        b_val = mm_operand(vrng, modulus, words)
        a_b.append(st.alloc_in_bank(regs, a_bank))
        b_b.append(st.alloc_in_bank(regs, b_bank))
        d_b.append(st.alloc_in_bank(regs, d_bank))
        st.load(a_b[-1], a_val, regs)
        st.load(b_b[-1], b_val, regs)
        if stale:
            st.load(d_b[-1], vrng.getrandbits(WORD * (regs - 1)), regs)
        results.append(ref_mm(a_val, b_val, nhat, words, regs))
        st.expect_value(d_b[-1], results[-1], regs)
    st.issue(OP_MM, sel, words, regs, a_b, b_b, d_b)
    return d_b, results


def group_register_pass(st, family, name, trains, need_pass):
    """Two-lane MM trains at s = 4 back to back on the given start banks. The
    result words of the first train meet the row 0 reads of the third and
    fourth, so the words of one destination wait for their banks while those
    of the other may pass them. Every count of each first-train destination is
    checked at the write that reaches it, as an ALU operation released by that
    count would read it, and each destination is squared by an MM issued once
    its count reaches two."""
    words, regs = 4, 7
    modulus = random_modulus(st.vrng, words)
    nhat = scaled_modulus(modulus)
    sel = st.mload(modulus, True)
    st.sync()
    st.lines.append(f"K {st.thread} {family} {name} {int(need_pass)}")
    dests, results = two_lane_train(st, modulus, sel, trains[0], stale=True)
    for dest in dests:
        for count in range(1, regs + 1):
            st.lines.append(f"C {st.thread} {dest:x} {count}")
    for banks in trains[1:]:
        two_lane_train(st, modulus, sel, banks)

    # Consumers released on the count of each destination
    for dest, value in zip(dests, results):
        st.lines.append(f"W {st.thread} {dest:x} 2")
        square = ref_mm(value, value, nhat, words, regs)
        check_mm(value, value, modulus, words, square)
        target = st.alloc(regs)
        st.issue(OP_MM, sel, words, regs, [dest], [dest], [target])
        st.expect_value(target, square, regs)
    st.sync()
    st.lines.append(f"K {st.thread} - - 0")


def group_wq_stream(st, family, name, trains):
    """Two-lane MM trains at s = 4 back to back on the given start banks, with
    a busy ALU lane, as the writer's cycle model placed them."""
    modulus = random_modulus(st.vrng, 4)
    sel = st.mload(modulus, True)
    st.sync()
    st.lines.append(f"K {st.thread} {family} {name} 0")
    st.lines.append(f"L {st.thread} 1")
    for banks in trains:
        two_lane_train(st, modulus, sel, banks)
    st.sync()
    st.lines.append(f"L {st.thread} 0")
    st.lines.append(f"K {st.thread} - - 0")


def pass_placements(seed, picks):
    """Start banks of the placements that wq_model.py --passing draws."""
    rng = random.Random(seed)
    drawn = [pass_placement(rng, BANKS) for _ in range(max(picks) + 1)]
    return [drawn[index] for index in picks]


# -----------------------------------------------------------------------------
# Test plan
# -----------------------------------------------------------------------------
def build(seed, values, long_run):
    rng = random.Random(seed)
    streams = [Stream(t, random.Random(seed * 2 + 1 + t), random.Random(values * 2 + 1 + t))
               for t in range(2)]
    sizes = [2, 3, 4, 9, 16, 17, 32, 33, 64]
    corner_pairs = [("zero", None), ("one", "one"), ("nm1", "nm1"), ("xm1", "xm1"),
                    ("near_x", "nm1"), (None, "zero")]
    for index, words in enumerate(sizes):
        for st in streams:
            st.reset_space()
        for thread, st in enumerate(streams):
            ops = [OP_MM, OP_MMX, OP_MUL]
            rng.shuffle(ops)
            for op in ops:
                counts = [1, 2, 3, 4] if op != OP_MUL else [1]
                if not long_run and words >= 32:
                    counts = [1, 2] if op != OP_MUL else [1]
                # a row of a train may hold at most 240 items
                counts = [k for k in counts if k * (PRE_CELLS[op] + words + 4) <= ROW_ITEMS_MAX]
                for count in counts:
                    if st.next_free + count * 3 * (words + 8) + 200 > MEM_WORDS:
                        st.reset_space()
                    group_train(st, op, words, count)
            st.reset_space()
            kinds = ["n0_one", "n0_max"]
            for kind in kinds:
                group_train(st, OP_MM, words, 1, kind=kind)
                group_train(st, OP_MMX, words, 1, kind=kind)
            st.reset_space()
            group_train(st, OP_MM, words, max_count(OP_MM, words),
                        corners=corner_pairs[:4] if thread == 0 else corner_pairs[2:])
            group_train(st, OP_MMX, words, 2, corners=corner_pairs[:2])
            group_train(st, OP_MUL, words, 1, corners=True)
            st.reset_space()
            for op in (OP_MM, OP_MMX):
                group_mixed(st, op, words, max(2, max_count(op, words) if words <= 17 else 2))
            st.reset_space()
            # back-to-back trains without a sync between them
            for _ in range(3 if words < 32 else 2):
                op = rng.choice([OP_MM, OP_MMX, OP_MUL])
                count = 1 if op == OP_MUL else rng.randrange(1, 3)
                if st.next_free + count * 3 * (words + 8) + 200 > MEM_WORDS:
                    break
                group_train(st, op, words, count, sync=False)
            st.sync()
            if words <= 17 or long_run:
                st.reset_space()
                group_chain(st, words, 2)
                st.reset_space()
                group_chain(st, words, max_count(OP_MM, words))
    # Chained trains at every train length, mixed with independent trains and
    # modulus loads, some issued too late for the link
    for words in (3, 4, 5, 14, 16, 17, 19, 32, 35, 64):
        for st in streams:
            st.reset_space()
            counts = [k for k in (1, 2, 3, 4) if k * (PRE_CELLS[OP_MM] + words + 4) <= ROW_ITEMS_MAX]
            if not long_run and words >= 32:
                counts = counts[:1] + counts[-1:]
            for count in counts:
                fresh = st.next_free + (count * 2 + count * 4) * (words + 8) + 200 < MEM_WORDS
                if not fresh:
                    st.reset_space()
                group_bchain(st, words, count, 3, mixed=rng.randrange(2) == 1, fresh=fresh,
                             mload_at=2 if count == counts[0] else 0)
                if st.next_free + count * 3 * (words + 8) + 200 > MEM_WORDS:
                    st.reset_space()
                group_train(st, OP_MM, words, count, sync=False)
                st.sync()
            st.reset_space()
            late = {2: "A"} if words < 32 else {1: "S"}
            group_bchain(st, words, counts[-1], 3, mixed=True, late=late, fresh=False)
    for st in streams:
        st.reset_space()
        group_stream(st, 32, 8 if long_run else 5, 1)
        st.reset_space()
        group_dependent(st, 32, 4 if long_run else 3, 2)
        st.reset_space()
        group_early(st, 32, 6 if long_run else 4, 1, 3)
        st.reset_space()
        group_early(st, 16, 6 if long_run else 4, 2, 8)
        st.reset_space()
        group_bchain(st, 16, 2, 8 if long_run else 6, fresh=False, ident=4)
        st.reset_space()
        group_bchain(st, 16, 2, 8 if long_run else 6, mixed=True, fresh=False, ident=6)
        st.reset_space()
        group_bchain(st, 32, 1, 6 if long_run else 4, fresh=False, ident=7)
        st.reset_space()
        group_latency(st, 4, 3, 5)
        st.reset_space()
        group_lane_stream(st, 4, 2, 12, 10)
        st.reset_space()
        group_lane_stream(st, 4, 4, 8, 11)
        for words in (2, 3, 4, 5):
            st.reset_space()
            group_lanes(st, words)
        st.reset_space()
        group_lane_mix(st)
        for count in (2, 4):
            st.reset_space()
            group_lane_clash(st, 4, count)
        # Placements that overflow the head-of-line writer in the cycle model
        for count, picks in WQ_PICKS:
            chosen = wq_placements(WQ_MODEL_SEED, count, WQ_MODEL_LENGTH, picks, WQ_MODEL_BANKS)
            for index, trains in zip(picks, chosen):
                st.reset_space()
                family = f"wq{WQ_MODEL_BANKS}_seed{WQ_MODEL_SEED}"
                group_wq_stream(st, family, f"{family}_k{count}_{index}", trains)
        # Words of one register held by a later train's reads while those of
        # another register pass them
        st.reset_space()
        group_register_pass(st, "row32_banks", "row32_banks", ROW32_TRAINS, False)
        for index, trains in zip(PASS_PICKS, pass_placements(PASS_MODEL_SEED, PASS_PICKS)):
            st.reset_space()
            family = f"pass_seed{PASS_MODEL_SEED}"
            group_register_pass(st, family, f"{family}_{index}", trains, True)
        st.reset_space()
        for words, rows in ((4, 8), (9, 12), (16, 20)):
            group_mul_consumer(st, words, rows)
        for words in (3, 17):
            for op, count in ((OP_MM, 2), (OP_MM, 4), (OP_MMX, 1), (OP_MMX, 2), (OP_MUL, 1)):
                st.reset_space()
                group_early_reader(st, op, words, count)
    # Chained trains whose operations take only B from the link, among
    # squarings, at every train length, on one or more modulus entries and
    # through the memory
    for st in streams:
        for words in (2, 3, 16, 17):
            counts = [k for k in (1, 2, 3, 4) if k * (PRE_CELLS[OP_MM] + words + 4) <= ROW_ITEMS_MAX]
            for count in counts:
                for mixed in (False, True):
                    st.reset_space()
                    group_bchain(st, words, count, 5, mixed=mixed and count > 1, fresh=False,
                                 multiply="random")
            st.reset_space()
            late = {2: "A"} if words < 16 else {3: "S"}
            group_bchain(st, words, counts[-1], 4, mixed=True, late=late, fresh=False,
                         multiply={2, 3})
        # two-operation window on two entries at the smallest size, as in
        # RSA_CRT at L = 16 bytes
        st.reset_space()
        group_bchain(st, 2, 2, 12, mixed=True, fresh=False, multiply={6, 12})
        st.reset_space()
        group_bchain(st, 16, 2, 18 if long_run else 12, mixed=True, fresh=False, ident=9,
                     multiply={6, 12, 18})
    return streams


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--values", type=int, default=1,
                        help="seed of the operand values; shapes and addresses follow --seed")
    parser.add_argument("--long", type=int, default=0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    streams = build(args.seed, args.values, args.long != 0)
    with open(args.out, "w") as handle:
        handle.write(f"# generated by dv/mont/gen_vectors.py --seed {args.seed} "
                     f"--values {args.values} --long {args.long}\n")
        for st in streams:
            for line in st.lines:
                handle.write(line + "\n")


if __name__ == "__main__":
    main()
