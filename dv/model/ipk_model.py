# =============================================================================
# ipk_model.py : transaction-level reference model of the engine
# =============================================================================

from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Responses and status codes
# -----------------------------------------------------------------------------
OKAY = 0
SLVERR = 2
DECERR = 3
RESP_NAME = {OKAY: "OKAY", SLVERR: "SLVERR", DECERR: "DECERR"}

ST_OK = 0x00
ST_EVEN_MODULUS = 0x01
ST_OPERAND_RANGE = 0x02
ST_INVALID_POINT = 0x03
ST_SCALAR_RANGE = 0x04
ST_VERIFY_FAIL = 0x05
ST_SIG_ZERO = 0x06
ST_FAULT = 0x07
ST_UNSUPPORTED = 0x08
ST_MALFORMED = 0x10
ST_KEY_ACCESS = 0x11
ST_DMA_ERROR = 0x12
ST_WRITE_ERROR = 0x13


def is_queue_error(status):
    return status >= 0x10


# -----------------------------------------------------------------------------
# Job types
# -----------------------------------------------------------------------------
OP_MODEXP = 0x01
OP_DH = 0x02
OP_RSA_CRT = 0x03
OP_MODMUL = 0x04
OP_MODADD = 0x05
OP_MODSUB = 0x06
OP_MODRED = 0x07
OP_MODINV = 0x08
OP_ECDSA_SIGN = 0x10
OP_ECDSA_VERIFY = 0x11
OP_ECDH = 0x12
OP_X25519 = 0x13
OP_ED25519_SIGN = 0x14
OP_ED25519_PUBKEY = 0x15

FLAG_KEY_SLOT = 0x01
FLAG_GEN_POINT = 0x02

# Length range of L per job type, and the flags it accepts
OP_RULES = {
    OP_MODEXP: (16, 512, 0),
    OP_DH: (16, 512, 0),
    OP_RSA_CRT: (16, 512, FLAG_KEY_SLOT),
    OP_MODMUL: (16, 512, 0),
    OP_MODADD: (16, 512, 0),
    OP_MODSUB: (16, 512, 0),
    OP_MODRED: (16, 512, 0),
    OP_MODINV: (16, 512, 0),
    OP_ECDSA_SIGN: (24, 66, FLAG_KEY_SLOT),
    OP_ECDSA_VERIFY: (24, 66, 0),
    OP_ECDH: (24, 66, FLAG_KEY_SLOT | FLAG_GEN_POINT),
    OP_X25519: (32, 32, 0),
    OP_ED25519_SIGN: (32, 32, FLAG_KEY_SLOT),
    OP_ED25519_PUBKEY: (32, 32, FLAG_KEY_SLOT),
}

# Job types computed in this release
SUPPORTED = {OP_MODEXP, OP_DH, OP_MODMUL, OP_MODADD, OP_MODSUB, OP_MODRED}

# -----------------------------------------------------------------------------
# Host register map
# -----------------------------------------------------------------------------
REG_ID = 0x000
REG_VERSION = 0x004
REG_STATUS = 0x008
REG_BUS_BUDGET = 0x00C
REG_IRQ_STATUS = 0x010
REG_OVERRUN0 = 0x014
REG_OVERRUN1 = 0x018

ID_VALUE = 0x49504B41
VERSION_VALUE = 0x00010000
BUS_BUDGET_RESET = 0x60

QUEUE_PAGE = 0x1000
QUEUE_STRIDE = 0x80

Q_SQ_BASE_LO = 0x00
Q_SQ_BASE_HI = 0x04
Q_CQ_BASE_LO = 0x08
Q_CQ_BASE_HI = 0x0C
Q_SQ_SIZE = 0x10
Q_CQ_SIZE = 0x14
Q_WEIGHT = 0x18
Q_CTRL = 0x1C
Q_STATE = 0x20
Q_SQ_TAIL = 0x24
Q_SQ_HEAD = 0x28
Q_CQ_HEAD = 0x2C
Q_CQ_TAIL = 0x30
Q_IRQ_COUNT = 0x34
Q_IRQ_TIMER = 0x38
Q_ERROR = 0x3C
Q_JOB_COUNT = 0x40
Q_ERR_COUNT = 0x44
Q_DROP_COUNT = 0x48
Q_OWNER_TAG = 0x4C

QS_DISABLED = 0
QS_ACTIVE = 1
QS_DRAINING = 2
QS_ERROR = 3

NUM_QUEUES = 16
NUM_SLOTS = 8


def qreg(queue, offset):
    return QUEUE_PAGE + QUEUE_STRIDE * queue + offset


