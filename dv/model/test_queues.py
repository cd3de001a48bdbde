# =============================================================================
# test_queues.py : self-test of the model's slot, owner-tag and timer rules
# =============================================================================

import random
import unittest

from cryptography.hazmat.primitives.asymmetric import rsa

import ipk_model as m
import ipk_numbers as nums

SEED = 7101


def load_slot(engine, slot, owner, policy, key, n_bytes, slot_type=0):
    engine.rot_write(m.ROT_SLOT_SEL, slot)
    assert engine.rot_write(m.ROT_SLOT_CMD, m.CMD_LOAD) == m.OKAY
    engine.rot_write(m.ROT_SLOT_TYPE, slot_type)
    engine.rot_write(m.ROT_SLOT_BITS, 8 * n_bytes)
    engine.rot_write(m.ROT_SLOT_OWNER, owner)
    engine.rot_write(m.ROT_SLOT_POLICY, policy)
    for name, (base, words) in m.RSA_SLOT_FIELDS.items():
        engine.rot_write(m.ROT_SLOT_ADDR, base)
        for index in range(words):
            word = key[name] >> (64 * index) & (2 ** 64 - 1)
            engine.rot_write(m.ROT_SLOT_DATA_LO, word & 0xFFFFFFFF)
            assert engine.rot_write(m.ROT_SLOT_DATA_HI, word >> 32) == m.OKAY
    assert engine.rot_write(m.ROT_SLOT_CMD, m.CMD_LOCK) == m.OKAY


class SlotTest(unittest.TestCase):
    N_BYTES = 64

    def setUp(self):
        rng = random.Random(SEED + 1)
        p, q = nums.random_prime(rng, 256), nums.random_prime(rng, 256)
        e = 65537
        d = pow(e, -1, (p - 1) * (q - 1))
        self.key = {"p": p, "q": q, "dp": rsa.rsa_crt_dmp1(d, p), "dq": rsa.rsa_crt_dmq1(d, q),
                    "qinv": rsa.rsa_crt_iqmp(p, q), "e": e}
        self.modulus = p * q
        self.private_exponent = d
        self.message = rng.randrange(self.modulus)
        self.engine = m.Engine(supported=m.SUPPORTED | {m.OP_RSA_CRT})
        self.engine.settle_sweep()
        self.engine.rot_write(m.ROT_QUEUE_OWNER, 0xA1)
        for offset, value in ((m.Q_SQ_BASE_LO, 0x1000), (m.Q_CQ_BASE_LO, 0x2000), (m.Q_SQ_SIZE, 8),
                              (m.Q_CQ_SIZE, 8), (m.Q_CTRL, 1)):
            self.engine.host_write(m.qreg(0, offset), value)
        self.tail = 0

    def run_slot_job(self, slot, n_bytes=None, flags=m.FLAG_KEY_SLOT):
        n_bytes = n_bytes or self.N_BYTES
        src, dst = 0x10000 + 0x1000 * self.tail, 0x80000 + 0x1000 * self.tail
        self.engine.memory.write(src, m.to_bytes(self.message % 2 ** (8 * n_bytes), n_bytes))
        desc = m.Descriptor(m.OP_RSA_CRT, n_bytes, 0, src, dst, flags=flags, slot=slot)
        self.engine.memory.write(0x1000 + 64 * self.tail, desc.pack())
        self.tail += 1
        self.engine.host_write(m.qreg(0, m.Q_SQ_TAIL), self.tail)
        return self.engine.settle()[0]

    def recover(self):
        self.engine.host_write(m.qreg(0, m.Q_CTRL), 0)
        self.engine.host_write(m.qreg(0, m.Q_CTRL), 1)
        self.tail = 0

    def test_slot_job_matches_private_exponent(self):
        load_slot(self.engine, 1, 0xA1, 0x2, self.key, self.N_BYTES)
        record = self.run_slot_job(1)
        self.assertEqual(record.status, m.ST_OK)
        self.assertEqual(m.from_bytes(record.result), pow(self.message, self.private_exponent, self.modulus))

    def test_key_access_rules(self):
        load_slot(self.engine, 1, 0xB2, 0x2, self.key, self.N_BYTES)
        load_slot(self.engine, 2, 0xA1, 0x1, self.key, self.N_BYTES)
        load_slot(self.engine, 3, 0xA1, 0x2, self.key, self.N_BYTES, slot_type=1)
        load_slot(self.engine, 4, 0xA1, 0x2, self.key, self.N_BYTES)
        cases = ((1, self.N_BYTES), (2, self.N_BYTES), (3, self.N_BYTES), (4, 48), (5, self.N_BYTES))
        for slot, n_bytes in cases:
            record = self.run_slot_job(slot, n_bytes)
            self.assertEqual(record.status, m.ST_KEY_ACCESS, slot)
            self.assertEqual(record.result_bytes, 0)
            self.assertEqual(self.engine.host_read(m.qreg(0, m.Q_STATE))[0], m.QS_ERROR)
            self.assertEqual(self.engine.host_read(m.qreg(0, m.Q_ERROR))[0], 0x80000000 | m.ST_KEY_ACCESS)
            self.recover()
        self.engine.rot_write(m.ROT_SLOT_SEL, 4)
        self.engine.rot_write(m.ROT_SLOT_CMD, m.CMD_ZEROIZE)
        self.assertEqual(self.run_slot_job(4).status, m.ST_KEY_ACCESS)

    def test_unsupported_before_key_access(self):
        engine = m.Engine()
        self.engine.supported = engine.supported
        self.assertEqual(self.run_slot_job(1).status, m.ST_UNSUPPORTED)
        self.assertEqual(self.run_slot_job(1, flags=m.FLAG_KEY_SLOT | m.FLAG_GEN_POINT).status, m.ST_MALFORMED)

    def test_owner_tag_write(self):
        self.assertEqual(self.engine.rot_write(m.ROT_QUEUE_OWNER, 0xB2), m.SLVERR)
        self.engine.host_write(m.qreg(0, m.Q_SQ_TAIL), 3)
        self.engine.host_write(m.qreg(0, m.Q_CTRL), 0)
        self.assertEqual(self.engine.rot_write(m.ROT_QUEUE_OWNER, 0xB2, strb=0x3), m.SLVERR)
        self.assertEqual(self.engine.rot_write(m.ROT_QUEUE_OWNER, 0xB2), m.OKAY)
        self.assertEqual(self.engine.host_read(m.qreg(0, m.Q_OWNER_TAG))[0], 0xB2)
        self.assertEqual(self.engine.host_read(m.qreg(0, m.Q_SQ_TAIL))[0], 0)
        self.assertEqual(self.engine.host_read(m.qreg(0, m.Q_CQ_TAIL))[0], 1 << 16)


