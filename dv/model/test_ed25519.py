# =============================================================================
# test_ed25519.py : self-test of the Ed25519 model against outside code
# =============================================================================

import os
import random
import unittest

from cryptography.exceptions import InvalidSignature
from cryptography.hazmat.primitives import serialization
from cryptography.hazmat.primitives.asymmetric import ed25519

import ipk_ed25519 as ed
import ipk_model as m
import ipk_pk as pk
from test_model import load_slot, run_pk_job

SEED = 7101
FIXTURES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "fixtures")
RFC8032_FILE = os.path.join(FIXTURES, "rfc8032_ed25519.txt")
MESSAGE_LENGTHS = (0, 1, 111, 112, 127, 128, 239, 240, 256, 16384)


def named_seeds():
    rng = random.Random(SEED)
    seeds = {"zero": bytes(32), "ones": b"\xff" * 32, "counting": bytes(range(32))}
    for index in range(3):
        seeds["random%d" % index] = rng.randbytes(32)
    return seeds


def package_key(seed):
    return ed25519.Ed25519PrivateKey.from_private_bytes(seed)


def package_public(seed):
    return package_key(seed).public_key().public_bytes(serialization.Encoding.Raw, serialization.PublicFormat.Raw)


def package_verifies(a_enc, message, signature):
    try:
        ed25519.Ed25519PublicKey.from_public_bytes(a_enc).verify(signature, message)
    except InvalidSignature:
        return False
    return True


def rfc8032_vectors():
    """Vectors of the fixture as dictionaries of byte strings."""
    vectors = []
    current = key = None
    with open(RFC8032_FILE) as handle:
        for line in handle:
            line = line.split("#", 1)[0].rstrip()
            if not line.strip():
                continue
            if line[0].isspace():
                current[key] += line.strip()
                continue
            fields = line.split(None, 1)
            if fields[0] == "test":
                current = {"name": fields[1]}
                vectors.append(current)
                continue
            key, rest = fields[0], fields[1] if len(fields) > 1 else ""
            if key == "message":
                length, _, rest = rest.partition(" ")
                current["length"] = int(length)
            current[key] = rest.strip()
    for vector in vectors:
        for name in ("secret", "public", "message", "signature"):
            vector[name] = bytes.fromhex(vector[name])
        assert len(vector["message"]) == vector["length"], vector["name"]
    return vectors


def ed_engine():
    engine = ed.Ed25519Engine()
    engine.settle_sweep()
    return engine


def sign_desc(e_bytes, flags=0, slot=0):
    return m.Descriptor(m.OP_ED25519_SIGN, 32, e_bytes, 0, 0, flags=flags, slot=slot)


def pubkey_desc(flags=0, slot=0, e_bytes=0):
    return m.Descriptor(m.OP_ED25519_PUBKEY, 32, e_bytes, 0, 0, flags=flags, slot=slot)


POLICY_BOTH = 1 << 5 | 1 << 6


def load_ed_slot(engine, index, seed, owner=0, policy=POLICY_BOTH, bits=ed.SLOT_BITS):
    load_slot(engine, index, ed.SLOT_TYPE_ED25519, bits, owner, policy, ed.slot_image(seed))


