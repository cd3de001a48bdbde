# =============================================================================
# gen_top_queues.py : multi-queue, isolation and interrupt scripts
# =============================================================================

import ipk_model as m
import ipk_numbers as nums
from ipk_script import POLL_TIMEOUT

TENANT_A = 0x00A1
TENANT_B = 0x00B2
MIXED_LENGTHS = (16, 17, 24, 32, 40, 64)
WINDOW_SKIP = 8


# -----------------------------------------------------------------------------
# Job helpers
# -----------------------------------------------------------------------------
def be(value, length):
    return m.to_bytes(value, length)


def arith_job(script, queue, opcode, n_bytes, src=None, dst=None):
    rng = script.rng
    modulus = nums.random_odd_modulus(rng, 8 * n_bytes)
    if opcode == m.OP_MODRED:
        e_bytes = rng.randint(1, 2 * n_bytes)
        operands = [be(rng.getrandbits(8 * e_bytes), e_bytes), be(modulus, n_bytes)]
        return script.job(queue, opcode, n_bytes, e_bytes, operands, src=src, dst=dst)
    operands = [be(nums.random_below(rng, modulus), n_bytes), be(nums.random_below(rng, modulus), n_bytes),
                be(modulus, n_bytes)]
    return script.job(queue, opcode, n_bytes, n_bytes, operands, src=src, dst=dst)


def exp_job(script, queue, opcode, n_bytes, e_bytes, modulus=None):
    rng = script.rng
    modulus = modulus or nums.random_odd_modulus(rng, 8 * n_bytes)
    exponent = rng.getrandbits(8 * e_bytes)
    operands = [be(nums.random_below(rng, modulus), n_bytes), be(exponent, e_bytes), be(modulus, n_bytes)]
    return script.job(queue, opcode, n_bytes, e_bytes, operands)


def short_job(script, queue):
    return arith_job(script, queue, script.rng.choice((m.OP_MODADD, m.OP_MODSUB, m.OP_MODMUL)), 16)


def long_job(script, queue, n_bytes=64, e_bytes=24):
    """A public MODEXP of some tens of thousands of cycles."""
    return exp_job(script, queue, m.OP_MODEXP, n_bytes, e_bytes)


def mixed_job(script, queue, dh_primes):
    rng = script.rng
    opcode = rng.choice((m.OP_MODEXP, m.OP_DH, m.OP_MODMUL, m.OP_MODADD, m.OP_MODSUB, m.OP_MODRED,
                         m.OP_MODMUL, m.OP_MODADD))
    if opcode == m.OP_DH:
        return exp_job(script, queue, opcode, 16, rng.randint(1, 16), rng.choice(dh_primes))
    n_bytes = rng.choice(MIXED_LENGTHS)
    if opcode == m.OP_MODEXP:
        return exp_job(script, queue, opcode, n_bytes, rng.randint(1, 4))
    return arith_job(script, queue, opcode, n_bytes)


def setup_logged(script, queue, sq_size, cq_size, weight=1):
    script.setup_queue(queue, sq_size=sq_size, cq_size=cq_size, weight=weight)
    script.emit("FETCH_RING", queue, "%016x" % script.engine.queues[queue].sq_base, 64 * sq_size)


def free_slots(script, queue):
    """Descriptors the queue can take before its submission or completion
    ring is full, given what software has posted and acknowledged."""
    state = script.engine.queues[queue]
    posted = (script.sw_tail.get(queue, 0) - state.sq_head) % state.sq_size
    records = (state.cq_tail - state.cq_head) % state.cq_size
    return min(state.sq_size - 1 - posted, state.cq_size - 1 - records)


def check_irq(script):
    script.host_rd(m.REG_IRQ_STATUS)
    script.emit("CHECK_IRQ", "%04x" % (script.engine.irq_known() & 0xFFFF),
                "%04x" % (script.engine.irq_status() & script.engine.irq_known() & 0xFFFF))


def check_queues(script, queues):
    for queue in queues:
        script.check_queue(queue)


# -----------------------------------------------------------------------------
# Sixteen queues
# -----------------------------------------------------------------------------
def test_queues_mixed(script, rounds):
    """All sixteen queues with rings of 2 to 64 entries and weights up to 255
    take mixed jobs on both threads. Each round posts what every ring can
    hold, so the small rings wrap several times."""
    script.start()
    rng = script.rng
    dh_primes = [nums.random_prime(rng, 128) for _ in range(3)]
    sizes = (2, 3, 2, 3, 4, 5, 8, 2, 3, 16, 7, 3, 2, 64, 6, 3)
    for queue in range(m.NUM_QUEUES):
        script.setup_queue(queue, sq_size=sizes[queue], cq_size=sizes[(queue + 5) % 16],
                           weight=rng.choice((1, 2, 3, 7, 64, 255)))
    for round_index in range(rounds):
        script.comment("round %d" % round_index)
        for queue in rng.sample(range(m.NUM_QUEUES), m.NUM_QUEUES):
            room = free_slots(script, queue)
            for _ in range(rng.randint(1, min(room, 4))):
                mixed_job(script, queue, dh_primes)
            script.doorbell(queue)
        script.complete()
        for queue in range(m.NUM_QUEUES):
            script.ack(queue)
    check_queues(script, range(m.NUM_QUEUES))


def bulk_jobs(script, queue, count):
    """Jobs that share one input and one output buffer, so that long runs
    keep their scripts short. Their results are equal and not checked."""
    first = arith_job(script, queue, m.OP_MODADD, 16)
    for _ in range(count - 1):
        desc = m.Descriptor(opcode=m.OP_MODADD, n_bytes=16, e_bytes=16, src=first.src, dst=first.dst)
        script.post(queue, desc)


