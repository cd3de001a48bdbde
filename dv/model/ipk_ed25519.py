# =============================================================================
# ipk_ed25519.py : Ed25519 signing and public keys, engine route
# =============================================================================

import hashlib
import random

import ipk_model as m
import ipk_pk as pk

# -----------------------------------------------------------------------------
# Curve constants (RFC 8032, section 5.1, and RFC 7748, section 4.1)
# -----------------------------------------------------------------------------
P = (1 << 255) - 19
L = (1 << 252) + 27742317777372353535851937790883648493
MASK64 = (1 << 64) - 1


def inverse(value):
    """Fermat inversion, as the engine runs it, so 0 gives 0."""
    return pow(value % P, P - 2, P)


D = -121665 * inverse(121666) % P
SQRT_M1 = pow(2, (P - 1) // 4, P)
MONT_A = 486662
A24 = 121665


def square_root(value):
    """A root of value mod P, or None."""
    value %= P
    root = pow(value, (P + 3) // 8, P)
    if (root * root - value) % P:
        root = root * SQRT_M1 % P
    if (root * root - value) % P:
        return None
    return root


def recover_x(y, sign):
    """x of the point with this y and low bit of x, or None."""
    if y >= P:
        return None
    x = square_root((y * y - 1) * inverse(D * y * y + 1))
    if x is None or (x == 0 and sign):
        return None
    return P - x if x & 1 != sign else x


BASE_Y = 4 * inverse(5) % P
BASE_X = recover_x(BASE_Y, 0)
BASE = (BASE_X, BASE_Y)
IDENTITY = (0, 1)

# The map (x, y) = (c*u/v, (u-1)/(u+1)) takes the odd root c of -486664, so
# that u = 9 of the X25519 ladder is B with the v of RFC 7748, section 4.1.
MAP_ROOT = square_root(-486664)
MAP_ROOT = MAP_ROOT if MAP_ROOT & 1 else P - MAP_ROOT
BASE_U = 9
BASE_V = MAP_ROOT * BASE_U * inverse(BASE_X) % P
RFC7748_BASE_V = 14781619447589544791020593568409986887264606134616475288964881837755586237401

# A blinded scalar k + t*L with a 64-bit t stays below 2^320.
LADDER_BITS = 320
CHECK_BITS = 253
MESSAGE_LIMIT = 16384


# -----------------------------------------------------------------------------
# Edwards group law, a = -1
# -----------------------------------------------------------------------------
def on_curve(point):
    if point is None:
        return False
    x, y = point
    if not (0 <= x < P and 0 <= y < P):
        return False
    return (y * y - x * x - 1 - D * x * x * y * y) % P == 0


def affine_add(first, second):
    x1, y1 = first
    x2, y2 = second
    cross = D * x1 * x2 * y1 * y2 % P
    x3 = (x1 * y2 + x2 * y1) * inverse(1 + cross) % P
    y3 = (y1 * y2 + x1 * x2) * inverse(1 - cross) % P
    return (x3, y3)


def negate(point):
    return ((-point[0]) % P, point[1])


def affine_mul(scalar, point):
    """Double-and-add with the affine formulas, slow and held apart from the
    extended ones."""
    result = IDENTITY
    addend = point
    while scalar:
        if scalar & 1:
            result = affine_add(result, addend)
        addend = affine_add(addend, addend)
        scalar >>= 1
    return result


def extended(point):
    x, y = point
    return (x, y, 1, x * y % P)


def extended_add(first, second):
    x1, y1, z1, t1 = first
    x2, y2, z2, t2 = second
    a = (y1 - x1) * (y2 - x2) % P
    b = (y1 + x1) * (y2 + x2) % P
    c = 2 * D * t1 * t2 % P
    d = 2 * z1 * z2 % P
    e, f, g, h = b - a, d - c, d + c, b + a
    return (e * f % P, g * h % P, f * g % P, e * h % P)


def extended_double(point):
    x1, y1, z1, _ = point
    a = x1 * x1 % P
    b = y1 * y1 % P
    c = 2 * z1 * z1 % P
    h = a + b
    e = h - (x1 + y1) ** 2
    g = a - b
    f = c + g
    return (e * f % P, g * h % P, f * g % P, e * h % P)


def extended_affine(point):
    x, y, z, _ = point
    z_inv = inverse(z)
    return (x * z_inv % P, y * z_inv % P)


def point_mul(scalar, point):
    """Plain double-and-add, the reference the engine's route is held to."""
    result = extended(IDENTITY)
    addend = extended(point)
    while scalar:
        if scalar & 1:
            result = extended_add(result, addend)
        addend = extended_double(addend)
        scalar >>= 1
    return extended_affine(result)


def encode(point):
    x, y = point
    return (y | (x & 1) << 255).to_bytes(32, "little")


def decode(data):
    """The point of a 32-byte encoding, or None (RFC 8032, section 5.1.3)."""
    value = int.from_bytes(data, "little")
    y = value & ((1 << 255) - 1)
    x = recover_x(y, value >> 255)
    return None if x is None else (x, y)


# -----------------------------------------------------------------------------
# Byte strings, stream words and integers
# -----------------------------------------------------------------------------
def sha512(data):
    return hashlib.sha512(bytes(data)).digest()


def reduce_le(data):
    """A little-endian string of 32 or 64 bytes mod L."""
    return int.from_bytes(data, "little") % L


def le_bytes(value):
    return value.to_bytes(32, "little")


def stream_words(data):
    """Stream packing: byte 0 in the most significant byte of word 0, the
    last word padded with zero bytes."""
    data = bytes(data) + bytes(-len(data) % 8)
    return [int.from_bytes(data[index: index + 8], "big") for index in range(0, len(data), 8)]


def stream_bytes(words, length):
    return b"".join(word.to_bytes(8, "big") for word in words)[:length]


def bswap(word):
    return int.from_bytes(word.to_bytes(8, "big"), "little")


def integer_words(value, count):
    return [(value >> (64 * index)) & MASK64 for index in range(count)]


def words_integer(words):
    return sum(word << (64 * index) for index, word in enumerate(words))


# -----------------------------------------------------------------------------
# Key expansion, signing and verification (RFC 8032, section 5.1)
# -----------------------------------------------------------------------------
def clamp(low_half):
    scalar = int.from_bytes(low_half, "little")
    scalar &= (1 << 254) - 8
    return scalar | (1 << 254)


def expand_seed(seed):
    digest = sha512(seed)
    return clamp(digest[:32]), digest[32:]


def public_key(seed):
    scalar, _ = expand_seed(seed)
    return encode(point_mul(scalar, BASE))


def sign_expanded(scalar, prefix, a_enc, message, nonce=None):
    """Signature from an expanded key. A nonce given here replaces the hash
    of prefix and message, so the corner values can be reached."""
    r = reduce_le(sha512(prefix + message)) if nonce is None else nonce % L
    r_enc = encode(point_mul(r, BASE))
    k = reduce_le(sha512(r_enc + a_enc + message))
    return r_enc + le_bytes((r + k * scalar) % L)


def sign(seed, message):
    scalar, prefix = expand_seed(seed)
    return sign_expanded(scalar, prefix, public_key(seed), message)


def verify(a_enc, message, signature):
    """[S]B = R + [k]A, as RFC 8032, section 5.1.7, allows."""
    point = decode(a_enc)
    r_point = decode(signature[:32])
    s = int.from_bytes(signature[32:], "little")
    if point is None or r_point is None or s >= L:
        return False
    k = reduce_le(sha512(signature[:32] + a_enc + message))
    return point_mul(s, BASE) == affine_add(r_point, point_mul(k, point))


# -----------------------------------------------------------------------------
# Montgomery route of the engine
# -----------------------------------------------------------------------------
def select(flag, if_set, if_clear):
    """Arithmetic select, as the ALU forms it, without a branch."""
    return (if_clear + flag * (if_set - if_clear)) % P


def is_zero(value):
    return int(value % P == 0)


def to_montgomery(point):
    """(u, v) of an Edwards point other than the identity and (0, -1)."""
    x, y = point
    u = (1 + y) * inverse(1 - y) % P
    return u, MAP_ROOT * u * inverse(x) % P


def ladder(scalar, u, z=1, bits=LADDER_BITS):
    """RFC 7748 ladder without clamping over a fixed number of bits, from the
    start point (u*z : z). Returns (X2 : Z2) = [k]P and (X3 : Z3) = [k+1]P."""
    assert 0 <= scalar < 1 << bits
    x1 = u % P
    x2, z2, x3, z3 = 1, 0, x1 * z % P, z % P
    swap = 0
    for bit in range(bits - 1, -1, -1):
        k_bit = scalar >> bit & 1
        swap ^= k_bit
        if swap:
            x2, x3, z2, z3 = x3, x2, z3, z2
        swap = k_bit
        a = x2 + z2
        aa = a * a % P
        b = x2 - z2
        bb = b * b % P
        e = aa - bb
        c = x3 + z3
        dd = x3 - z3
        da = dd * a % P
        cb = c * b % P
        x3 = (da + cb) ** 2 % P
        z3 = x1 * (da - cb) ** 2 % P
        x2 = aa * bb % P
        z2 = e * (aa + A24 * e) % P
    if swap:
        x2, x3, z2, z3 = x3, x2, z3, z2
    return x2, z2, x3, z3


def recover_y(u, v, x2, z2, x3, z3):
    """Okeya-Sakurai y-recovery of Q = (x2 : z2) from Q + P = (x3 : z3) and
    P = (u, v). Returns projective (X : Y : Z), or (0 : 0 : 0) when Q or Q + P
    is at infinity."""
    v1 = u * z2 % P
    v2 = x2 + v1
    v3 = (x2 - v1) ** 2 * x3 % P
    v1 = 2 * MONT_A * z2 % P
    v2 = v2 + v1
    v4 = (u * x2 + z2) % P
    v2 = v2 * v4 % P
    v1 = v1 * z2 % P
    v2 = (v2 - v1) * z3 % P
    y = (v2 - v3) % P
    v1 = 2 * v * z2 * z3 % P
    return v1 * x2 % P, y, v1 * z2 % P


def to_edwards(x, y, z):
    """Birational map with one inversion, shared by both coordinates."""
    inv = inverse(y * (x + z))
    return MAP_ROOT * x * (x + z) * inv % P, (x - z) * y * inv % P


def ladder_product(scalar, point=BASE, blind=0, z=1, bits=LADDER_BITS):
    """[scalar]point on the engine's route: blinded ladder, y-recovery, map
    and the selects for a ladder output at infinity."""
    u, v = (BASE_U, BASE_V) if point == BASE else to_montgomery(point)
    x2, z2, x3, z3 = ladder(scalar + blind * L, u, z, bits)
    x, y = to_edwards(*recover_y(u, v, x2, z2, x3, z3))

    # [k]P at infinity gives the identity, [k+1]P at infinity gives -P
    at_next = is_zero(z3)
    x = select(at_next, -point[0], x)
    y = select(at_next, point[1], y)
    at_self = is_zero(z2)
    return select(at_self, 0, x), select(at_self, 1, y)


def joint_product(s, k, point):
    """[s]B - [k]A by one fixed-trace pass in extended coordinates."""
    table = [extended(IDENTITY), extended(BASE), extended(negate(point))]
    table.append(extended_add(table[1], table[2]))
    result = table[0]
    for bit in range(CHECK_BITS - 1, -1, -1):
        result = extended_double(result)
        result = extended_add(result, table[(s >> bit & 1) | (k >> bit & 1) << 1])
    return extended_affine(result)


def ladder_check_point(s, k, point):
    """[s]B - [k]A by two unblinded ladders on B and A."""
    first = ladder_product(s, BASE, bits=CHECK_BITS)
    second = ladder_product(k, point, bits=CHECK_BITS)
    return affine_add(first, negate(second))


# -----------------------------------------------------------------------------
# Engine steps
# -----------------------------------------------------------------------------
class Blinding:
    """Entropy words of a job: t for the scalar, then Z with bit 0 set."""

    def __init__(self, seed):
        self.rng = random.Random(seed)

    def pair(self):
        return self.rng.getrandbits(64), self.rng.getrandbits(64) | 1


def blinded_base_product(scalar, blinding):
    blind, z = blinding.pair()
    return ladder_product(scalar, BASE, blind, z)


def engine_expand(seed, blinding):
    """Key expansion into s, prefix, A_enc and the affine A."""
    scalar, prefix = expand_seed(seed)
    point = blinded_base_product(scalar, blinding)
    return scalar, prefix, encode(point), point


def engine_sign(key, message, blinding, seed=None, check_point=ladder_check_point):
    """Nonce, commitment, challenge, response and the check before release,
    from key = (s, prefix, A_enc, A). Returns the status and the signature
    bytes. seed is given for an inline seed, whose expansion the check
    repeats."""
    scalar, prefix, a_enc, point = key
    r = reduce_le(sha512(prefix + message))
    r_enc = encode(blinded_base_product(r, blinding))
    k = reduce_le(sha512(r_enc + a_enc + message))
    s = (r + k * scalar) % L

    # check before release
    if seed is not None and expand_seed(seed) != (scalar, prefix):
        return m.ST_FAULT, b""
    if reduce_le(sha512(prefix + message)) != r:
        return m.ST_FAULT, b""
    if reduce_le(sha512(r_enc + a_enc + message)) != k:
        return m.ST_FAULT, b""
    if not on_curve(point) or encode(point) != a_enc:
        return m.ST_FAULT, b""
    if s >= L or encode(check_point(s, k, point)) != r_enc:
        return m.ST_FAULT, b""
    return m.ST_OK, r_enc + le_bytes(s)


def engine_public_key(key):
    _, _, a_enc, point = key
    if not on_curve(point) or encode(point) != a_enc:
        return m.ST_FAULT, b""
    return m.ST_OK, a_enc


# -----------------------------------------------------------------------------
# Key slots
# -----------------------------------------------------------------------------
SLOT_TYPE_ED25519 = 2
POLICY_BIT = {m.OP_ED25519_SIGN: 5, m.OP_ED25519_PUBKEY: 6}
SLOT_BITS = 256

SEED_FIELD = (0, 4)
PREPARED_FIELDS = {"s": (192, 4), "prefix": (196, 4), "a_enc": (200, 4), "ax": (204, 4), "ay": (208, 4)}
BYTE_FIELDS = ("prefix", "a_enc")


def slot_image(seed):
    """Key words as the root of trust loads them: the seed in stream words."""
    return {SEED_FIELD[0] + index: word for index, word in enumerate(stream_words(seed))}


def prepared_image(key):
    scalar, prefix, a_enc, point = key
    values = {"s": integer_words(scalar, 4), "prefix": stream_words(prefix), "a_enc": stream_words(a_enc),
              "ax": integer_words(point[0], 4), "ay": integer_words(point[1], 4)}
    words = {}
    for name, (start, count) in PREPARED_FIELDS.items():
        for index in range(count):
            words[start + index] = values[name][index]
    return words


def slot_seed(slot):
    start, count = SEED_FIELD
    return stream_bytes([slot.words.get(start + index, 0) for index in range(count)], 32)


def slot_key(slot):
    """(s, prefix, A_enc, A) from the prepared area."""
    fields = {}
    for name, (start, count) in PREPARED_FIELDS.items():
        words = [slot.words.get(start + index, 0) for index in range(count)]
        fields[name] = stream_bytes(words, 32) if name in BYTE_FIELDS else words_integer(words)
    return fields["s"], fields["prefix"], fields["a_enc"], (fields["ax"], fields["ay"])


def prepare_slot(slot, blinding):
    """Slot preparation: the seed hashed twice and A computed twice with its
    own blinding. Returns the prepared words, or None when the two disagree
    or A is off the curve."""
    seed = slot_seed(slot)
    first = engine_expand(seed, blinding)
    second = engine_expand(seed, blinding)
    if first != second or not on_curve(first[3]) or encode(first[3]) != first[2]:
        return None
    return prepared_image(first)


def key_access(engine, desc, tag):
    slot = engine.slots[desc.slot]
    return (slot.state == m.SS_READY and slot.owner == tag and slot.policy >> POLICY_BIT[desc.opcode] & 1
            and slot.slot_type == SLOT_TYPE_ED25519 and pk.slot_key_size(slot) == desc.n_bytes)


# -----------------------------------------------------------------------------
# Job formats
# -----------------------------------------------------------------------------
OPCODES = {m.OP_ED25519_SIGN, m.OP_ED25519_PUBKEY}


def input_layout(desc):
    seed = [] if desc.flags & m.FLAG_KEY_SLOT else [("seed", 32)]
    if desc.opcode == m.OP_ED25519_SIGN:
        return [("message", desc.e_bytes)] + seed
    return seed


def execute(engine, desc, tag):
    """Status and output bytes after the descriptor checks."""
    slot_job = bool(desc.flags & m.FLAG_KEY_SLOT)
    if slot_job and not key_access(engine, desc, tag):
        return m.ST_KEY_ACCESS, b""
    layout = input_layout(desc)
    if engine.memory.span_error("RD", desc.src, sum(length for _, length in layout)) != m.OKAY:
        return m.ST_DMA_ERROR, b""
    values = {}
    offset = 0
    for name, length in layout:
        values[name] = engine.memory.read(desc.src + offset, length)
        offset += length
    blinding = engine.blinding
    if slot_job:
        key = slot_key(engine.slots[desc.slot])
        seed = None
    else:
        seed = values["seed"]
        key = engine_expand(seed, blinding)
    if desc.opcode == m.OP_ED25519_PUBKEY:
        return engine_public_key(key)
    return engine_sign(key, values["message"], blinding, seed)


class Ed25519Engine(pk.PkEngine):
    """The engine model with the Ed25519 job types computed, as the release
    that implements them will."""

    def __init__(self, memory=None, blinding_seed=0xED25):
        self.blinding = Blinding(blinding_seed)
        super().__init__(memory)

    def _execute(self, desc_addr, *args):
        if self.memory.span_error("RD", desc_addr, 64) == m.OKAY:
            desc = m.Descriptor.unpack(self.memory.read(desc_addr, 64))
            if desc.opcode in OPCODES and m.check_descriptor(desc) is None:
                status, result = execute(self, desc, self._owner_tag(desc_addr))
                return status, desc.dst, result
        return super()._execute(desc_addr, *args)

    def rot_write(self, addr, data, strb=0xF):
        addr &= ~3
        slot = self.slots[self.slot_sel]
        if addr == m.ROT_SLOT_TYPE and slot.state == m.SS_LOADING:
            if m.merge(slot.slot_type, data, strb) == SLOT_TYPE_ED25519:
                slot.slot_type = SLOT_TYPE_ED25519
                return m.OKAY
        locking = addr == m.ROT_SLOT_CMD and data & 3 == m.CMD_LOCK and slot.state == m.SS_LOADING
        resp = super().rot_write(addr, data, strb)
        if locking and resp == m.OKAY and slot.slot_type == SLOT_TYPE_ED25519:
            prepared = prepare_slot(slot, self.blinding)
            if prepared is None:
                self.slots[self.slot_sel] = m.Slot(generation=(slot.generation + 1) & 0xFF)
            else:
                slot.words.update(prepared)
        return resp