# -----------------------------------------------------------------------------
# Root-of-trust register map
# -----------------------------------------------------------------------------
ROT_SLOT_SEL = 0x000
ROT_SLOT_CMD = 0x004
ROT_SLOT_DATA_LO = 0x008
ROT_SLOT_DATA_HI = 0x00C
ROT_SLOT_ADDR = 0x010
ROT_SLOT_TYPE = 0x014
ROT_SLOT_BITS = 0x018
ROT_SLOT_OWNER = 0x01C
ROT_SLOT_POLICY = 0x020
ROT_SLOT_STATUS = 0x024
ROT_STATUS = 0x028
ROT_QUEUE_OWNER = 0x040

CMD_LOAD = 1
CMD_LOCK = 2
CMD_ZEROIZE = 3

SS_EMPTY = 0
SS_LOADING = 1
SS_PREPARING = 2
SS_READY = 3
SS_ZEROIZING = 4

SLOT_KEY_WORDS = 192

# SLOT_BITS[12:0] that LOCK accepts, per key type. An RSA_CRT key must also
# have an even byte count, because RSA_CRT needs an even L.
SLOT_BITS_RANGE = {0: (128, 4096), 1: (192, 521)}

# Policy bit and key type that a job naming a slot needs
POLICY_BIT = {OP_DH: 0, OP_RSA_CRT: 1, OP_ECDSA_SIGN: 2, OP_ECDH: 3, OP_X25519: 4, OP_ED25519_SIGN: 5,
              OP_ED25519_PUBKEY: 6}
SLOT_TYPE_OF = {OP_RSA_CRT: 0, OP_ECDSA_SIGN: 1, OP_ECDH: 1}
RSA_SLOT_FIELDS = {"p": (0, 32), "q": (32, 32), "dp": (64, 32), "dq": (96, 32), "qinv": (128, 32),
                   "e": (160, 1)}