class ConstantTest(unittest.TestCase):
    def test_curve_and_map(self):
        self.assertEqual(ed.BASE_V, ed.RFC7748_BASE_V)
        self.assertTrue(ed.on_curve(ed.BASE))
        self.assertEqual(ed.point_mul(ed.L, ed.BASE), ed.IDENTITY)
        self.assertEqual(ed.to_montgomery(ed.BASE), (ed.BASE_U, ed.BASE_V))
        u, v = ed.BASE_U, ed.BASE_V
        self.assertEqual((v * v - u ** 3 - ed.MONT_A * u * u - u) % ed.P, 0)
        self.assertEqual(ed.encode(ed.IDENTITY), b"\x01" + bytes(31))
        self.assertEqual(ed.decode(ed.encode(ed.BASE)), ed.BASE)

    def test_extended_against_affine(self):
        rng = random.Random(SEED + 1)
        point = ed.point_mul(rng.randrange(ed.L), ed.BASE)
        for scalar in (0, 1, 2, 3, ed.L - 1, rng.randrange(ed.L)):
            self.assertEqual(ed.point_mul(scalar, point), ed.affine_mul(scalar, point), scalar)

    def test_stream_words(self):
        data = bytes(range(1, 12))
        words = ed.stream_words(data)
        self.assertEqual(words, [0x0102030405060708, 0x090A0B0000000000])
        self.assertEqual(ed.stream_bytes(words, 11), data)
        scalar = int.from_bytes(bytes(range(32)), "little")
        self.assertEqual([ed.bswap(word) for word in ed.stream_words(bytes(range(32)))], ed.integer_words(scalar, 4))


class VectorTest(unittest.TestCase):
    def test_rfc8032_vectors(self):
        vectors = rfc8032_vectors()
        self.assertEqual([vector["name"] for vector in vectors],
                         ["TEST 1", "TEST 2", "TEST 3", "TEST 1024", "TEST SHA(abc)"])
        engine = ed_engine()
        for vector in vectors:
            seed, message = vector["secret"], vector["message"]
            self.assertEqual(ed.public_key(seed), vector["public"], vector["name"])
            self.assertEqual(ed.sign(seed, message), vector["signature"], vector["name"])
            self.assertTrue(ed.verify(vector["public"], message, vector["signature"]), vector["name"])
            status, result = run_pk_job(engine, sign_desc(len(message)), [message, seed])
            self.assertEqual((status, result), (m.ST_OK, vector["signature"]), vector["name"])
            status, result = run_pk_job(engine, pubkey_desc(), [seed])
            self.assertEqual((status, result), (m.ST_OK, vector["public"]), vector["name"])


class PackageTest(unittest.TestCase):
    """Every signature and public key of the model against the package."""

    def setUp(self):
        self.rng = random.Random(SEED + 2)
        self.engine = ed_engine()

    def test_inline_seed(self):
        for name, seed in named_seeds().items():
            public = package_public(seed)
            self.assertEqual(run_pk_job(self.engine, pubkey_desc(), [seed]), (m.ST_OK, public), name)
            for length in MESSAGE_LENGTHS:
                message = self.rng.randbytes(length)
                status, signature = run_pk_job(self.engine, sign_desc(length), [message, seed])
                self.assertEqual(status, m.ST_OK, (name, length))
                self.assertTrue(package_verifies(public, message, signature), (name, length))
                self.assertEqual(signature, package_key(seed).sign(message), (name, length))

    def test_slot_seed(self):
        engine = self.engine
        for index, (name, seed) in enumerate(named_seeds().items()):
            engine.reset()
            engine.settle_sweep()
            load_ed_slot(engine, index % 8, seed)
            self.assertEqual(engine.rot_read(m.ROT_SLOT_STATUS), (m.SS_READY, m.OKAY), name)
            public = package_public(seed)
            desc = pubkey_desc(flags=m.FLAG_KEY_SLOT, slot=index % 8)
            self.assertEqual(run_pk_job(engine, desc, [], keep_state=True), (m.ST_OK, public), name)
            for length in MESSAGE_LENGTHS:
                message = self.rng.randbytes(length)
                desc = sign_desc(length, flags=m.FLAG_KEY_SLOT, slot=index % 8)
                status, signature = run_pk_job(engine, desc, [message], keep_state=True)
                self.assertEqual(status, m.ST_OK, (name, length))
                self.assertTrue(package_verifies(public, message, signature), (name, length))
                self.assertEqual(signature, package_key(seed).sign(message), (name, length))

    def test_prepared_area(self):
        engine = self.engine
        seed = named_seeds()["counting"]
        load_ed_slot(engine, 3, seed)
        slot = engine.slots[3]
        scalar, prefix = ed.expand_seed(seed)
        public = package_public(seed)
        point = ed.decode(public)
        expected = {0: 0x0001020304050607, 3: 0x18191A1B1C1D1E1F,
                    192: scalar & ed.MASK64, 195: scalar >> 192,
                    196: int.from_bytes(prefix[:8], "big"), 203: int.from_bytes(public[24:], "big"),
                    204: point[0] & ed.MASK64, 211: point[1] >> 192}
        for address, word in expected.items():
            self.assertEqual(slot.words.get(address, 0), word, address)
        self.assertFalse([address for address in slot.words if 212 <= address < 256 and slot.words[address]])
        self.assertEqual(ed.slot_key(slot), (scalar, prefix, public, point))

    def test_blinding_does_not_change_results(self):
        seed = named_seeds()["random0"]
        message = self.rng.randbytes(100)
        results = set()
        for blinding_seed in (1, 2, 3):
            blinding = ed.Blinding(blinding_seed)
            key = ed.engine_expand(seed, blinding)
            results.add(ed.engine_sign(key, message, blinding, seed))
        self.assertEqual(results, {(m.ST_OK, package_key(seed).sign(message))})


