#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : job pairs and expected results for the sequencer bench
# =============================================================================
"""Write sequencer bench jobs with results from Python integers.

Every job comes as a pair, one for each sequencer copy, with equal public
inputs (opcode, lengths and every non-secret operand), so the bench can also
require both copies to end on the same cycle.
"""

import argparse
import random

OP = {"MODEXP": 0x01, "DH": 0x02, "MODMUL": 0x04, "MODADD": 0x05,
      "MODSUB": 0x06, "MODRED": 0x07, "MODINV": 0x08, "TRAINS": 0x20,
      "PAIRS": 0x21, "COUNTS": 0x22}
ST_OK, ST_EVEN, ST_RANGE, ST_UNSUPPORTED = 0x00, 0x01, 0x02, 0x08
MAX_BYTES = 512


def words_of(value, count):
    return [(value >> (64 * i)) & ((1 << 64) - 1) for i in range(count)]


SMALL_PRIMES = [p for p in range(2, 4000)
                if all(p % q for q in range(2, int(p ** 0.5) + 1))]


def is_probable_prime(n, rng):
    if n < 4:
        return n in (2, 3)
    for small in SMALL_PRIMES:
        if n % small == 0:
            return n == small
    d, r = n - 1, 0
    while d % 2 == 0:
        d //= 2
        r += 1
    for _ in range(24):
        a = rng.randrange(2, n - 2)
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(r - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def random_modulus(rng, n_bytes, prime=False, even=False, short=0):
    """An odd modulus of n_bytes, or with short leading zero bytes."""
    while True:
        bits = 8 * (n_bytes - short) - rng.randrange(0, 8)
        value = rng.getrandbits(bits) | (1 << (bits - 1)) | 1
        if even:
            return value & ~1
        if not prime or is_probable_prime(value, rng):
            return value


class Job:
    def __init__(self, op, n_bytes, e_bytes):
        self.op = op
        self.n_bytes = n_bytes
        self.e_bytes = e_bytes
        self.operands = []
        self.rand = []
        self.status = ST_OK
        self.result = None
        self.abort = 0
        self.slot = []

    def operand(self, kind, value, length):
        count = max(1, (length + 7) // 8)
        assert value < (1 << (8 * length))
        self.operands.append((kind, words_of(value, count)))

    def lines(self, copy):
        out = [f"job {copy} {self.op:x} {self.n_bytes:x} {self.e_bytes:x} "
               f"{self.status:x} {len(self.operands):x} {len(self.rand):x} "
               f"{self.abort:x}"]
        for kind, words in self.operands:
            out.append(f"op {kind} {len(words):x} "
                       + " ".join(f"{w:x}" for w in words))
        out.append("rand " + " ".join(f"{w:x}" for w in self.rand)
                   if self.rand else "rand")
        if self.slot:
            out.append(f"slot {len(self.slot):x} "
                       + " ".join(f"{w:x}" for w in self.slot))
        result = self.result or []
        out.append(f"res {len(result):x} " + " ".join(f"{w:x}" for w in result))
        return out


def finish(job, *values):
    count = max(2, (job.n_bytes + 7) // 8)
    job.result = [word for value in values for word in words_of(value, count)]


# -----------------------------------------------------------------------------
# Job builders (copy 0 and copy 1 share the public values)
# -----------------------------------------------------------------------------
def modexp_pair(rng, n_bytes, e_bytes, base=None, exponent=None,
                modulus=None, even=False, short=0):
    n = modulus or random_modulus(rng, n_bytes, even=even, short=short)
    jobs = []
    for copy in range(2):
        job = Job(OP["MODEXP"], n_bytes, e_bytes)
        b = base if base is not None and copy == 0 else rng.randrange(0, n)
        if callable(b):
            b = b(n)
        e = exponent if exponent is not None and copy == 0 else \
            rng.getrandbits(8 * e_bytes)
        job.operand("N", b, n_bytes)
        job.operand("E", e, e_bytes)
        job.operand("N", n, n_bytes)
        if even:
            job.status = ST_EVEN
        elif b >= n:
            job.status = ST_RANGE
        else:
            finish(job, pow(b, e, n))
        jobs.append(job)
    if jobs[0].status != jobs[1].status:
        jobs[1] = jobs[0]
    return jobs


def dh_pair(rng, n_bytes, e_bytes, base=None, exponents=(None, None),
            prime=None, short=0):
    p = prime or random_modulus(rng, n_bytes, prime=True, short=short)
    b = base(p) if callable(base) else (rng.randrange(2, p - 1)
                                        if base is None else base)
    jobs = []
    for copy in range(2):
        job = Job(OP["DH"], n_bytes, e_bytes)
        x = exponents[copy]
        if x is None:
            x = rng.getrandbits(8 * e_bytes)
        job.operand("N", b, n_bytes)
        job.operand("E", x, e_bytes)
        job.operand("N", p, n_bytes)
        job.rand = [rng.getrandbits(64), rng.getrandbits(64)]
        if b >= p:
            job.status = ST_RANGE
        else:
            finish(job, pow(b, x, p))
        jobs.append(job)
    return jobs


def full_prime(rng, n_bytes):
    """A prime whose top bit is the top bit of its n_bytes."""
    while True:
        value = rng.getrandbits(8 * n_bytes) | (1 << (8 * n_bytes - 1)) | 1
        if is_probable_prime(value, rng):
            return value


def blind_max_pair(rng, n_bytes, e_bytes):
    """DH with both blinding factors 2^64 - 1, the first exponent all ones."""
    pair = dh_pair(rng, n_bytes, e_bytes, prime=full_prime(rng, n_bytes),
                   exponents=((1 << (8 * e_bytes)) - 1, None))
    for job in pair:
        job.rand = [(1 << 64) - 1, (1 << 64) - 1]
    return pair


def binary_pair(rng, name, n_bytes, a=None, b=None, even=False, short=0):
    n = random_modulus(rng, n_bytes, even=even, short=short)
    jobs = []
    for copy in range(2):
        job = Job(OP[name], n_bytes, n_bytes)
        x = a(n) if callable(a) and copy == 0 else rng.randrange(0, n)
        y = b(n) if callable(b) and copy == 0 else rng.randrange(0, n)
        job.operand("N", x, n_bytes)
        job.operand("N", y, n_bytes)
        job.operand("N", n, n_bytes)
        if even:
            job.status = ST_EVEN
        elif x >= n or y >= n:
            job.status = ST_RANGE
        else:
            value = {"MODMUL": x * y, "MODADD": x + y, "MODSUB": x - y}[name]
            finish(job, value % n)
        jobs.append(job)
    if jobs[0].status != jobs[1].status:
        jobs[1] = jobs[0]
    return jobs


def modred_pair(rng, n_bytes, e_bytes, a=None, short=0):
    n = random_modulus(rng, n_bytes, short=short)
    jobs = []
    for copy in range(2):
        job = Job(OP["MODRED"], n_bytes, e_bytes)
        x = a(n) if callable(a) and copy == 0 else rng.getrandbits(8 * e_bytes)
        job.operand("E", x, e_bytes)
        job.operand("N", n, n_bytes)
        finish(job, x % n)
        jobs.append(job)
    return jobs


def unsupported_pair(n_bytes):
    jobs = []
    for _ in range(2):
        job = Job(OP["MODINV"], n_bytes, n_bytes)
        job.status = ST_UNSUPPORTED
        jobs.append(job)
    return jobs


# Bench programs of the feature ROM
def trains_pair(rng, n_bytes):
    n = random_modulus(rng, n_bytes)
    jobs = []
    for _ in range(2):
        job = Job(OP["TRAINS"], n_bytes, n_bytes)
        a, b = rng.randrange(0, n), rng.randrange(0, n)
        for value in (a, b, n):
            job.operand("N", value, n_bytes)
        # Montgomery factors cancel: MM gives x y R^-1, and the two MMX by
        # R^2 that follow each multiply by R.
        r_inv = pow(1 << (64 * (max(2, (n_bytes + 7) // 8) + 3)), -1, n)
        p = a * b * r_inv % n
        q = b * b * r_inv % n
        finish(job, a * b % n, a * a % n, b * a % n, a * b % n, a * a % n,
               b * b % n, p * q * r_inv % n * pow(r_inv, -2, n) % n,
               q * q * r_inv % n * pow(r_inv, -2, n) % n)
        jobs.append(job)
    return jobs


def pairs_pair(rng, n_bytes):
    n = random_modulus(rng, n_bytes)
    a, b = rng.randrange(0, n), rng.randrange(0, n)
    jobs = []
    for bit in (0, 1):
        job = Job(OP["PAIRS"], n_bytes, n_bytes)
        for value in (a, b, n):
            job.operand("N", value, n_bytes)
        job.rand = [rng.getrandbits(64) & ~1 | bit]
        finish(job, b if bit else a)
        jobs.append(job)
    return jobs


def counts_pair(n_bytes, e_bytes):
    s = max(2, (n_bytes + 7) // 8)
    windows = -(-(max(8 * e_bytes, 64 * (s + 1)) + 1) // 5)
    jobs = []
    for _ in range(2):
        job = Job(OP["COUNTS"], n_bytes, e_bytes)
        finish(job, windows)
        jobs.append(job)
    return jobs


def build_features(rng):
    pairs = []
    for n_bytes in (16, 30, 125, 256):
        pairs.append(trains_pair(rng, n_bytes))
        pairs.append(pairs_pair(rng, n_bytes))
    # Sizes change from job to job, so a count left from the previous job
    # would show in the result
    for n_bytes, e_bytes in ((16, 16), (30, 100), (125, 8), (256, 512)):
        pairs.append(counts_pair(n_bytes, e_bytes))
    import gen_ecc
    pairs += gen_ecc.build_features()
    return pairs


# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
def build(rng, long_run, core=False):
    pairs = []
    sizes = [(2, 16), (4, 30), (16, 125), (32, 256)]
    if long_run:
        sizes.append((64, 512))
    for s, n_bytes in sizes:
        # Modular primitives
        for name in ("MODMUL", "MODADD", "MODSUB"):
            pairs.append(binary_pair(rng, name, n_bytes))
            pairs.append(binary_pair(rng, name, n_bytes,
                                     a=lambda n: n - 1, b=lambda n: n - 1))
        pairs.append(binary_pair(rng, "MODSUB", n_bytes, a=lambda n: 0,
                                 b=lambda n: n - 1))
        long_e = min(2 * n_bytes, MAX_BYTES)
        pairs.append(modred_pair(rng, n_bytes, long_e))
        pairs.append(modred_pair(rng, n_bytes, max(1, n_bytes // 2)))
        pairs.append(modred_pair(
            rng, n_bytes, long_e,
            a=lambda n: min(n * ((1 << 64) - 1) - 1, (1 << (8 * long_e)) - 1)))

        # Exponentiation with a public exponent
        pairs.append(modexp_pair(rng, n_bytes, 3, exponent=65537))
        pairs.append(modexp_pair(rng, n_bytes, 6))
        if s <= 4:
            pairs.append(modexp_pair(rng, n_bytes, 64))
            pairs.append(modexp_pair(rng, n_bytes, 65))
        if s <= 16 or long_run:
            pairs.append(modexp_pair(rng, n_bytes, n_bytes))
        if s <= 4 or long_run:
            pairs.append(modexp_pair(rng, n_bytes, 1, exponent=0))
            pairs.append(modexp_pair(rng, n_bytes, 1, exponent=1))
            pairs.append(modexp_pair(rng, n_bytes, 2, base=0))
            pairs.append(modexp_pair(rng, n_bytes, 1, base=0, exponent=0))
            pairs.append(modexp_pair(rng, n_bytes, 2, base=1))
            pairs.append(modexp_pair(rng, n_bytes, 2, base=lambda n: n - 1,
                                     exponent=3))

        # Diffie-Hellman with a private exponent
        e_bytes = min(n_bytes, 32)
        if s <= 16 or long_run:
            pairs.append(dh_pair(rng, n_bytes, e_bytes))
        if s <= 4:
            pairs.append(dh_pair(rng, n_bytes, e_bytes, exponents=(0, 1)))
            pairs.append(dh_pair(rng, n_bytes, 1, base=0, exponents=(0, 1)))
            pairs.append(dh_pair(rng, n_bytes, e_bytes,
                                 base=lambda p: p - 1))
            pairs.append(dh_pair(rng, n_bytes, e_bytes, base=1))

        # Moduli with leading zero bytes: a zero top word, and a 17-byte
        # modulus in a longer field
        for short in sorted({9, n_bytes - 17} - {0}):
            if short < 0 or short >= n_bytes - 1:
                continue
            pairs.append(binary_pair(rng, "MODMUL", n_bytes, short=short))
            pairs.append(modexp_pair(rng, n_bytes, 3, short=short))
            pairs.append(modred_pair(rng, n_bytes, min(2 * n_bytes, MAX_BYTES),
                                     short=short))
            if s <= 4 or long_run:
                pairs.append(dh_pair(rng, n_bytes, min(n_bytes, 32),
                                     short=short))

        # Input checks
        pairs.append(modexp_pair(rng, n_bytes, 3, even=True))
        pairs.append(binary_pair(rng, "MODMUL", n_bytes, even=True))
        pairs.append(modexp_pair(rng, n_bytes, 3, base=lambda n: n))
        pairs.append(binary_pair(rng, "MODADD", n_bytes, b=lambda n: n + 1))
        pairs.append(unsupported_pair(n_bytes))

    # Aborts in set-up, in a service, in the ALU and in the array. A bench
    # that cannot abort runs the job to its end and checks the result.
    for cycle in (2, 40, 300, 1500):
        pair = modexp_pair(rng, 30, 3)
        for job in pair:
            job.abort = cycle
        pairs.append(pair)
    pair = dh_pair(rng, 16, 16)
    for job in pair:
        job.abort = 5000
    pairs.append(pair)

    # One 2048-bit DH for the timing check, left out of the short core run
    dh_2048 = dh_pair(rng, 256, 256 if long_run else 32)
    if long_run or not core:
        pairs.append(dh_2048)

    # Largest blinding factors, so x + k(p-1) fills its bit count. For
    # these sizes the top window would be lost with two bits fewer.
    if not core:
        blind_sizes = [(16, 32), (24, 16), (32, 40), (64, 32), (104, 32)]
        if long_run:
            blind_sizes.append((320, 328))
        for n_bytes, e_bytes in blind_sizes:
            pairs.append(blind_max_pair(rng, n_bytes, e_bytes))
    return pairs


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--long", type=int, default=0)
    parser.add_argument("--core", type=int, default=0,
                        help="leave out the 2048-bit DH unless --long")
    parser.add_argument("--features", type=int, default=0,
                        help="jobs of the bench programs in dv/seq/feat.uc")
    parser.add_argument("--ecc", type=int, default=1,
                        help="0 leaves out the elliptic-curve jobs")
    parser.add_argument("--ecc-only", type=int, default=0,
                        help="only the elliptic-curve jobs")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    if args.features:
        pairs = build_features(rng)
    else:
        pairs = [] if args.ecc_only else build(rng, bool(args.long),
                                               bool(args.core))
        if args.ecc or args.ecc_only:
            import gen_ecc
            pairs += gen_ecc.build(random.Random(args.seed), bool(args.long),
                                   bool(args.core))
    with open(args.out, "w", encoding="ascii") as handle:
        for pair in pairs:
            for copy, job in enumerate(pair):
                handle.write("\n".join(job.lines(copy)) + "\n")
        handle.write("eof\n")
    print(f"{len(pairs)} job pairs written to {args.out}")


if __name__ == "__main__":
    main()