class InterruptTest(unittest.TestCase):
    def setUp(self):
        self.engine = m.Engine()
        self.engine.settle_sweep()
        for offset, value in ((m.Q_SQ_BASE_LO, 0x1000), (m.Q_CQ_BASE_LO, 0x2000), (m.Q_SQ_SIZE, 8),
                              (m.Q_CQ_SIZE, 8), (m.Q_IRQ_TIMER, 1000), (m.Q_CTRL, 1)):
            self.engine.host_write(m.qreg(0, offset), value)
        self.tail = 0

    def post(self, count, hold=None):
        for _ in range(count):
            src = 0x10000 + 0x100 * self.tail
            self.engine.memory.write(src, m.to_bytes(1, 16) * 2 + m.to_bytes(7, 16))
            desc = m.Descriptor(m.OP_MODADD, 16, 16, src, 0x40000)
            self.engine.memory.write(0x1000 + 64 * self.tail, desc.pack())
            self.tail += 1
        self.engine.host_write(m.qreg(0, m.Q_SQ_TAIL), self.tail)
        return self.engine.settle(hold=hold)

    def read(self, offset):
        return self.engine.host_read(m.qreg(0, offset))[0]

    def level(self):
        return self.engine.irq_status() & 1, self.engine.irq_known() & 1

    def test_timer_restarts_on_partial_acknowledgement(self):
        self.post(3)
        self.assertEqual(self.level(), (0, 0))
        self.engine.elapse(1000)
        self.assertEqual(self.level(), (1, 1))
        self.engine.host_write(m.qreg(0, m.Q_CQ_HEAD), 1)
        self.assertEqual(self.level(), (0, 1))
        self.engine.elapse(400)
        self.assertEqual(self.level(), (0, 1))
        self.engine.elapse(600)
        self.assertEqual(self.level(), (1, 1))
        self.engine.host_write(m.qreg(0, m.Q_CQ_HEAD), 3)
        self.assertEqual(self.level(), (0, 1))

    def test_timer_keeps_running_across_later_records(self):
        self.post(1)
        self.engine.elapse(600)
        self.post(1)
        self.engine.elapse(400)
        self.assertEqual(self.level(), (1, 1))

    def test_count_threshold(self):
        self.engine.host_write(m.qreg(0, m.Q_IRQ_TIMER), 0)
        self.engine.host_write(m.qreg(0, m.Q_IRQ_COUNT), 2)
        self.post(1)
        self.assertEqual(self.level(), (0, 1))
        self.post(1)
        self.assertEqual(self.level(), (1, 1))
        self.engine.host_write(m.qreg(0, m.Q_CQ_HEAD), 1)
        self.assertEqual(self.level(), (0, 1))

    def test_head_past_record_awaiting_response(self):
        self.engine.host_write(m.qreg(0, m.Q_IRQ_COUNT), 1)
        (record,) = self.post(1, hold=0)
        self.assertTrue(record.written)
        self.assertEqual(self.read(m.Q_CQ_TAIL), 1 << 16 | 0)
        self.assertEqual(self.level(), (0, 1))
        self.assertEqual(self.engine.host_write(m.qreg(0, m.Q_CQ_HEAD), 1), m.OKAY)
        self.assertEqual(self.level(), (0, 1))
        self.engine.elapse(2000)
        self.assertIs(self.engine.respond(0), record)
        self.assertEqual(self.read(m.Q_CQ_TAIL), 1 << 16 | 1)
        self.assertEqual(self.read(m.Q_CQ_HEAD), 1)
        self.assertEqual(self.read(m.Q_JOB_COUNT), 1)
        self.engine.elapse(2000)
        self.assertEqual(self.level(), (0, 1))

        # A later record counts and starts the timer as usual
        self.post(1)
        self.assertEqual(self.level(), (1, 1))
        self.engine.host_write(m.qreg(0, m.Q_CQ_HEAD), 2)
        self.assertEqual(self.level(), (0, 1))

        # A head at the tail leaves the record to count once it is written
        self.post(1, hold=0)
        self.engine.host_write(m.qreg(0, m.Q_CQ_HEAD), 2)
        self.assertEqual(self.level(), (0, 1))
        self.engine.respond(0)
        self.assertEqual(self.level(), (1, 1))
        self.engine.host_write(m.qreg(0, m.Q_IRQ_COUNT), 0)
        self.engine.elapse(1000)
        self.assertEqual(self.level(), (1, 1))

    def test_head_past_failed_record(self):
        self.engine.host_write(m.qreg(0, m.Q_IRQ_COUNT), 1)
        self.engine.memory.errors.append(m.ErrorRange("WR", 0x2000, 0x2010, m.SLVERR))
        (record,) = self.post(1, hold=0)
        self.assertFalse(record.written)
        self.engine.host_write(m.qreg(0, m.Q_CQ_HEAD), 1)
        self.engine.respond(0)
        self.engine.elapse(2000)
        self.assertEqual(self.level(), (0, 1))
        self.assertEqual(self.read(m.Q_STATE), m.QS_ERROR)
        self.assertEqual(self.read(m.Q_ERROR), 0x80000000 | m.ST_WRITE_ERROR)
        self.engine.memory.errors = []
        self.engine.queues[0].granted = 1
        (dropped,) = self.post(1)
        self.assertFalse(dropped.written)
        self.assertEqual(self.read(m.Q_DROP_COUNT), 1)
        self.assertEqual(self.read(m.Q_JOB_COUNT), 2)
        self.assertEqual(self.level(), (0, 1))

    def test_failed_record_not_counted(self):
        self.engine.host_write(m.qreg(0, m.Q_IRQ_COUNT), 1)
        self.post(1)
        self.engine.host_write(m.qreg(0, m.Q_CQ_HEAD), 1)
        self.engine.memory.errors.append(m.ErrorRange("WR", 0x2010, 0x2020, m.SLVERR))
        (record,) = self.post(1)
        self.assertFalse(record.written)
        self.engine.elapse(2000)
        self.assertEqual(self.level(), (0, 1))

        # A head at the failed record's index starts no timer
        self.engine.host_write(m.qreg(0, m.Q_IRQ_COUNT), 0)
        self.engine.host_write(m.qreg(0, m.Q_CQ_HEAD), 1)
        self.engine.elapse(2000)
        self.assertEqual(self.level(), (0, 1))

        # A head behind it leaves the written record to count
        self.engine.host_write(m.qreg(0, m.Q_IRQ_COUNT), 1)
        self.engine.host_write(m.qreg(0, m.Q_CQ_HEAD), 0)
        self.assertEqual(self.level(), (1, 1))