class CornerTest(unittest.TestCase):
    """Ladder outputs at infinity, reached through the intermediate
    functions, against the plain group law."""

    CORNERS = (0, ed.L - 1, ed.L, 2 * ed.L - 1, 5 * ed.L - 1)
    BLINDS = ((0, 1), (1, 3), (ed.MASK64, 1 << 63 | 1))

    def setUp(self):
        self.rng = random.Random(SEED + 3)

    def test_base_products(self):
        for scalar in self.CORNERS + (1, ed.L - 2, self.rng.randrange(ed.L)):
            expected = ed.point_mul(scalar, ed.BASE)
            for blind, z in self.BLINDS:
                self.assertEqual(ed.ladder_product(scalar, ed.BASE, blind, z), expected, (scalar, blind))
        self.assertEqual(ed.ladder_product(0, ed.BASE), ed.IDENTITY)
        self.assertEqual(ed.ladder_product(ed.L - 1, ed.BASE), ed.negate(ed.BASE))

    def test_infinity_without_selects(self):
        # The recovery itself gives (0 : 0 : 0) at both corners, which is why
        # the selects exist.
        for scalar in (0, ed.L - 1):
            outputs = ed.ladder(scalar, ed.BASE_U, 5)
            self.assertEqual(ed.recover_y(ed.BASE_U, ed.BASE_V, *outputs), (0, 0, 0))

    def test_clamped_scalar_at_minus_one(self):
        # 5L - 1 is a clamped scalar, and no clamped scalar is 0 mod L.
        scalar = 5 * ed.L - 1
        self.assertEqual(scalar & 7, 0)
        self.assertEqual(scalar >> 254, 1)
        blinding = ed.Blinding(SEED)
        point = ed.blinded_base_product(scalar, blinding)
        self.assertEqual(point, ed.negate(ed.BASE))
        prefix = self.rng.randbytes(32)
        key = (scalar, prefix, ed.encode(point), point)
        message = self.rng.randbytes(40)
        status, signature = ed.engine_sign(key, message, blinding)
        self.assertEqual(status, m.ST_OK)
        self.assertEqual(signature, ed.sign_expanded(scalar, prefix, ed.encode(point), message))
        self.assertTrue(package_verifies(ed.encode(point), message, signature))
        self.assertEqual(ed.engine_public_key(key), (m.ST_OK, ed.encode(ed.negate(ed.BASE))))

    def test_nonce_corners(self):
        seed = named_seeds()["random1"]
        scalar, prefix = ed.expand_seed(seed)
        a_enc = package_public(seed)
        message = self.rng.randbytes(64)
        for nonce in (0, ed.L - 1):
            signature = ed.sign_expanded(scalar, prefix, a_enc, message, nonce)
            self.assertEqual(signature[:32], ed.encode(ed.point_mul(nonce, ed.BASE)))
            self.assertEqual(ed.encode(ed.ladder_product(nonce, ed.BASE, 9, 7)), signature[:32])
            self.assertTrue(package_verifies(a_enc, message, signature), nonce)
        self.assertEqual(ed.sign_expanded(scalar, prefix, a_enc, message, 0)[:32], b"\x01" + bytes(31))

    def test_check_corners(self):
        # R = [S]B - [k]A is built for S and k at the corners, and both check
        # routes must agree with the plain group law.
        points = [ed.point_mul(self.rng.randrange(1, ed.L), ed.BASE), ed.negate(ed.BASE), ed.BASE]
        values = (0, 1, ed.L - 1, self.rng.randrange(ed.L))
        for point in points:
            for s in values:
                for k in values:
                    expected = ed.affine_add(ed.point_mul(s, ed.BASE), ed.negate(ed.point_mul(k, point)))
                    self.assertEqual(ed.joint_product(s, k, point), expected, (s, k))
                    self.assertEqual(ed.ladder_check_point(s, k, point), expected, (s, k))


