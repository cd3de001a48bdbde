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
