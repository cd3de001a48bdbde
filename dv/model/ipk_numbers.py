# =============================================================================
# ipk_numbers.py : seeded operands, moduli and primes for the tests
# =============================================================================

SMALL_PRIMES = [p for p in range(3, 2000) if all(p % d for d in range(2, int(p ** 0.5) + 1))]


def is_probable_prime(value, rng, rounds=32):
    if value < 2:
        return False
    for prime in SMALL_PRIMES:
        if value % prime == 0:
            return value == prime
    odd_part = value - 1
    shift = 0
    while odd_part % 2 == 0:
        odd_part //= 2
        shift += 1
    for _ in range(rounds):
        witness = rng.randrange(2, value - 1)
        x = pow(witness, odd_part, value)
        if x in (1, value - 1):
            continue
        for _ in range(shift - 1):
            x = x * x % value
            if x == value - 1:
                break
        else:
            return False
    return True


def random_prime(rng, bits):
    while True:
        candidate = rng.getrandbits(bits) | (1 << (bits - 1)) | 1
        if is_probable_prime(candidate, rng):
            return candidate


def random_odd_modulus(rng, bits):
    return rng.getrandbits(bits) | (1 << (bits - 1)) | 1


def random_below(rng, limit):
    return rng.randrange(0, limit)


def random_exponent(rng, n_bytes):
    # Full-length exponent: top byte nonzero.
    return rng.getrandbits(8 * n_bytes) | (1 << (8 * n_bytes - 1))


# -----------------------------------------------------------------------------
# Large primes
# -----------------------------------------------------------------------------
SIEVE_PRIMES = [p for p in range(3, 1 << 14) if all(p % d for d in range(3, int(p ** 0.5) + 1, 2))]


def sieved_prime(rng, bits, window=4096):
    """The first probable prime from a random odd start of the given length.
    A sieve over the window keeps the large sizes fast enough for every run
    of the script generator."""
    while True:
        start = rng.getrandbits(bits) | (1 << (bits - 1)) | 1
        composite = bytearray(window)
        for prime in SIEVE_PRIMES:
            first = (-start) % prime
            if first % 2:
                first += prime
            composite[first // 2::prime] = b"\x01" * len(range(first // 2, window, prime))
        for index in range(window):
            candidate = start + 2 * index
            if composite[index] or candidate.bit_length() != bits:
                continue
            if is_probable_prime(candidate, rng, rounds=1) and is_probable_prime(candidate, rng, rounds=16):
                return candidate


def _arctan_inverse(x, one):
    total = term = one // x
    index = 1
    sign = -1
    while term:
        term //= x * x
        total += sign * (term // (2 * index + 1))
        sign = -sign
        index += 1
    return total


def _pi_scaled(bits):
    guard = 64
    one = 1 << (bits + guard)
    return (16 * _arctan_inverse(5, one) - 4 * _arctan_inverse(239, one)) >> guard


# Offsets of the MODP groups of RFC 3526, "More Modular Exponential (MODP)
# Diffie-Hellman groups for Internet Key Exchange (IKE)", sections 2 to 5
MODP_OFFSET = {1536: 741804, 2048: 124476, 3072: 1690314, 4096: 240904}


def modp_prime(bits):
    """p = 2^b - 2^(b-64) - 1 + 2^64 (floor(2^(b-130) pi) + offset)."""
    return (1 << bits) - (1 << (bits - 64)) - 1 + (1 << 64) * (_pi_scaled(bits - 130) + MODP_OFFSET[bits])