class RuleTest(unittest.TestCase):
    def setUp(self):
        self.engine = ed_engine()

    def test_descriptor_rules(self):
        self.assertIsNone(m.check_descriptor(sign_desc(16384)))
        self.assertIsNone(m.check_descriptor(sign_desc(0, flags=m.FLAG_KEY_SLOT, slot=7)))
        self.assertIsNone(m.check_descriptor(pubkey_desc(e_bytes=0xFFFF)))
        malformed = [sign_desc(16385), sign_desc(0xFFFF), sign_desc(32, flags=m.FLAG_GEN_POINT),
                     pubkey_desc(flags=m.FLAG_GEN_POINT), m.Descriptor(m.OP_ED25519_SIGN, 31, 0, 0, 0),
                     m.Descriptor(m.OP_ED25519_PUBKEY, 33, 0, 0, 0), m.Descriptor(m.OP_ED25519_SIGN, 32, 0, 0, 0,
                                                                                 reserved0=1)]
        for desc in malformed:
            self.assertEqual(m.check_descriptor(desc), m.ST_MALFORMED, desc)
        engine = self.engine
        status, _ = run_pk_job(engine, sign_desc(16385), [bytes(16385), bytes(32)])
        self.assertEqual((status, engine.queues[0].state), (m.ST_MALFORMED, m.QS_ERROR))

    def test_this_release_answers_unsupported(self):
        engine = pk.PkEngine()
        engine.settle_sweep()
        seed = bytes(32)
        for desc, operands in ((sign_desc(3), [b"abc", seed]), (pubkey_desc(), [seed]),
                               (sign_desc(3, flags=m.FLAG_KEY_SLOT, slot=2), [b"abc"]),
                               (pubkey_desc(flags=m.FLAG_KEY_SLOT, slot=2), [])):
            self.assertEqual(run_pk_job(engine, desc, operands), (m.ST_UNSUPPORTED, b""), desc)
        self.assertEqual(run_pk_job(engine, sign_desc(16385), [])[0], m.ST_MALFORMED)
        engine.rot_write(m.ROT_SLOT_CMD, m.CMD_LOAD)
        self.assertEqual(engine.rot_write(m.ROT_SLOT_TYPE, ed.SLOT_TYPE_ED25519), m.SLVERR)

    def test_key_access(self):
        engine = self.engine
        seed = named_seeds()["random2"]
        engine.rot_write(m.ROT_QUEUE_OWNER, 0x31)
        load_ed_slot(engine, 1, seed, owner=0x31, policy=1 << 5)
        load_ed_slot(engine, 2, seed, owner=0x32)
        load_ed_slot(engine, 3, seed, owner=0x31, bits=255 << 1)
        load_slot(engine, 4, pk.SLOT_TYPE_ECC, 256, 0x31, POLICY_BOTH, ed.slot_image(seed))
        engine.rot_write(m.ROT_SLOT_SEL, 5)
        engine.rot_write(m.ROT_SLOT_CMD, m.CMD_LOAD)
        good = run_pk_job(engine, sign_desc(5, flags=m.FLAG_KEY_SLOT, slot=1), [b"hello"], keep_state=True)
        self.assertEqual(good, (m.ST_OK, package_key(seed).sign(b"hello")))
        for desc in (pubkey_desc(flags=m.FLAG_KEY_SLOT, slot=1), sign_desc(0, flags=m.FLAG_KEY_SLOT, slot=2),
                     sign_desc(0, flags=m.FLAG_KEY_SLOT, slot=3), sign_desc(0, flags=m.FLAG_KEY_SLOT, slot=4),
                     sign_desc(0, flags=m.FLAG_KEY_SLOT, slot=5), sign_desc(0, flags=m.FLAG_KEY_SLOT, slot=6)):
            engine.host_write(m.qreg(0, m.Q_CTRL), 0)
            engine.host_write(m.qreg(0, m.Q_CTRL), 1)
            status, _ = run_pk_job(engine, desc, [], keep_state=True)
            self.assertEqual((status, engine.queues[0].state), (m.ST_KEY_ACCESS, m.QS_ERROR), desc)

    def test_bus_errors(self):
        engine = self.engine
        engine.memory.errors.append(m.ErrorRange("RD", 0x10000 + 200, 0x10000 + 201, m.SLVERR))
        status, _ = run_pk_job(engine, sign_desc(190), [bytes(190), bytes(32)])
        self.assertEqual(status, m.ST_DMA_ERROR)
        engine.memory.errors = [m.ErrorRange("WR", 0x20000 + 48, 0x20000 + 64, m.DECERR)]
        status, _ = run_pk_job(engine, sign_desc(3), [b"abc", bytes(32)])
        self.assertEqual(status, m.ST_WRITE_ERROR)
        status, _ = run_pk_job(engine, pubkey_desc(), [bytes(32)])
        self.assertEqual(status, m.ST_OK)

    def test_prepared_area_faults(self):
        # Words the port cannot write, forced as a testbench would: every
        # mismatch between s, A and A_enc ends the job with FAULT.
        engine = self.engine
        seed = named_seeds()["ones"]
        faults = {"s": (192, 1 << 9), "a_enc sign": (203, 1 << 7), "a_enc y": (200, 1 << 60),
                  "x of A": (204, 1), "y of A": (211, 1 << 20)}
        for name, (address, flip) in faults.items():
            engine.reset()
            engine.settle_sweep()
            load_ed_slot(engine, 0, seed)
            engine.slots[0].words[address] ^= flip
            status, result = run_pk_job(engine, sign_desc(7, flags=m.FLAG_KEY_SLOT), [b"message"], keep_state=True)
            self.assertEqual((status, result), (m.ST_FAULT, b""), name)
            expected = m.ST_OK if name == "s" else m.ST_FAULT
            status, _ = run_pk_job(engine, pubkey_desc(flags=m.FLAG_KEY_SLOT), [], keep_state=True)
            self.assertEqual(status, expected, name)

    def test_zeroize_and_reload(self):
        engine = self.engine
        seed, other = named_seeds()["zero"], named_seeds()["counting"]
        load_ed_slot(engine, 6, seed)
        engine.rot_write(m.ROT_SLOT_CMD, m.CMD_ZEROIZE)
        desc = lambda: pubkey_desc(flags=m.FLAG_KEY_SLOT, slot=6)
        self.assertEqual(run_pk_job(engine, desc(), [], keep_state=True)[0], m.ST_KEY_ACCESS)
        engine.host_write(m.qreg(0, m.Q_CTRL), 0)
        engine.host_write(m.qreg(0, m.Q_CTRL), 1)
        load_ed_slot(engine, 6, other)
        self.assertEqual(run_pk_job(engine, desc(), [], keep_state=True), (m.ST_OK, package_public(other)))


if __name__ == "__main__":
    unittest.main()
