# =============================================================================
# test_model.py : self-test of the reference model against outside code
# =============================================================================

import os
import random
import subprocess
import tempfile
import unittest

from cryptography.hazmat.primitives import serialization
from cryptography.hazmat.primitives.asymmetric import dh, rsa

import ipk_model as m
import ipk_numbers as nums

SEED = 7001


def square_and_multiply(base, exponent, modulus):
    result = 1 % modulus
    for bit in bin(exponent)[2:] if exponent else "":
        result = result * result % modulus
        if bit == "1":
            result = result * base % modulus
    return result


def run_job(engine, opcode, n_bytes, e_bytes, operands):
    """Runs one job through a fresh queue and returns (status, result)."""
    engine.reset()
    engine.settle_sweep()
    memory = engine.memory
    sq_base, cq_base, src, dst = 0x1000, 0x2000, 0x10000, 0x20000
    assert engine.host_write(m.qreg(0, m.Q_SQ_BASE_LO), sq_base) == m.OKAY
    assert engine.host_write(m.qreg(0, m.Q_CQ_BASE_LO), cq_base) == m.OKAY
    assert engine.host_write(m.qreg(0, m.Q_SQ_SIZE), 4) == m.OKAY
    assert engine.host_write(m.qreg(0, m.Q_CQ_SIZE), 4) == m.OKAY
    assert engine.host_write(m.qreg(0, m.Q_CTRL), 1) == m.OKAY
    memory.write(src, b"".join(operands))
    memory.write(sq_base, m.Descriptor(opcode, n_bytes, e_bytes, src, dst).pack())
    assert engine.host_write(m.qreg(0, m.Q_SQ_TAIL), 1) == m.OKAY
    record = engine.settle()[0]
    return record.status, m.from_bytes(record.result) if record.result else None