def test_queues_wrr(script, weights, rounds, sizes=None):
    """Every queue holds more descriptors than the window takes from it, so
    all sixteen stay eligible while the first fetches are counted. A queue of
    weight w must get within 2w of its share, the most that two partial
    rounds at the ends of the window can move it."""
    script.start()
    total_weight = sum(weights)
    window = rounds * total_weight
    for queue, weight in enumerate(weights):
        need = (window + WINDOW_SKIP) * weight // total_weight + 4 * weight + 4
        size = sizes.get(queue, need + 1) if sizes else need + 1
        setup_logged(script, queue, size, size, weight)
        bulk_jobs(script, queue, need)
    script.emit("FETCH_CLEAR")
    for queue in range(len(weights)):
        script.doorbell(queue)
    script.complete(check_result=False)
    script.comment("shares of the window after the first %d fetches" % WINDOW_SKIP)
    for queue, weight in enumerate(weights):
        share = window * weight / total_weight
        low = max(0, int(share - 2 * weight))
        high = int(share + 2 * weight + 0.999)
        script.emit("CHECK_FETCH_SHARE", WINDOW_SKIP, window, queue, low, high)
    check_queues(script, range(len(weights)))


def test_queues_wrr_long(script, weights, rounds):
    """The long window, then the ring of 4,096 entries goes round once more."""
    test_queues_wrr(script, weights, rounds, sizes={0: 4096})
    script.comment("queue 0 wraps its rings of 4,096 entries")
    for queue in range(len(weights)):
        script.ack(queue)
    bulk_jobs(script, 0, 4096 - script.engine.queues[0].sq_head + 8)
    script.doorbell(0)
    script.complete(check_result=False)
    script.check_queue(0)


def test_ring_wrap(script, size=4096, batch=1024, extra=8):
    """Both rings of queue 0 hold the most entries allowed and go round once.
    Each batch starts with a MODRED whose result is checked. The rest of the
    batch are MODREDs of an even modulus that share one buffer and end after
    their load, to keep the run short. Software acknowledges a batch before
    posting the next."""
    script.start()
    script.setup_queue(0, sq_size=size, cq_size=size)
    rng = script.rng
    remaining = size + extra
    while remaining:
        count = min(batch, remaining)
        arith_job(script, 0, m.OP_MODRED, 16)
        even = script.job(0, m.OP_MODRED, 16, 1, [be(rng.getrandbits(8), 1),
                                                  be(nums.random_odd_modulus(rng, 128) - 1, 16)])
        for _ in range(count - 2):
            script.post(0, m.Descriptor(opcode=m.OP_MODRED, n_bytes=16, e_bytes=1, src=even.src, dst=even.dst))
        script.doorbell(0)
        script.complete()
        script.ack(0)
        script.host_rd(m.qreg(0, m.Q_CQ_TAIL))
        remaining -= count
    script.check_queue(0)


# -----------------------------------------------------------------------------
# Queue errors beside running queues
# -----------------------------------------------------------------------------
def test_queues_error(script):
    script.start()
    rng = script.rng
    for queue in range(m.NUM_QUEUES):
        script.setup_queue(queue, sq_size=8, cq_size=8, weight=2 if queue == 12 else rng.randint(1, 4))
    script.comment("queue 12: a long job whose record write fails, then a short one that is dropped")
    long_job(script, 12, 64, 32)
    short_job(script, 12)
    cq_base = script.engine.queues[12].cq_base
    script.err_inject("WR", cq_base, cq_base + 16, m.DECERR)
    script.doorbell(12)
    for queue in range(m.NUM_QUEUES):
        if queue == 12:
            continue
        for _ in range(2):
            short_job(script, queue)
        if queue == 5:
            script.comment("queue 5: a malformed descriptor last")
            desc = arith_job(script, 5, m.OP_MODADD, 16)
            desc.reserved_words = (0, 0, 1, 0, 0)
            script.mem(script.engine.queues[5].sq_base + 64 * 2, desc.pack())
        elif queue == 9:
            script.comment("queue 9: an operand read error last")
            desc = arith_job(script, 9, m.OP_MODMUL, 64)
            script.err_inject("RD", desc.src + 70, desc.src + 80, m.SLVERR)
        else:
            short_job(script, queue)
        script.doorbell(queue)
    script.check_dropped(script.complete(together={12: 2}))
    check_queues(script, range(m.NUM_QUEUES))
    script.err_clear()

    script.comment("recovery by disable and enable")
    for queue in (5, 9, 12):
        script.enable(queue, 0)
        script.wait_state(queue, m.QS_DISABLED)
        script.enable(queue, 1)
        script.check_queue(queue)
    for queue in range(m.NUM_QUEUES):
        short_job(script, queue)
        script.doorbell(queue)
    script.complete()
    check_queues(script, (5, 9, 12))

    script.comment("DRAINING with jobs in flight on both threads while other queues wait")
    for queue in range(m.NUM_QUEUES):
        script.ack(queue)
    long_job(script, 3)
    long_job(script, 4)
    script.doorbell(3)
    script.doorbell(4)
    script.wait_busy(0x6)
    script.engine.grant(3)
    script.engine.grant(4)
    script.enable(3, 0)
    script.host_rd(m.qreg(3, m.Q_STATE))
    short_job(script, 3)
    script.doorbell(3)
    script.host_wr(m.qreg(3, m.Q_SQ_SIZE), 4)
    script.rot_wr(m.ROT_QUEUE_OWNER + 4 * 3, TENANT_A)
    for queue in (6, 7, 8):
        short_job(script, queue)
        script.doorbell(queue)
    script.enable(4, 0)
    script.host_rd(m.qreg(4, m.Q_STATE))
    script.complete()
    script.wait_state(3, m.QS_DISABLED)
    script.wait_state(4, m.QS_DISABLED)
    check_queues(script, (3, 4, 6, 7, 8))


def test_queues_drain_load(script):
    """CTRL.ENABLE = 0 while a job is still in fetch or load, on a fresh
    queue and on queues that have written records before."""
    script.start()
    for queue, earlier, delay in ((0, 0, 0), (1, 1, 0), (2, 2, 200), (3, 1, 400), (4, 3, 1000)):
        script.comment("queue %d: %d earlier records, disabled %d cycles into the job" % (queue, earlier, delay))
        script.setup_queue(queue, sq_size=8, cq_size=8)
        if earlier:
            for _ in range(earlier):
                short_job(script, queue)
            script.doorbell(queue)
            script.complete()
        long_job(script, queue, 64, 16)
        script.doorbell(queue)
        script.wait_any_busy()
        script.idle(delay)
        script.engine.grant(queue)
        script.enable(queue, 0)
        script.host_rd(m.qreg(queue, m.Q_STATE))
        script.rot_wr(m.ROT_QUEUE_OWNER + 4 * queue, TENANT_A)
        script.complete()
        script.wait_state(queue, m.QS_DISABLED)
        script.check_queue(queue)