def slot_field(slot, base, words):
    return sum(slot.words.get(base + index, 0) << (64 * index) for index in range(words))


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def words_of(n_bytes):
    return max(2, (n_bytes + 7) // 8)


def to_bytes(value, length):
    return value.to_bytes(length, "big")


def from_bytes(data):
    return int.from_bytes(bytes(data), "big")


def align_down(value, unit):
    return value - value % unit


def align_up(value, unit):
    return align_down(value + unit - 1, unit)


# -----------------------------------------------------------------------------
# Host memory
# -----------------------------------------------------------------------------
@dataclass
class ErrorRange:
    kind: str  # "RD" or "WR"
    start: int
    end: int  # exclusive
    resp: int


class HostMemory:
    """Sparse byte memory with error ranges, as the AXI subordinate sees it."""

    BEAT = 16

    def __init__(self):
        self.data = {}
        self.errors = []

    def write(self, addr, payload):
        for offset, byte in enumerate(payload):
            self.data[addr + offset] = byte

    def read(self, addr, length):
        return bytes(self.data.get(addr + i, 0) for i in range(length))

    def span_error(self, kind, addr, length):
        # Transfers move whole 16-byte beats, so the check covers the beats touched.
        if length == 0:
            return OKAY
        low = align_down(addr, self.BEAT)
        high = align_up(addr + length, self.BEAT)
        worst = OKAY
        for rng in self.errors:
            if rng.kind == kind and rng.start < high and low < rng.end:
                worst = max(worst, rng.resp)
        return worst


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
@dataclass
class Descriptor:
    opcode: int
    n_bytes: int
    e_bytes: int
    src: int
    dst: int
    flags: int = 0
    slot: int = 0
    reserved0: int = 0
    reserved_words: tuple = (0, 0, 0, 0, 0)

    def pack(self):
        word0 = (
            self.opcode
            | (self.flags << 8)
            | (self.slot << 16)
            | (self.reserved0 << 19)
            | (self.n_bytes << 32)
            | (self.e_bytes << 48)
        )
        words = [word0, self.src, self.dst] + list(self.reserved_words)
        return b"".join(w.to_bytes(8, "little") for w in words)

    @staticmethod
    def unpack(raw):
        words = [int.from_bytes(raw[8 * i: 8 * i + 8], "little") for i in range(8)]
        word0 = words[0]
        return Descriptor(
            opcode=word0 & 0xFF,
            flags=(word0 >> 8) & 0xFF,
            slot=(word0 >> 16) & 0x7,
            reserved0=(word0 >> 19) & 0x1FFF,
            n_bytes=(word0 >> 32) & 0xFFFF,
            e_bytes=(word0 >> 48) & 0xFFFF,
            src=words[1],
            dst=words[2],
            reserved_words=tuple(words[3:]),
        )


def input_layout(desc):
    """Operand lengths in input-buffer order for the computed job types."""
    n_len, e_len = desc.n_bytes, desc.e_bytes
    if desc.opcode in (OP_MODEXP, OP_DH):
        return [n_len, e_len, n_len]
    if desc.opcode in (OP_MODMUL, OP_MODADD, OP_MODSUB):
        return [n_len, n_len, n_len]
    if desc.opcode == OP_MODRED:
        return [e_len, n_len]
    if desc.opcode == OP_RSA_CRT:
        if desc.flags & FLAG_KEY_SLOT:
            return [n_len]
        return [n_len] + [n_len // 2] * 5 + [e_len]
    return []


def check_descriptor(desc):
    """Returns MALFORMED or None, by the descriptor rules."""
    rules = OP_RULES.get(desc.opcode)
    if rules is None:
        return ST_MALFORMED
    low, high, allowed_flags = rules
    if desc.reserved0 != 0 or any(desc.reserved_words):
        return ST_MALFORMED
    if desc.flags & ~allowed_flags & 0xFF:
        return ST_MALFORMED
    if not low <= desc.n_bytes <= high:
        return ST_MALFORMED
    if desc.opcode == OP_RSA_CRT and desc.n_bytes % 2:
        return ST_MALFORMED
    if desc.opcode in (OP_MODEXP, OP_DH) and not 1 <= desc.e_bytes <= 512:
        return ST_MALFORMED
    if desc.opcode == OP_MODRED and not 1 <= desc.e_bytes <= min(2 * desc.n_bytes, 512):
        return ST_MALFORMED
    if desc.opcode == OP_RSA_CRT and not desc.flags & FLAG_KEY_SLOT and not 1 <= desc.e_bytes <= 512:
        return ST_MALFORMED
    if desc.opcode in (OP_ECDSA_SIGN, OP_ECDSA_VERIFY) and not 1 <= desc.e_bytes <= 66:
        return ST_MALFORMED
    if desc.opcode == OP_ED25519_SIGN and desc.e_bytes > 16384:
        return ST_MALFORMED
    return None


def compute(opcode, operands):
    """Result of a computed job type, or a job-error status."""
    if opcode in (OP_MODEXP, OP_DH):
        base, exponent, modulus = operands
        if modulus % 2 == 0:
            return ST_EVEN_MODULUS, None
        if base >= modulus:
            return ST_OPERAND_RANGE, None
        return ST_OK, pow(base, exponent, modulus)
    if opcode in (OP_MODMUL, OP_MODADD, OP_MODSUB):
        a, b, modulus = operands
        if modulus % 2 == 0:
            return ST_EVEN_MODULUS, None
        if a >= modulus or b >= modulus:
            return ST_OPERAND_RANGE, None
        if opcode == OP_MODMUL:
            return ST_OK, a * b % modulus
        if opcode == OP_MODADD:
            return ST_OK, (a + b) % modulus
        return ST_OK, (a - b) % modulus
    if opcode == OP_MODRED:
        a, modulus = operands
        if modulus % 2 == 0:
            return ST_EVEN_MODULUS, None
        return ST_OK, a % modulus
    return ST_UNSUPPORTED, None


def compute_rsa_crt(operands, key=None):
    """RSA_CRT from an inline key or a slot key, with the check against the
    public exponent."""
    if key is None:
        message, p, q, dp, dq, qinv, e = operands
    else:
        (message,) = operands
        p, q, dp, dq, qinv, e = (key[name] for name in ("p", "q", "dp", "dq", "qinv", "e"))
    if p % 2 == 0 or q % 2 == 0:
        return ST_EVEN_MODULUS, None
    modulus = p * q
    if message >= modulus:
        return ST_OPERAND_RANGE, None
    sp = pow(message % p, dp, p)
    sq = pow(message % q, dq, q)
    signature = sq + q * ((qinv * (sp - sq)) % p)
    if pow(signature, e, modulus) != message:
        return ST_FAULT, None
    return ST_OK, signature


# -----------------------------------------------------------------------------
# Queues and slots
# -----------------------------------------------------------------------------
@dataclass
class Queue:
    sq_base: int = 0
    cq_base: int = 0
    sq_size: int = 2
    cq_size: int = 2
    weight: int = 1
    ctrl: int = 0
    state: int = QS_DISABLED
    sq_head: int = 0
    sq_tail: int = 0
    cq_head: int = 0
    cq_tail: int = 0
    phase: int = 0
    irq_count: int = 0
    irq_timer: int = 0
    error: int = 0
    job_count: int = 0
    err_count: int = 0
    drop_count: int = 0
    owner_tag: int = 0
    dropping: bool = False
    tail_known: bool = True
    timer_running: bool = False
    timer_low: int = 0
    timer_high: object = 0
    granted: int = 0
    held: object = None
    ahead: bool = False


@dataclass
class Slot:
    state: int = SS_EMPTY
    generation: int = 0
    address: int = 0
    slot_type: int = 0
    bits: int = 0
    owner: int = 0
    policy: int = 0
    words: dict = field(default_factory=dict)


@dataclass
class Completion:
    """One completion record as it lands in host memory (or is dropped)."""

    queue: int
    address: int
    sq_index: int
    status: int
    result_bytes: int
    phase: int
    written: bool
    dst: int = 0
    result: bytes = b""
    result_known: bool = True


# -----------------------------------------------------------------------------
# Engine
# -----------------------------------------------------------------------------
class Engine:
    def __init__(self, memory=None, supported=SUPPORTED):
        self.memory = memory if memory is not None else HostMemory()
        self.supported = set(supported)
        self.reset()

    def reset(self):
        self.bus_budget = BUS_BUDGET_RESET
        self.queues = [Queue() for _ in range(NUM_QUEUES)]
        self.slots = [Slot() for _ in range(NUM_SLOTS)]
        self.slot_sel = 0
        self.data_lo = 0
        self.sweep_busy = True
        self.overrun_known = True
        self.fault_queues = set()

    def settle_sweep(self):
        self.sweep_busy = False

    def elapse(self, cycles):
        """Idle time, which every running interrupt timer counts."""
        for queue in self.queues:
            if queue.timer_running:
                queue.timer_low += cycles
                if queue.timer_high is not None:
                    queue.timer_high += cycles

    # -------------------------------------------------------------------------
    # Host port
    # -------------------------------------------------------------------------
    def host_read_masked(self, addr):
        """Value, mask of the bits the model predicts, and response."""
        value, resp = self.host_read(addr)
        addr &= ~3
        mask = 0xFFFFFFFF
        if QUEUE_PAGE <= addr < QUEUE_PAGE + NUM_QUEUES * QUEUE_STRIDE:
            queue = self.queues[(addr - QUEUE_PAGE) // QUEUE_STRIDE]
            offset = (addr - QUEUE_PAGE) % QUEUE_STRIDE
            if offset == Q_CQ_TAIL and not queue.tail_known:
                mask = 0
        if addr in (REG_OVERRUN0, REG_OVERRUN1) and not self.overrun_known:
            mask = 0
        if addr == REG_IRQ_STATUS:
            mask = self.irq_known()
        return value, mask, resp

    def host_read(self, addr):
        addr &= ~3
        if addr < QUEUE_PAGE:
            return self._global_read(addr)
        queue_index = (addr - QUEUE_PAGE) // QUEUE_STRIDE
        offset = (addr - QUEUE_PAGE) % QUEUE_STRIDE
        if queue_index >= NUM_QUEUES:
            return 0, DECERR
        queue = self.queues[queue_index]
        values = {
            Q_SQ_BASE_LO: queue.sq_base & 0xFFFFFFC0,
            Q_SQ_BASE_HI: queue.sq_base >> 32,
            Q_CQ_BASE_LO: queue.cq_base & 0xFFFFFFF0,
            Q_CQ_BASE_HI: queue.cq_base >> 32,
            Q_SQ_SIZE: queue.sq_size,
            Q_CQ_SIZE: queue.cq_size,
            Q_WEIGHT: queue.weight,
            Q_CTRL: queue.ctrl,
            Q_STATE: queue.state,
            Q_SQ_TAIL: queue.sq_tail,
            Q_SQ_HEAD: queue.sq_head,
            Q_CQ_HEAD: queue.cq_head,
            Q_CQ_TAIL: queue.cq_tail | (queue.phase << 16),
            Q_IRQ_COUNT: queue.irq_count,
            Q_IRQ_TIMER: queue.irq_timer,
            Q_ERROR: queue.error,
            Q_JOB_COUNT: queue.job_count,
            Q_ERR_COUNT: queue.err_count,
            Q_DROP_COUNT: queue.drop_count,
            Q_OWNER_TAG: queue.owner_tag,
        }
        if offset not in values:
            return 0, DECERR
        return values[offset] & 0xFFFFFFFF, OKAY

    def _global_read(self, addr):
        if addr == REG_ID:
            return ID_VALUE, OKAY
        if addr == REG_VERSION:
            return VERSION_VALUE, OKAY
        if addr == REG_STATUS:
            return int(self.sweep_busy), OKAY
        if addr == REG_BUS_BUDGET:
            return self.bus_budget, OKAY
        if addr == REG_IRQ_STATUS:
            return self.irq_status(), OKAY
        if addr in (REG_OVERRUN0, REG_OVERRUN1):
            return 0, OKAY
        return 0, DECERR

    def host_write(self, addr, data, strb=0xF):
        addr &= ~3
        data &= 0xFFFFFFFF
        if addr < QUEUE_PAGE:
            if addr == REG_BUS_BUDGET:
                self.bus_budget = merge(self.bus_budget, data, strb) & 0xFFFF
                return OKAY
            if addr in (REG_ID, REG_VERSION, REG_STATUS, REG_IRQ_STATUS, REG_OVERRUN0, REG_OVERRUN1):
                return SLVERR
            return DECERR
        queue_index = (addr - QUEUE_PAGE) // QUEUE_STRIDE
        offset = (addr - QUEUE_PAGE) % QUEUE_STRIDE
        if queue_index >= NUM_QUEUES:
            return DECERR
        queue = self.queues[queue_index]
        ring_regs = (Q_SQ_BASE_LO, Q_SQ_BASE_HI, Q_CQ_BASE_LO, Q_CQ_BASE_HI, Q_SQ_SIZE, Q_CQ_SIZE, Q_WEIGHT)
        read_only = (Q_STATE, Q_SQ_HEAD, Q_CQ_TAIL, Q_ERROR, Q_JOB_COUNT, Q_ERR_COUNT, Q_DROP_COUNT, Q_OWNER_TAG)
        if offset in read_only:
            return SLVERR
        if offset in ring_regs:
            if queue.state != QS_DISABLED:
                return SLVERR
            return self._ring_write(queue, offset, data, strb)
        if offset in (Q_CTRL, Q_SQ_TAIL, Q_CQ_HEAD):
            # Side-effect registers take full words only.
            if strb != 0xF:
                return SLVERR
            if offset == Q_CTRL:
                self._ctrl_write(queue, data)
            elif offset == Q_SQ_TAIL:
                if data >= queue.sq_size:
                    return SLVERR
                queue.sq_tail = data
            else:
                if data >= queue.cq_size:
                    return SLVERR
                queue.cq_head = data
                # Only a head one past a record whose response is still
                # outstanding acknowledges it ahead of its response.
                queue.ahead = queue.held is not None and data == (queue.cq_tail + 1) % queue.cq_size
                queue.timer_running = self.pending(queue) > 0
                queue.timer_low = 0
                queue.timer_high = 0
            return OKAY
        if offset == Q_IRQ_COUNT:
            queue.irq_count = merge(queue.irq_count, data, strb) & 0x1FFF
            return OKAY
        if offset == Q_IRQ_TIMER:
            queue.irq_timer = merge(queue.irq_timer, data, strb) & 0xFFFFFF
            return OKAY
        return DECERR

    def _ring_write(self, queue, offset, data, strb):
        if offset == Q_SQ_BASE_LO:
            low = merge(queue.sq_base & 0xFFFFFFFF, data, strb) & 0xFFFFFFC0
            queue.sq_base = (queue.sq_base & ~0xFFFFFFFF) | low
        elif offset == Q_SQ_BASE_HI:
            high = merge(queue.sq_base >> 32, data, strb)
            queue.sq_base = (high << 32) | (queue.sq_base & 0xFFFFFFFF)
        elif offset == Q_CQ_BASE_LO:
            low = merge(queue.cq_base & 0xFFFFFFFF, data, strb) & 0xFFFFFFF0
            queue.cq_base = (queue.cq_base & ~0xFFFFFFFF) | low
        elif offset == Q_CQ_BASE_HI:
            high = merge(queue.cq_base >> 32, data, strb)
            queue.cq_base = (high << 32) | (queue.cq_base & 0xFFFFFFFF)
        elif offset in (Q_SQ_SIZE, Q_CQ_SIZE):
            value = merge(queue.sq_size if offset == Q_SQ_SIZE else queue.cq_size, data, strb)
            if not 2 <= value <= 4096:
                return SLVERR
            if offset == Q_SQ_SIZE:
                queue.sq_size = value
            else:
                queue.cq_size = value
        elif offset == Q_WEIGHT:
            value = merge(queue.weight, data, strb)
            if not 1 <= value <= 255:
                return SLVERR
            queue.weight = value
        return OKAY

    def _ctrl_write(self, queue, data):
        queue.ctrl = data & 1
        enable = data & 1
        if enable and queue.state == QS_DISABLED:
            queue.state = QS_ACTIVE
            self._ring_reset(queue)
            queue.error = 0
        elif not enable and queue.state in (QS_ACTIVE, QS_ERROR):
            # Jobs already granted finish first, at the next settle.
            queue.state = QS_DRAINING if queue.granted else QS_DISABLED

    def grant(self, index, count=1):
        """Records that the design has taken jobs of a queue, which the model
        runs at the next settle whatever the queue's state by then."""
        self.queues[index].granted += count

    @staticmethod
    def _ring_reset(queue):
        queue.sq_head = 0
        queue.sq_tail = 0
        queue.cq_head = 0
        queue.cq_tail = 0
        queue.phase = 1
        queue.dropping = False
        queue.tail_known = True
        queue.timer_running = False
        queue.ahead = False

    @staticmethod
    def pending(queue):
        if queue.ahead:
            return 0
        if queue.dropping:
            # The model's tail has passed the failed record, which is never
            # counted, so a head at its index or one past it leaves none.
            if queue.cq_head == queue.cq_tail:
                return 0
            return (queue.cq_tail - 1 - queue.cq_head) % queue.cq_size
        return (queue.cq_tail - queue.cq_head) % queue.cq_size

    # The model keeps a lower bound of each timer, and an upper bound only
    # while no job has run since the timer last restarted. Register accesses
    # are not counted, so the upper bound gets a margin.
    TIMER_MARGIN = 500

    def _timer_level(self, queue):
        """True, False, or None where the model cannot tell."""
        if not queue.irq_timer or not queue.timer_running:
            return False
        if queue.timer_low >= queue.irq_timer:
            return True
        if queue.timer_high is not None and queue.timer_high + self.TIMER_MARGIN < queue.irq_timer:
            return False
        return None

    def irq_status(self):
        level = 0
        for index, queue in enumerate(self.queues):
            if queue.irq_count and self.pending(queue) >= queue.irq_count:
                level |= 1 << index
            if self._timer_level(queue):
                level |= 1 << index
        return level

    def irq_known(self):
        known = 0xFFFFFFFF
        for index, queue in enumerate(self.queues):
            counted = queue.irq_count and self.pending(queue) >= queue.irq_count
            if not counted and self._timer_level(queue) is None:
                known &= ~(1 << index)
        return known

    # -------------------------------------------------------------------------
    # Root-of-trust port
    # -------------------------------------------------------------------------
    def rot_read(self, addr):
        addr &= ~3
        slot = self.slots[self.slot_sel]
        if addr == ROT_SLOT_SEL:
            return self.slot_sel, OKAY
        if addr in (ROT_SLOT_CMD, ROT_SLOT_DATA_LO, ROT_SLOT_DATA_HI):
            return 0, OKAY
        if addr == ROT_SLOT_ADDR:
            return slot.address, OKAY
        if addr == ROT_SLOT_TYPE:
            return slot.slot_type, OKAY
        if addr == ROT_SLOT_BITS:
            return slot.bits, OKAY
        if addr == ROT_SLOT_OWNER:
            return slot.owner, OKAY
        if addr == ROT_SLOT_POLICY:
            return slot.policy, OKAY
        if addr == ROT_SLOT_STATUS:
            return slot.state | (slot.generation << 8), OKAY
        if addr == ROT_STATUS:
            return int(self.sweep_busy), OKAY
        if ROT_QUEUE_OWNER <= addr < ROT_QUEUE_OWNER + 4 * NUM_QUEUES and addr % 4 == 0:
            return self.queues[(addr - ROT_QUEUE_OWNER) // 4].owner_tag, OKAY
        return 0, DECERR

    def rot_write(self, addr, data, strb=0xF):
        addr &= ~3
        data &= 0xFFFFFFFF
        slot = self.slots[self.slot_sel]
        loading = slot.state == SS_LOADING
        if addr == ROT_SLOT_SEL:
            self.slot_sel = merge(self.slot_sel, data, strb) & 0x7
            return OKAY
        if addr == ROT_SLOT_CMD:
            if strb != 0xF or (self.sweep_busy and data & 0x3):
                return SLVERR
            command = data & 0x3
            if command == 0:
                return OKAY
            if command == CMD_LOAD and slot.state == SS_EMPTY:
                slot.state = SS_LOADING
                slot.address = 0
                return OKAY
            if command == CMD_LOCK and loading:
                low, high = SLOT_BITS_RANGE.get(slot.slot_type, (0, 0x1FFF))
                if not low <= slot.bits & 0x1FFF <= high:
                    return SLVERR
                if slot.slot_type == 0 and -(-(slot.bits & 0x1FFF) // 8) % 2:
                    return SLVERR
                # No slot-preparation job in this release, so the slot becomes READY.
                slot.state = SS_READY
                return OKAY
            if command == CMD_ZEROIZE:
                # Transaction level: ZEROIZING ends at once.
                self.slots[self.slot_sel] = Slot(generation=(slot.generation + 1) & 0xFF)
                self.data_lo = 0
                return OKAY
            return SLVERR
        if addr == ROT_SLOT_DATA_LO:
            self.data_lo = merge(self.data_lo, data, strb)
            return OKAY
        if addr == ROT_SLOT_DATA_HI:
            if strb != 0xF or not loading or slot.address >= SLOT_KEY_WORDS:
                return SLVERR
            slot.words[slot.address] = (data << 32) | self.data_lo
            slot.address += 1
            self.data_lo = 0
            return OKAY
        if addr in (ROT_SLOT_ADDR, ROT_SLOT_TYPE, ROT_SLOT_BITS, ROT_SLOT_OWNER, ROT_SLOT_POLICY):
            if not loading:
                return SLVERR
            if addr == ROT_SLOT_ADDR:
                slot.address = merge(slot.address, data, strb) & 0xFF
            elif addr == ROT_SLOT_TYPE:
                value = merge(slot.slot_type, data, strb)
                if value > 1:
                    return SLVERR
                slot.slot_type = value
            elif addr == ROT_SLOT_BITS:
                slot.bits = merge(slot.bits, data, strb) & 0x1FFF1FFF
            elif addr == ROT_SLOT_OWNER:
                slot.owner = merge(slot.owner, data, strb) & 0xFFFF
            else:
                slot.policy = merge(slot.policy, data, strb) & 0xFFFF
            return OKAY
        if addr in (ROT_SLOT_STATUS, ROT_STATUS):
            return SLVERR
        if ROT_QUEUE_OWNER <= addr < ROT_QUEUE_OWNER + 4 * NUM_QUEUES and addr % 4 == 0:
            queue = self.queues[(addr - ROT_QUEUE_OWNER) // 4]
            if queue.state != QS_DISABLED or strb != 0xF:
                return SLVERR
            queue.owner_tag = data & 0xFFFF
            self._ring_reset(queue)
            return OKAY
        return DECERR

    # -------------------------------------------------------------------------
    # Job processing
    # -------------------------------------------------------------------------
    def eligible(self, queue):
        if queue.state != QS_ACTIVE or queue.sq_head == queue.sq_tail or queue.held is not None:
            return False
        pending = (queue.cq_tail - queue.cq_head) % queue.cq_size
        return pending < queue.cq_size - 1

    def settle(self, together=None, only=None, hold=None):
        """Runs every eligible job to completion, queue by queue, and returns
        the completions in the order each queue retires them.

        together maps a queue to the number of its jobs granted at once, on
        both threads, so that an error in the first cannot hold back the
        second. The next record written by the queue hold is issued but its
        write response is not taken, until respond(hold). That queue runs no
        further job before then."""
        done = []
        together = together or {}
        for queue in self.queues:
            queue.timer_high = None
        for index, queue in enumerate(self.queues):
            if only is not None and index not in only:
                continue
            forced = max(together.get(index, 0), queue.granted)
            granted = 0
            while True:
                if queue.held is not None:
                    break
                if granted < forced:
                    if queue.sq_head == queue.sq_tail:
                        break
                elif not self.eligible(queue):
                    break
                granted += 1
                done.append(self._run_job(index, queue, index == hold))
            queue.granted = 0
            if queue.state == QS_DRAINING:
                queue.state = QS_DISABLED
        return done

    def _run_job(self, index, queue, hold=False):
        sq_index = queue.sq_head
        queue.sq_head = (queue.sq_head + 1) % queue.sq_size
        desc_addr = queue.sq_base + 64 * sq_index
        status, dst, result = self._execute(desc_addr, queue)
        if status == ST_OK and index in self.fault_queues:
            self.fault_queues.discard(index)
            status, result = ST_FAULT, b""
        written_result = b""
        result_known = True
        if status == ST_OK:
            resp = self.memory.span_error("WR", dst, len(result))
            if resp != OKAY:
                status = ST_WRITE_ERROR
                result_known = False
            else:
                self.memory.write(dst, result)
                written_result = result
        if is_queue_error(status) and queue.state != QS_ERROR:
            queue.state = QS_ERROR
            queue.error = (1 << 31) | (sq_index << 16) | status
        return self._complete(index, queue, sq_index, status, written_result, dst, result_known, hold)

    def _execute(self, desc_addr, queue):
        if self.memory.span_error("RD", desc_addr, 64) != OKAY:
            return ST_DMA_ERROR, 0, b""
        desc = Descriptor.unpack(self.memory.read(desc_addr, 64))
        malformed = check_descriptor(desc)
        if malformed is not None:
            return malformed, desc.dst, b""
        if desc.opcode not in self.supported:
            return ST_UNSUPPORTED, desc.dst, b""
        key = None
        if desc.flags & FLAG_KEY_SLOT:
            key = self._slot_key(desc, queue.owner_tag)
            if key is None:
                return ST_KEY_ACCESS, desc.dst, b""
        lengths = input_layout(desc)
        if self.memory.span_error("RD", desc.src, sum(lengths)) != OKAY:
            return ST_DMA_ERROR, desc.dst, b""
        operands = []
        offset = 0
        for length in lengths:
            operands.append(from_bytes(self.memory.read(desc.src + offset, length)))
            offset += length
        if desc.opcode == OP_RSA_CRT:
            status, value = compute_rsa_crt(operands, key)
        else:
            status, value = compute(desc.opcode, operands)
        if status != ST_OK:
            return status, desc.dst, b""
        return ST_OK, desc.dst, to_bytes(value, desc.n_bytes)

    def _slot_key(self, desc, owner_tag):
        """The slot's key fields when the job may use them, or None."""
        slot = self.slots[desc.slot]
        usable = (
            slot.state == SS_READY
            and slot.owner == owner_tag
            and slot.policy >> POLICY_BIT.get(desc.opcode, 15) & 1
            and slot.slot_type == SLOT_TYPE_OF.get(desc.opcode)
            and desc.n_bytes == (slot.bits & 0x1FFF) // 8 + bool(slot.bits & 7)
        )
        if not usable:
            return None
        return {name: slot_field(slot, base, words) for name, (base, words) in RSA_SLOT_FIELDS.items()}

    def _complete(self, index, queue, sq_index, status, result, dst, result_known, hold=False):
        address = queue.cq_base + 16 * queue.cq_tail
        record = Completion(
            queue=index,
            address=address,
            sq_index=sq_index,
            status=status,
            result_bytes=len(result),
            phase=queue.phase,
            written=False,
            dst=dst,
            result=result,
            result_known=result_known,
        )
        if queue.dropping:
            self._count(queue, record)
            queue.drop_count += 1
            return record
        # The record's bytes land with its write beat, ahead of the response.
        if self.memory.span_error("WR", address, 16) == OKAY:
            record.written = True
            self.memory.write(address, pack_record(record))
        if hold:
            queue.held = record
        else:
            self._retire(queue, record)
        return record

    def respond(self, index):
        """Takes the write response of the queue's held record and returns
        the record."""
        queue = self.queues[index]
        record = queue.held
        queue.held = None
        self._retire(queue, record)
        return record

    @staticmethod
    def _count(queue, record):
        queue.job_count += 1
        if record.status != ST_OK:
            queue.err_count += 1

    def _retire(self, queue, record):
        self._count(queue, record)
        if not record.written:
            # Later records of the queue are dropped.
            queue.dropping = True
            queue.tail_known = False
            queue.state = QS_ERROR
            queue.error = (1 << 31) | (queue.cq_tail << 16) | ST_WRITE_ERROR
        elif not self.pending(queue) and not queue.ahead:
            queue.timer_running = True
            queue.timer_low = 0
            queue.timer_high = None
        queue.ahead = False
        queue.cq_tail = (queue.cq_tail + 1) % queue.cq_size
        if queue.cq_tail == 0:
            queue.phase ^= 1


def merge(old, new, strb):
    value = old
    for byte in range(4):
        if strb >> byte & 1:
            value = (value & ~(0xFF << 8 * byte)) | (new & (0xFF << 8 * byte))
    return value & 0xFFFFFFFF


def pack_record(record, total_cycles=0, exec_cycles=0):
    value = (
        record.sq_index
        | (record.status << 16)
        | (total_cycles << 32)
        | (exec_cycles << 64)
        | (record.result_bytes << 96)
        | (record.phase << 127)
    )
    return value.to_bytes(16, "little")