class ArithmeticTest(unittest.TestCase):
    def setUp(self):
        self.rng = random.Random(SEED)
        self.engine = m.Engine()

    def test_modexp_against_square_and_multiply(self):
        for n_bytes in (16, 17, 33, 64):
            modulus = nums.random_odd_modulus(self.rng, 8 * n_bytes)
            for exponent in (0, 1, 2, self.rng.getrandbits(8 * n_bytes) | 1):
                for base in (0, 1, modulus - 1, self.rng.randrange(modulus)):
                    e_bytes = max(1, (exponent.bit_length() + 7) // 8)
                    operands = [m.to_bytes(base, n_bytes), m.to_bytes(exponent, e_bytes),
                                m.to_bytes(modulus, n_bytes)]
                    status, result = run_job(self.engine, m.OP_MODEXP, n_bytes, e_bytes, operands)
                    self.assertEqual(status, m.ST_OK)
                    self.assertEqual(result, square_and_multiply(base, exponent, modulus))

    def test_small_arithmetic(self):
        n_bytes = 24
        modulus = nums.random_odd_modulus(self.rng, 8 * n_bytes)
        a, b = self.rng.randrange(modulus), self.rng.randrange(modulus)
        expected = {m.OP_MODMUL: a * b % modulus, m.OP_MODADD: (a + b) % modulus, m.OP_MODSUB: (a - b) % modulus}
        for opcode, value in expected.items():
            operands = [m.to_bytes(a, n_bytes), m.to_bytes(b, n_bytes), m.to_bytes(modulus, n_bytes)]
            self.assertEqual(run_job(self.engine, opcode, n_bytes, n_bytes, operands), (m.ST_OK, value))
        wide = self.rng.getrandbits(16 * n_bytes)
        operands = [m.to_bytes(wide, 2 * n_bytes), m.to_bytes(modulus, n_bytes)]
        self.assertEqual(run_job(self.engine, m.OP_MODRED, n_bytes, 2 * n_bytes, operands), (m.ST_OK, wide % modulus))

    def test_job_errors(self):
        n_bytes = 16
        modulus = nums.random_odd_modulus(self.rng, 8 * n_bytes)
        even = [m.to_bytes(3, n_bytes), m.to_bytes(5, 1), m.to_bytes(modulus ^ 1, n_bytes)]
        self.assertEqual(run_job(self.engine, m.OP_MODEXP, n_bytes, 1, even)[0], m.ST_EVEN_MODULUS)
        high = [m.to_bytes(modulus, n_bytes), m.to_bytes(5, 1), m.to_bytes(modulus, n_bytes)]
        self.assertEqual(run_job(self.engine, m.OP_MODEXP, n_bytes, 1, high)[0], m.ST_OPERAND_RANGE)
        self.assertEqual(self.engine.queues[0].state, m.QS_ACTIVE)

    def test_malformed(self):
        good = m.Descriptor(m.OP_MODEXP, 32, 4, 0, 0)
        self.assertIsNone(m.check_descriptor(good))
        self.assertEqual(m.Descriptor.unpack(good.pack()), good)
        for change in (dict(opcode=0x09), dict(reserved0=1), dict(flags=4), dict(n_bytes=15),
                       dict(n_bytes=513), dict(e_bytes=0), dict(reserved_words=(0, 0, 1, 0, 0))):
            fields = dict(good.__dict__)
            fields.update(change)
            self.assertEqual(m.check_descriptor(m.Descriptor(**fields)), m.ST_MALFORMED, change)


class RuleTest(unittest.TestCase):
    def test_status_order(self):
        later = m.Descriptor(m.OP_RSA_CRT, 64, 3, 0, 0)
        self.assertIsNone(m.check_descriptor(later))
        self.assertNotIn(m.OP_RSA_CRT, m.SUPPORTED)
        for change in (dict(n_bytes=63), dict(e_bytes=0), dict(flags=m.FLAG_GEN_POINT)):
            fields = dict(later.__dict__)
            fields.update(change)
            self.assertEqual(m.check_descriptor(m.Descriptor(**fields)), m.ST_MALFORMED, change)
        self.assertEqual(m.check_descriptor(m.Descriptor(m.OP_DH, 32, 4, 0, 0, flags=m.FLAG_KEY_SLOT)),
                         m.ST_MALFORMED)
        self.assertIsNone(m.check_descriptor(m.Descriptor(m.OP_MODMUL, 32, 0, 0, 0)))

    def test_register_rules(self):
        engine = m.Engine()
        self.assertEqual(engine.rot_write(m.ROT_SLOT_CMD, m.CMD_LOAD), m.SLVERR)
        self.assertEqual(engine.rot_write(m.ROT_SLOT_CMD, 0), m.OKAY)
        engine.settle_sweep()
        self.assertEqual(engine.host_write(m.qreg(3, m.Q_CTRL), 0xFFFFFFFF), m.OKAY)
        self.assertEqual(engine.host_read(m.qreg(3, m.Q_CTRL)), (1, m.OKAY))
        self.assertEqual(engine.host_write(m.qreg(3, m.Q_CTRL), 1, strb=0x1), m.SLVERR)
        self.assertEqual(engine.host_write(m.qreg(3, m.Q_SQ_SIZE), 0x10002), m.SLVERR)
        self.assertEqual(engine.host_read(m.REG_VERSION + 3), (m.VERSION_VALUE, m.OKAY))
        self.assertEqual(engine.rot_write(m.ROT_QUEUE_OWNER + 12, 0x55), m.SLVERR)
        self.assertEqual(engine.host_read(0x1800), (0, m.DECERR))


class QueueTest(unittest.TestCase):
    def test_ring_wrap_and_phase(self):
        engine = m.Engine()
        engine.settle_sweep()
        memory = engine.memory
        engine.host_write(m.qreg(1, m.Q_SQ_BASE_LO), 0x4000)
        engine.host_write(m.qreg(1, m.Q_CQ_BASE_LO), 0x8000)
        engine.host_write(m.qreg(1, m.Q_SQ_SIZE), 3)
        engine.host_write(m.qreg(1, m.Q_CQ_SIZE), 2)
        self.assertEqual(engine.host_read(m.qreg(1, m.Q_CQ_TAIL)), (0, m.OKAY))
        engine.host_write(m.qreg(1, m.Q_CTRL), 1)
        self.assertEqual(engine.host_read(m.qreg(1, m.Q_CQ_TAIL)), (1 << 16, m.OKAY))
        modulus = 0xF1 << 120 | 1
        phases = []
        for index in range(4):
            slot = index % 3
            memory.write(0x100 * index + 0x10000,
                         m.to_bytes(index, 16) + m.to_bytes(1, 16) + m.to_bytes(modulus, 16))
            memory.write(0x4000 + 64 * slot,
                         m.Descriptor(m.OP_MODADD, 16, 16, 0x100 * index + 0x10000, 0x30000).pack())
            self.assertEqual(engine.host_write(m.qreg(1, m.Q_SQ_TAIL), (slot + 1) % 3), m.OKAY)
            record = engine.settle()[0]
            phases.append(record.phase)
            self.assertEqual(engine.settle(), [])
            engine.host_write(m.qreg(1, m.Q_CQ_HEAD), engine.queues[1].cq_tail)
        self.assertEqual(phases, [1, 1, 0, 0])

    def test_record_error_drops_later_records(self):
        engine = m.Engine()
        engine.settle_sweep()
        engine.host_write(m.qreg(2, m.Q_SQ_BASE_LO), 0x4000)
        engine.host_write(m.qreg(2, m.Q_CQ_BASE_LO), 0x8000)
        engine.host_write(m.qreg(2, m.Q_SQ_SIZE), 8)
        engine.host_write(m.qreg(2, m.Q_CQ_SIZE), 8)
        engine.host_write(m.qreg(2, m.Q_CTRL), 1)
        engine.memory.errors.append(m.ErrorRange("WR", 0x8000, 0x8010, m.DECERR))
        for index in range(3):
            engine.memory.write(0x4000 + 64 * index, m.Descriptor(m.OP_MODADD, 16, 16, 0x10000, 0x20000).pack())
        engine.memory.write(0x10000, m.to_bytes(1, 16) + m.to_bytes(2, 16) + m.to_bytes(7, 16))
        engine.host_write(m.qreg(2, m.Q_SQ_TAIL), 3)
        records = engine.settle({2: 2})
        self.assertEqual([r.written for r in records], [False, False])
        queue = engine.queues[2]
        self.assertEqual((queue.state, queue.drop_count, queue.sq_head), (m.QS_ERROR, 1, 2))
        self.assertEqual((queue.job_count, queue.err_count), (2, 0))
        self.assertEqual(queue.error, 0x80000000 | m.ST_WRITE_ERROR)


class IndependentCheckTest(unittest.TestCase):
    """Results of the model compared with the cryptography package and OpenSSL."""

    def setUp(self):
        self.rng = random.Random(SEED + 1)
        self.engine = m.Engine()

    def test_dh_shared_secret(self):
        # A prime with a 160-bit subgroup, so the package accepts the group.
        order = nums.random_prime(self.rng, 160)
        while True:
            cofactor = self.rng.getrandbits(512 - 160) | (1 << (511 - 160))
            prime = 2 * cofactor * order + 1
            if prime.bit_length() == 512 and nums.is_probable_prime(prime, self.rng):
                break
        generator = pow(2, (prime - 1) // order, prime)
        numbers = dh.DHParameterNumbers(prime, generator, order)
        for _ in range(3):
            private_value = self.rng.randrange(2, order)
            peer_value = pow(generator, self.rng.randrange(2, order), prime)
            own = dh.DHPrivateNumbers(private_value, dh.DHPublicNumbers(pow(generator, private_value, prime), numbers))
            peer = dh.DHPublicNumbers(peer_value, numbers).public_key()
            shared = int.from_bytes(own.private_key().exchange(peer), "big")
            operands = [m.to_bytes(peer_value, 64), m.to_bytes(private_value, 20), m.to_bytes(prime, 64)]
            self.assertEqual(run_job(self.engine, m.OP_DH, 64, 20, operands), (m.ST_OK, shared))

    def test_primes_with_openssl(self):
        for bits in (128, 256, 512):
            prime = nums.random_prime(self.rng, bits)
            answer = subprocess.run(["openssl", "prime", "-hex", "%x" % prime], capture_output=True, text=True,
                                    check=True).stdout
            self.assertIn("is prime", answer)

    def test_raw_rsa_with_openssl(self):
        p = nums.random_prime(self.rng, 512)
        q = nums.random_prime(self.rng, 512)
        n, e = p * q, 65537
        d = pow(e, -1, (p - 1) * (q - 1))
        key = rsa.RSAPrivateNumbers(p, q, d, d % (p - 1), d % (q - 1), pow(q, -1, p),
                                    rsa.RSAPublicNumbers(e, n)).private_key()
        message = self.rng.randrange(n)
        with tempfile.TemporaryDirectory() as folder:
            key_path = os.path.join(folder, "key.pem")
            with open(key_path, "wb") as handle:
                handle.write(key.private_bytes(serialization.Encoding.PEM, serialization.PrivateFormat.PKCS8,
                                               serialization.NoEncryption()))
            message_path = os.path.join(folder, "message.bin")
            with open(message_path, "wb") as handle:
                handle.write(m.to_bytes(message, 128))
            outputs = {}
            for action in ("-encrypt", "-decrypt"):
                outputs[action] = int.from_bytes(subprocess.run(
                    ["openssl", "pkeyutl", action, "-inkey", key_path, "-pkeyopt", "rsa_padding_mode:none",
                     "-in", message_path], capture_output=True, check=True).stdout, "big")
        for exponent, action in ((e, "-encrypt"), (d, "-decrypt")):
            e_bytes = (exponent.bit_length() + 7) // 8
            operands = [m.to_bytes(message, 128), m.to_bytes(exponent, e_bytes), m.to_bytes(n, 128)]
            self.assertEqual(run_job(self.engine, m.OP_MODEXP, 128, e_bytes, operands), (m.ST_OK, outputs[action]))


if __name__ == "__main__":
    unittest.main()