# -----------------------------------------------------------------------------
# Tenant isolation
# -----------------------------------------------------------------------------
def rsa_key(rng, n_bytes):
    bits = 4 * n_bytes
    while True:
        p = nums.random_prime(rng, bits)
        q = nums.random_prime(rng, bits)
        e = 65537
        phi = (p - 1) * (q - 1)
        if p != q and phi % e:
            d = pow(e, -1, phi)
            return {"p": p, "q": q, "e": e, "dp": d % (p - 1), "dq": d % (q - 1), "qinv": pow(q, -1, p)}


def load_rsa_slot(script, slot, owner, policy, key, n_bytes):
    script.rot_wr(m.ROT_SLOT_SEL, slot)
    script.rot_wr(m.ROT_SLOT_CMD, m.CMD_LOAD)
    script.rot_wr(m.ROT_SLOT_TYPE, 0)
    script.rot_wr(m.ROT_SLOT_BITS, (key["e"].bit_length() << 16) | (8 * n_bytes))
    script.rot_wr(m.ROT_SLOT_OWNER, owner)
    script.rot_wr(m.ROT_SLOT_POLICY, policy)
    for name, (base, words) in m.RSA_SLOT_FIELDS.items():
        value = key[name]
        script.rot_wr(m.ROT_SLOT_ADDR, base)
        for index in range(min(words, (value.bit_length() + 63) // 64)):
            word = value >> (64 * index) & (2 ** 64 - 1)
            script.rot_wr(m.ROT_SLOT_DATA_LO, word & 0xFFFFFFFF)
            script.rot_wr(m.ROT_SLOT_DATA_HI, word >> 32)
    script.rot_wr(m.ROT_SLOT_CMD, m.CMD_LOCK)
    script.rot_poll(m.ROT_SLOT_STATUS, 0x7, "EQ", m.SS_READY, POLL_TIMEOUT)


def slot_job(script, queue, slot, n_bytes, key):
    message = nums.random_below(script.rng, key["p"] * key["q"])
    return script.job(queue, m.OP_RSA_CRT, n_bytes, 0, [be(message, n_bytes)], flags=m.FLAG_KEY_SLOT, slot=slot)


def bystanders(script, queues):
    for queue in queues:
        script.ack(queue)
        short_job(script, queue)
        arith_job(script, queue, m.OP_MODMUL, 64)
        script.doorbell(queue)


def recover(script, queue):
    script.enable(queue, 0)
    script.wait_state(queue, m.QS_DISABLED)
    script.enable(queue, 1)


def test_isolation(script):
    """Slot jobs follow the full job table, so RSA_CRT is computed here even
    where the engine does not build it yet."""
    script.engine.supported.add(m.OP_RSA_CRT)
    script.start()
    rng = script.rng
    n_bytes = 64
    keys = [rsa_key(rng, n_bytes) for _ in range(4)]
    rsa_policy = 1 << m.POLICY_BIT[m.OP_RSA_CRT]
    load_rsa_slot(script, 1, TENANT_A, rsa_policy, keys[0], n_bytes)
    load_rsa_slot(script, 2, TENANT_B, rsa_policy, keys[1], n_bytes)
    load_rsa_slot(script, 3, TENANT_A, 1 << m.POLICY_BIT[m.OP_DH], keys[2], n_bytes)
    load_rsa_slot(script, 4, TENANT_A, rsa_policy, keys[3], n_bytes)
    for queue, tag in ((1, TENANT_A), (2, TENANT_B), (5, TENANT_A)):
        script.rot_wr(m.ROT_QUEUE_OWNER + 4 * queue, tag)
    for queue in range(1, 11):
        script.setup_queue(queue, sq_size=8, cq_size=8)
    others = (8, 9, 10)

    script.comment("tenant A signs with its own slot, tenant B with its own")
    slot_job(script, 1, 1, n_bytes, keys[0])
    slot_job(script, 2, 2, n_bytes, keys[1])
    script.doorbell(1)
    script.doorbell(2)
    bystanders(script, others)
    script.complete()

    script.comment("tenant A names tenant B's slot")
    slot_job(script, 1, 2, n_bytes, keys[1])
    script.doorbell(1)
    bystanders(script, others)
    script.complete()
    check_queues(script, (1, 2) + others)
    recover(script, 1)

    script.comment("a slot of tenant A without the RSA_CRT policy bit")
    slot_job(script, 1, 3, n_bytes, keys[2])
    script.doorbell(1)
    bystanders(script, others)
    script.complete()
    script.check_queue(1)
    recover(script, 1)

    script.comment("a tag written just before enable applies to the first job")
    script.rot_wr(m.ROT_QUEUE_OWNER + 4 * 6, TENANT_B)
    script.enable(6, 0)
    script.wait_state(6, m.QS_DISABLED)
    script.rot_wr(m.ROT_QUEUE_OWNER + 4 * 6, TENANT_B)
    script.enable(6, 1)
    slot_job(script, 6, 2, n_bytes, keys[1])
    script.doorbell(6)
    bystanders(script, others)
    script.complete()
    check_queues(script, (6,))

    script.comment("zeroize of a slot that a waiting job names, both threads busy")
    long_job(script, 3)
    long_job(script, 4)
    script.doorbell(3)
    script.doorbell(4)
    script.wait_busy(0x6)
    slot_job(script, 5, 4, n_bytes, keys[3])
    script.doorbell(5)
    script.rot_wr(m.ROT_SLOT_SEL, 4)
    script.rot_wr(m.ROT_SLOT_CMD, m.CMD_ZEROIZE)
    bystanders(script, others)
    script.complete()
    script.rot_poll(m.ROT_SLOT_STATUS, 0x7, "EQ", m.SS_EMPTY, POLL_TIMEOUT)
    check_queues(script, (3, 4, 5) + others)

    script.comment("tenant A's other slot still serves it after recovery")
    recover(script, 5)
    slot_job(script, 5, 1, n_bytes, keys[0])
    script.doorbell(5)
    script.complete()
    script.check_queue(5)

    script.comment("tag write refused while a job is in flight, accepted once the queue is idle")
    long_job(script, 2)
    script.doorbell(2)
    script.wait_any_busy()
    script.engine.grant(2)
    script.rot_wr(m.ROT_QUEUE_OWNER + 4 * 2, TENANT_A)
    script.enable(2, 0)
    script.rot_wr(m.ROT_QUEUE_OWNER + 4 * 2, TENANT_A)
    script.rot_rd(m.ROT_QUEUE_OWNER + 4 * 2)
    script.complete()
    script.wait_state(2, m.QS_DISABLED)
    script.rot_wr(m.ROT_QUEUE_OWNER + 4 * 2, TENANT_A)
    script.host_rd(m.qreg(2, m.Q_OWNER_TAG))
    script.check_queue(2)
    script.enable(2, 1)
    slot_job(script, 2, 1, n_bytes, keys[0])
    script.doorbell(2)
    bystanders(script, others)
    script.complete()
    check_queues(script, (2,) + others)


# -----------------------------------------------------------------------------
# Interrupts
# -----------------------------------------------------------------------------
def test_queues_irq(script):
    script.start()
    for queue in range(6):
        script.setup_queue(queue, sq_size=8, cq_size=8)
    settings = {0: (1, 0), 1: (3, 0), 2: (0, 300), 3: (2, 0), 4: (0, 4000), 5: (2, 0)}
    for queue, (count, timer) in settings.items():
        script.host_wr(m.qreg(queue, m.Q_IRQ_COUNT), count)
        script.host_wr(m.qreg(queue, m.Q_IRQ_TIMER), timer)

    script.comment("count and timer on several queues at once")
    for queue, jobs in ((0, 2), (1, 2), (2, 1), (3, 1), (4, 3)):
        for _ in range(jobs):
            short_job(script, queue)
        script.doorbell(queue)
    script.complete()
    check_irq(script)
    script.idle(4500)
    check_irq(script)
    short_job(script, 1)
    short_job(script, 3)
    script.doorbell(1)
    script.doorbell(3)
    script.complete()
    check_irq(script)

    script.comment("partial acknowledgements restart the timer and clear count interrupts")
    script.host_wr(m.qreg(4, m.Q_CQ_HEAD), 1)
    check_irq(script)
    script.idle(2000)
    check_irq(script)
    script.host_wr(m.qreg(1, m.Q_CQ_HEAD), 1)
    script.host_wr(m.qreg(0, m.Q_CQ_HEAD), 1)
    check_irq(script)
    script.idle(2500)
    check_irq(script)
    for queue in range(5):
        script.ack(queue)
        check_irq(script)

    script.comment("an acknowledgement racing a new record")
    short_job(script, 5)
    script.doorbell(5)
    script.complete()
    for delay in (0, 8, 16, 24, 40, 64):
        arith_job(script, 5, m.OP_MODMUL, 64)
        script.doorbell(5)
        script.emit("WAIT_BUS", "AW", POLL_TIMEOUT)
        script.idle(delay)
        script.ack(5)
        script.complete()
        check_irq(script)
    script.host_wr(m.qreg(5, m.Q_IRQ_TIMER), 100)
    script.idle(300)
    check_irq(script)
    script.ack(5)
    check_irq(script)
    script.emit("CHECK_IRQ", "ffff", "0000")

    script.comment("a record written while another waits leaves the timer running")
    script.host_wr(m.qreg(2, m.Q_IRQ_TIMER), 3000)
    short_job(script, 2)
    script.doorbell(2)
    script.complete()
    script.idle(2000)
    short_job(script, 2)
    script.doorbell(2)
    script.complete()
    script.idle(1500)
    check_irq(script)
    script.ack(2)
    check_irq(script)


# -----------------------------------------------------------------------------
# Acknowledgement ahead of a record's write response
# -----------------------------------------------------------------------------
# A write response 70 cycles after the last W beat gives software time to see
# a record and write CQ_HEAD before the engine takes the response.
EARLY_B_LATENCY = 70
EARLY_BUDGET = 96
EARLY_WINDOW = 96
IRQ_STEP = 12
IRQ_AFTER = 450


def watch_irq(script, cycles):
    """IRQ_STATUS and o_irq checked about every IRQ_STEP cycles, for at
    least the given cycles."""
    for _ in range(-(-cycles // IRQ_STEP)):
        check_irq(script)
        script.idle(IRQ_STEP)
    check_irq(script)


def wait_response(script):
    """Waits out a record's write response after WAIT_RECORD, whose own
    settling time is shorter. The model's timers do not count this wait,
    because a timer may start anywhere in it."""
    script.emit("IDLE", EARLY_B_LATENCY)


def early_start(script):
    script.start()
    script.emit("B_LATENCY", EARLY_B_LATENCY)
    script.host_wr(m.REG_BUS_BUDGET, EARLY_BUDGET)


def irq_settings(script, queue, count, timer):
    script.host_wr(m.qreg(queue, m.Q_IRQ_COUNT), count)
    script.host_wr(m.qreg(queue, m.Q_IRQ_TIMER), timer)


def early_ack(script, queue):
    """CQ_HEAD one past the held record in the cycle after its write beat,
    the ring registers while its response is outstanding, and the interrupt
    lines until the response has been taken."""
    script.ack_ahead(queue)
    script.host_rd(m.qreg(queue, m.Q_CQ_HEAD))
    script.host_rd(m.qreg(queue, m.Q_CQ_TAIL))
    watch_irq(script, EARLY_WINDOW)
    return script.respond(queue)


def test_cq_head_early(script):
    early_start(script)
    queue = 4
    script.setup_queue(queue, sq_size=8, cq_size=8)

    script.comment("the record acknowledged before its write response, timer threshold 150")
    irq_settings(script, queue, 0, 150)
    arith_job(script, queue, m.OP_MODADD, 16)
    script.doorbell(queue)
    script.complete(hold=queue)
    early_ack(script, queue)
    script.check_queue(queue)
    watch_irq(script, IRQ_AFTER)

    script.comment("the same with a count threshold of 1 and no timer")
    irq_settings(script, queue, 1, 0)
    arith_job(script, queue, m.OP_MODADD, 16)
    script.doorbell(queue)
    script.complete(hold=queue)
    early_ack(script, queue)
    script.check_queue(queue)
    watch_irq(script, IRQ_AFTER)

    script.comment("jobs back to back on four queues, each record acknowledged after its write beat")
    others = {9: (4, 0, 150), 15: (2, 1, 0), 0: (8, 2, 100)}
    for other, (cq_size, count, timer) in others.items():
        script.setup_queue(other, sq_size=8, cq_size=cq_size)
        irq_settings(script, other, count, timer)
    irq_settings(script, queue, 1, 150)
    order = [queue] + list(others)
    order = order * 7
    arith_job(script, order[0], m.OP_MODADD, 16)
    script.doorbell(order[0])
    script.complete(hold=order[0])
    for previous, current in zip(order, order[1:]):
        script.ack_ahead(previous)
        arith_job(script, current, script.rng.choice((m.OP_MODADD, m.OP_MODSUB, m.OP_MODMUL)), 16)
        script.doorbell(current)
        script.respond(previous)
        check_irq(script)
        script.complete(hold=current)
    early_ack(script, order[-1])
    check_queues(script, order[:4])
    watch_irq(script, IRQ_AFTER)

    script.comment("a record written later counts and starts the timer again")
    irq_settings(script, queue, 0, 150)
    arith_job(script, queue, m.OP_MODADD, 16)
    script.doorbell(queue)
    script.complete()
    wait_response(script)
    script.idle(400)
    check_irq(script)
    script.ack(queue)
    check_irq(script)
    check_queues(script, order[:4])


def test_cq_head_early_error(script):
    early_start(script)
    queue, bystander = 6, 11
    script.setup_queue(queue, sq_size=8, cq_size=8)
    script.setup_queue(bystander, sq_size=8, cq_size=8)
    irq_settings(script, queue, 1, 150)
    irq_settings(script, bystander, 1, 0)
    cq_base = script.engine.queues[queue].cq_base

    script.comment("the record write fails after CQ_HEAD acknowledged it, a later job of the queue in flight")
    script.err_inject("WR", cq_base, cq_base + 16, m.SLVERR)
    arith_job(script, queue, m.OP_MODADD, 16)
    arith_job(script, queue, m.OP_MODADD, 16)
    script.doorbell(queue)
    script.complete(hold=queue)
    early_ack(script, queue)
    script.wait_state(queue, m.QS_ERROR)
    script.engine.grant(queue)
    records = script.complete()
    script.check_dropped(records)
    script.check_queue(queue)
    watch_irq(script, IRQ_AFTER)

    script.comment("another queue goes on and its record counts")
    arith_job(script, bystander, m.OP_MODMUL, 16)
    script.doorbell(bystander)
    script.complete()
    wait_response(script)
    check_irq(script)
    script.ack(bystander)
    check_irq(script)
    script.err_clear()

    script.comment("recovery, then CQ_HEAD one past a record whose write failed, written after the response")
    recover(script, queue)
    script.check_queue(queue)
    script.err_inject("WR", cq_base, cq_base + 16, m.SLVERR)
    arith_job(script, queue, m.OP_MODSUB, 16)
    script.doorbell(queue)
    script.complete()
    script.ack(queue)
    script.check_queue(queue)
    watch_irq(script, IRQ_AFTER)
    script.err_clear()

    script.comment("recovery, and a record written afterwards counts")
    recover(script, queue)
    arith_job(script, queue, m.OP_MODADD, 16)
    script.doorbell(queue)
    script.complete()
    wait_response(script)
    check_irq(script)
    script.check_queue(queue)
    script.ack(queue)
    check_irq(script)

    script.comment("a failed record is never counted, with a count threshold of 1 and no CQ_HEAD write")
    recover(script, queue)
    irq_settings(script, queue, 1, 0)
    script.err_inject("WR", cq_base, cq_base + 16, m.SLVERR)
    arith_job(script, queue, m.OP_MODADD, 16)
    script.doorbell(queue)
    script.complete()
    wait_response(script)
    watch_irq(script, IRQ_AFTER)

    script.comment("CQ_HEAD at the failed record's own index starts no timer")
    irq_settings(script, queue, 0, 150)
    script.host_wr(m.qreg(queue, m.Q_CQ_HEAD), 0)
    script.check_queue(queue)
    watch_irq(script, IRQ_AFTER)
    script.err_clear()
    recover(script, queue)
    script.check_queue(queue)


def test_cq_head_early_room(script):
    """A ring of two entries, where the second job waits for room until the
    first record is acknowledged ahead of its response."""
    early_start(script)
    queue = 13
    script.setup_queue(queue, sq_size=8, cq_size=2)
    for count, timer in ((1, 0), (0, 150), (1, 150)):
        script.comment("count threshold %d, timer threshold %d" % (count, timer))
        irq_settings(script, queue, count, timer)
        arith_job(script, queue, m.OP_MODADD, 16)
        arith_job(script, queue, m.OP_MODMUL, 16)
        script.doorbell(queue)
        script.complete(hold=queue)
        early_ack(script, queue)
        script.complete()
        wait_response(script)
        check_irq(script)
        script.check_queue(queue)
        script.idle(300)
        check_irq(script)
        script.ack(queue)
        check_irq(script)
        if timer == 0:
            script.comment("one job more, so that the next pair starts at the other ring index")
            arith_job(script, queue, m.OP_MODADD, 16)
            script.doorbell(queue)
            script.complete()
            wait_response(script)
            script.ack(queue)
    script.check_queue(queue)


# -----------------------------------------------------------------------------
# Random acknowledgement around the record write response
# -----------------------------------------------------------------------------
RANDOM_RINGS = {0: 2, 3: 3, 6: 4, 9: 8, 12: 2, 15: 3}
RANDOM_B_LATENCY = (2, 5, 9, 16, 24, 40, 40, 70, 70, 96)
RANDOM_W_READY = (100, 100, 60, 30)
RANDOM_TIMERS = (0, 0, 1, 6, 20, 60, 150)
RANDOM_IDLE = (0, 40, 160, 400)
RANDOM_ERRORS = 4
ERROR_SPACING = 6
RANDOM_STEPS = 52

# A register access takes at most ACCESS cycles. CQ_HEAD and CQ_TAIL are
# read ahead of the response only where the CQ_HEAD write and both reads end
# before it.
ACCESS = 6
READ_WINDOW = 24

WINDOW_ACTIONS = ("ahead",) * 6 + ("tail", "partial", "none")
ERROR_ACTIONS = ("ahead", "tail", "none")
ACK_ACTIONS = ("all",) * 3 + ("partial",) * 2 + ("leave",) * 4


class EarlyTraffic:
    """Short jobs on six queues. Each step may hold one queue's record at its
    write beat and act on it before the write response, while jobs of other
    queues run. The queues that the design may still be running are left out
    of the interrupt checks until the model has settled them."""

    def __init__(self, script):
        self.script = script
        self.engine = script.engine
        self.rng = script.rng
        self.queues = sorted(RANDOM_RINGS)
        self.beats = {}
        self.latency = 3
        self.errors = 0
        self.last_error = 0

    # -------------------------------------------------------------------------
    # Settings
    # -------------------------------------------------------------------------
    def draw_bus(self):
        self.latency = self.rng.choice(RANDOM_B_LATENCY)
        self.script.emit("B_LATENCY", self.latency)
        self.script.emit("W_READY", self.rng.choice(RANDOM_W_READY))

    def draw_irq(self, queue):
        size = self.engine.queues[queue].cq_size
        count = self.rng.choice((0, 1, size - 1, self.rng.randint(1, size - 1)))
        irq_settings(self.script, queue, count, self.rng.choice(RANDOM_TIMERS))

    # -------------------------------------------------------------------------
    # Queue state
    # -------------------------------------------------------------------------
    def pending(self, queue):
        state = self.engine.queues[queue]
        return (state.cq_tail - state.cq_head) % state.cq_size

    def posted(self, queue):
        state = self.engine.queues[queue]
        return (self.script.sw_tail.get(queue, 0) - state.sq_head) % state.sq_size

    def unsettled(self):
        return {index for index in self.queues
                if self.engine.queues[index].held is not None or self.engine.eligible(self.engine.queues[index])}

    def can_hold(self, queue):
        """The queue's next record comes from a job posted now, and the bench
        holds no beat of that phase at its address from an earlier pass."""
        state = self.engine.queues[queue]
        if state.state != m.QS_ACTIVE or self.posted(queue) or self.pending(queue) >= state.cq_size - 1:
            return False
        return state.phase not in self.beats.get(state.cq_base + 16 * state.cq_tail, set())

    def note(self, records):
        for record in records:
            if record.written:
                self.beats[record.address] = {record.phase}
            else:
                self.beats.setdefault(record.address, set()).add(record.phase)

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def check_irq(self, skip=()):
        known = self.engine.irq_known() & 0xFFFF
        for queue in skip:
            known &= ~(1 << queue)
        self.script.host_rd(m.REG_IRQ_STATUS, mask=known)
        self.script.emit("CHECK_IRQ", "%04x" % known, "%04x" % (self.engine.irq_status() & known))

    def watch(self, cycles, skip=()):
        for _ in range(-(-cycles // IRQ_STEP)):
            self.check_irq(skip)
            self.script.idle(IRQ_STEP)
        self.check_irq(skip)

    def wait_response(self):
        self.script.emit("IDLE", max(8, self.latency - 16))

    # -------------------------------------------------------------------------
    # Jobs and acknowledgements
    # -------------------------------------------------------------------------
    def job(self, queue, short=False):
        rng = self.rng
        if rng.random() < 0.12:
            modulus = nums.random_odd_modulus(rng, 128) - 1
            operands = [be(rng.getrandbits(120), 16), be(rng.getrandbits(120), 16), be(modulus, 16)]
            return self.script.job(queue, m.OP_MODADD, 16, 16, operands)
        opcodes = (m.OP_MODADD, m.OP_MODSUB) if short else (m.OP_MODADD, m.OP_MODSUB) * 3 + (m.OP_MODMUL,)
        return arith_job(self.script, queue, rng.choice(opcodes), 16)

    def ack_partial(self, queue):
        state = self.engine.queues[queue]
        step = self.rng.randint(1, self.pending(queue) - 1)
        self.script.host_wr(m.qreg(queue, m.Q_CQ_HEAD), (state.cq_head + step) % state.cq_size)

    def acknowledge(self, queue):
        """A full ring is seldom left as it is, so that small rings keep
        taking jobs."""
        state = self.engine.queues[queue]
        action = self.rng.choice(ACK_ACTIONS)
        if action == "leave" and self.pending(queue) == state.cq_size - 1 and self.rng.random() < 0.75:
            action = "all"
        if action == "all":
            self.script.ack(queue)
        elif action == "partial" and self.pending(queue) >= 2:
            self.ack_partial(queue)

    def hold(self, queue, skip, actions=WINDOW_ACTIONS):
        """Acts on the queue's next record between its write beat and its
        write response, then lets the response be taken."""
        script = self.script
        state = self.engine.queues[queue]
        script.complete(queues=[queue], hold=queue)
        record = state.held
        earlier = self.pending(queue)
        action = self.rng.choice(actions)
        if action == "partial" and earlier < 2:
            action = "tail" if earlier else "none"
        script.comment("queue %d record %d: %s, %d earlier unacknowledged, B_LATENCY %d%s"
                       % (queue, state.cq_tail, action, earlier, self.latency,
                          "" if record.written else ", write fails"))
        spent = 0
        if action == "ahead":
            script.ack_ahead(queue)
        elif action == "tail":
            script.ack(queue)
        elif action == "partial":
            self.ack_partial(queue)
        if action != "none":
            spent += ACCESS
        if self.latency >= READ_WINDOW:
            script.host_rd(m.qreg(queue, m.Q_CQ_HEAD))
            script.host_rd(m.qreg(queue, m.Q_CQ_TAIL))
            spent += 2 * ACCESS
        if action == "ahead":
            # A response taken just before the write counts for a few cycles.
            if self.latency < READ_WINDOW:
                script.idle(IRQ_STEP)
            self.watch(self.latency + 8, skip)
        else:
            # Any other record counts from its response, so the checks end
            # before it.
            while spent + ACCESS + 4 <= self.latency:
                self.check_irq(skip)
                gap = min(IRQ_STEP, self.latency - spent - ACCESS)
                script.idle(gap)
                spent += ACCESS + gap
            script.idle(max(1, self.latency + 8 - spent))
        script.respond(queue)
        self.beats[record.address] = set()
        return action

    def after_response(self, queue, action, skip):
        """An acknowledgement one past the record after its response, then
        the timer threshold waited out."""
        self.check_irq(skip)
        if action != "ahead" and self.rng.random() < 0.5:
            self.script.ack(queue)
            self.check_irq(skip)
        self.script.idle(self.engine.queues[queue].irq_timer + 8)
        self.check_irq(skip)

    def settle(self):
        records = self.script.complete()
        self.note(records)
        self.wait_response()
        return records

    # -------------------------------------------------------------------------
    # Steps
    # -------------------------------------------------------------------------
    def step(self, index):
        script = self.script
        rng = self.rng
        self.draw_bus()
        if rng.random() < 0.4:
            self.draw_irq(rng.choice(self.queues))
        for queue in self.queues:
            if self.engine.queues[queue].state == m.QS_ERROR and rng.random() < 0.5:
                script.comment("queue %d recovers" % queue)
                recover(script, queue)
                script.check_queue(queue)
        busy = self.unsettled()
        candidates = [queue for queue in self.queues if queue not in busy and self.can_hold(queue)]
        spaced = index >= self.last_error + ERROR_SPACING
        if candidates and spaced and self.errors < RANDOM_ERRORS and rng.random() < 0.25:
            self.last_error = index
            if busy:
                self.settle()
            self.error_step(rng.choice(candidates))
            return
        held = rng.choice(candidates) if candidates and rng.random() < 0.85 else None
        active = [queue for queue in self.queues if queue != held and self.engine.queues[queue].state == m.QS_ACTIVE]
        others = rng.sample(active, min(len(active), rng.randint(0 if held is not None else 1, 2)))
        doubled = rng.choice(others) if others and rng.random() < 0.3 else None

        # Jobs
        if held is not None:
            state = self.engine.queues[held]
            room_rule = self.pending(held) == state.cq_size - 2 and rng.random() < 0.5
            for _ in range(2 if room_rule else 1):
                self.job(held, short=True)
        for queue in others:
            state = self.engine.queues[queue]
            for _ in range(min(2 if queue == doubled else 1, state.sq_size - 1 - self.posted(queue))):
                self.job(queue)
        for queue in ([held] if held is not None else []) + others:
            script.doorbell(queue)

        # Held record
        skip = self.unsettled() - {held}
        if held is not None:
            action = self.hold(held, skip)
            self.after_response(held, action, skip)
        self.settle()
        self.check_irq()
        touched = sorted(set(others) | ({held} if held is not None else set()))
        check_queues(script, touched)

        # Acknowledgements
        for queue in self.queues:
            if self.pending(queue):
                self.acknowledge(queue)
        self.check_irq(self.unsettled())
        cycles = rng.choice(RANDOM_IDLE)
        if cycles:
            script.idle(cycles)
            self.check_irq(self.unsettled())

    def error_step(self, queue):
        """A record write that fails, acted on like any other, sometimes with
        a later job of the queue in flight whose record is dropped. The count
        threshold is one above the records already unacknowledged, which a
        failed record must not reach."""
        script = self.script
        state = self.engine.queues[queue]
        self.errors += 1
        address = state.cq_base + 16 * state.cq_tail
        later = self.pending(queue) + 2 <= state.cq_size - 1 and self.rng.random() < 0.75
        script.comment("queue %d: the write of record %d fails%s" % (queue, state.cq_tail,
                                                                     ", a later job in flight" if later else ""))
        irq_settings(script, queue, self.pending(queue) + 1, self.rng.choice(RANDOM_TIMERS))
        script.err_inject("WR", address, address + 16, self.rng.choice((m.SLVERR, m.DECERR)))
        if later:
            # The slot of the dropped record may hold an earlier pass.
            script.mem(state.cq_base + 16 * ((state.cq_tail + 1) % state.cq_size), bytes(16))
        for _ in range(2 if later else 1):
            self.job(queue, short=True)
        script.doorbell(queue)
        action = self.hold(queue, set(), ERROR_ACTIONS)
        if later:
            script.host_poll(m.REG_STATUS, 0x6, "EQ", 0, POLL_TIMEOUT)
            self.engine.grant(queue)
            script.check_dropped(script.complete(queues=[queue]))
        script.err_clear()
        script.check_queue(queue)
        self.after_response(queue, action, ())

    def run(self, steps):
        script = self.script
        script.start()
        script.host_wr(m.REG_BUS_BUDGET, EARLY_BUDGET)
        self.draw_bus()
        for queue in self.queues:
            script.setup_queue(queue, sq_size=8, cq_size=RANDOM_RINGS[queue], weight=self.rng.randint(1, 3))
            self.draw_irq(queue)
        for index in range(steps):
            script.comment("step %d" % index)
            self.step(index)

        script.comment("every queue settled and acknowledged")
        for queue in self.queues:
            if self.engine.queues[queue].state == m.QS_ERROR:
                recover(script, queue)
        self.settle()
        for queue in self.queues:
            script.ack(queue)
        self.check_irq()
        check_queues(script, self.queues)
        script.idle(200)
        self.check_irq()


def test_cq_head_early_random(script):
    EarlyTraffic(script).run(RANDOM_STEPS)


# -----------------------------------------------------------------------------
# Reads outstanding and reset
# -----------------------------------------------------------------------------
def test_queues_reads(script):
    """Both threads load three 512-byte operands that each take three
    bursts, so eight reads can be outstanding. The counts must match those of
    the same job with the other thread idle."""
    script.start()
    n_bytes = 512
    for queue in (0, 1):
        script.setup_queue(queue, sq_size=8, cq_size=8)

    def post(queue):
        src = script.alloc(3 * n_bytes + 32, align=16, skew=False) + 8 + 16 * queue
        arith_job(script, queue, m.OP_MODMUL, n_bytes, src=src)
        script.doorbell(queue)

    script.comment("each thread alone")
    for queue in (0, 1):
        post(queue)
        script.complete(group="load512")
    script.comment("both threads loading together")
    for _ in range(3):
        post(0)
        post(1)
        script.complete(group="load512")
        script.ack(0)
        script.ack(1)
    script.emit("EXPECT_EQUAL_COUNTS", "load512", 8)
    script.emit("CHECK_READS_OUTSTANDING", 8)
    script.host_rd(m.REG_OVERRUN0)
    script.host_rd(m.REG_OVERRUN1)


def test_queues_reset(script):
    script.start()
    rng = script.rng
    dh_primes = [nums.random_prime(rng, 128)]
    posted = []
    for queue in range(m.NUM_QUEUES):
        script.setup_queue(queue, sq_size=4, cq_size=4, weight=rng.randint(1, 3))
    for queue in range(m.NUM_QUEUES):
        for _ in range(2):
            posted.append(mixed_job(script, queue, dh_primes))
        script.doorbell(queue)
    rings = [(state.sq_base, state.cq_base) for state in script.engine.queues]
    script.comment("reset with both threads busy and records being written")
    script.wait_busy(0x6)
    script.idle(6000)
    script.reset()
    script.emit("PORTS_RD", "%04x" % m.REG_STATUS, "00000001", "00000007", "OKAY",
                "%03x" % m.ROT_STATUS, "00000001", "00000001", "OKAY")
    script.emit("TRACK_CLEAR")
    script.host_wr(m.REG_BUS_BUDGET, 0x60)
    script.wait_sweep()
    script.idle(4000)
    for desc in posted:
        script.check_nowrite(desc.dst, desc.n_bytes)
    for _, cq_base in rings:
        script.check_nowrite(cq_base, 64)
    for queue in range(m.NUM_QUEUES):
        script.check_queue(queue, offsets=(m.Q_STATE, m.Q_SQ_HEAD, m.Q_SQ_TAIL, m.Q_CQ_HEAD, m.Q_CQ_TAIL,
                                           m.Q_WEIGHT, m.Q_JOB_COUNT, m.Q_ERROR))
    script.host_rd(m.REG_IRQ_STATUS)

    script.comment("a second reset in mid-traffic, then every queue runs clean")
    for queue in range(m.NUM_QUEUES):
        script.setup_queue(queue, sq_size=4, cq_size=4)
        short_job(script, queue)
        script.doorbell(queue)
    script.emit("WAIT_BUS", "AW", POLL_TIMEOUT)
    script.reset()
    script.emit("PORTS_RD", "%04x" % m.REG_ID, "%08x" % m.ID_VALUE, "ffffffff", "OKAY",
                "%03x" % m.ROT_SLOT_STATUS, "00000000", "ffffffff", "OKAY")
    script.wait_sweep()
    for queue in range(m.NUM_QUEUES):
        script.setup_queue(queue, sq_size=4, cq_size=4)
        short_job(script, queue)
        script.doorbell(queue)
    script.complete()
    check_queues(script, range(m.NUM_QUEUES))


# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------
CI_WEIGHTS = (1, 2, 3, 4, 5, 6, 7, 8, 8, 7, 6, 5, 4, 3, 2, 1)
LONG_WEIGHTS = (255, 1, 2, 3, 4, 8, 16, 32, 64, 5, 6, 7, 9, 10, 11, 12)

DEFAULT = [
    ("queues_mixed", 301, "sixteen queues, small rings, mixed jobs", lambda s: test_queues_mixed(s, 5)),
    ("queues_wrr", 302, "arbitration shares of sixteen queues", lambda s: test_queues_wrr(s, CI_WEIGHTS, 8)),
    ("queues_error", 303, "queue errors and draining beside running queues", test_queues_error),
    ("queues_drain_load", 308, "disable while a job fetches or loads", test_queues_drain_load),
    ("queues_isolation", 304, "owner tags, slot policy and zeroize against waiting jobs", test_isolation),
    ("queues_irq", 305, "interrupts of several queues, partial acknowledgements", test_queues_irq),
    ("cq_head_early", 135, "CQ_HEAD one past a record before its write response", test_cq_head_early),
    ("cq_head_early_error", 136, "CQ_HEAD one past a record whose write fails", test_cq_head_early_error),
    ("cq_head_early_room", 137, "an acknowledgement ahead of the response makes room in a ring of two",
     test_cq_head_early_room),
    ("cq_head_early_random", 138, "CQ_HEAD around record write responses under random traffic",
     test_cq_head_early_random),
    ("queues_reads", 306, "eight reads outstanding with equal counts", test_queues_reads),
    ("queues_reset", 307, "reset in mid-traffic on sixteen queues", test_queues_reset),
    ("queues_ring_4096", 309, "rings of 4,096 entries that wrap", test_ring_wrap),
]

LONG = [
    ("long_queues_wrr", 401, "arbitration shares with weights to 255 and a wrapping ring of 4,096",
     lambda s: test_queues_wrr_long(s, LONG_WEIGHTS, 6)),
    ("long_queues_mixed", 402, "sixteen queues, mixed jobs, forty rounds", lambda s: test_queues_mixed(s, 40)),
]
