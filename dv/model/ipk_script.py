# =============================================================================
# ipk_script.py : test script writer driven by the reference model
# =============================================================================

import random

import ipk_model as m

RING_REGION = 0x0000_0001_0000_0000
BUFFER_REGION = 0x0000_0002_0000_0000
POLL_TIMEOUT = 20000
RESET_CYCLES = 4


def hexbytes(data):
    return bytes(data).hex() if data else "-"


def job_cycle_bound(desc):
    """Generous cycle bound for one job, used only for time-outs."""
    words = m.words_of(desc.n_bytes)
    per_product = 8 * (words + 3) * (words + 4) // 16 + 150
    if desc.opcode in (m.OP_MODEXP, m.OP_DH):
        # DH blinds its exponent to the length of p plus 64 bits.
        bits = 8 * desc.e_bytes if desc.opcode == m.OP_MODEXP else 8 * max(desc.e_bytes, desc.n_bytes) + 64
        products = bits * 5 // 4 + 64 + 4 * words
    else:
        products = 64 + 4 * words
    return products * per_product + 20000


def exec_rule(status):
    """What the record's exec_cycles must be: jobs that end in fetch or
    load never execute, and a job that completes does."""
    if status in (m.ST_MALFORMED, m.ST_UNSUPPORTED, m.ST_DMA_ERROR, m.ST_KEY_ACCESS):
        return "ZERO"
    if status in (m.ST_OK, m.ST_WRITE_ERROR):
        return "POSITIVE"
    return "ANY"


class Script:
    def __init__(self, name, seed, summary):
        self.name = name
        self.seed = seed
        self.rng = random.Random(seed)
        self.engine = m.Engine()
        self.lines = []
        self.next_ring = RING_REGION
        self.next_buffer = BUFFER_REGION
        self.pending_bound = {}
        self.sw_tail = {}
        self.emit("TEST", name)
        self.emit("SEED", "%d" % seed)
        self.comment(summary)

    # -------------------------------------------------------------------------
    # Output
    # -------------------------------------------------------------------------
    def emit(self, *tokens):
        self.lines.append(" ".join(str(t) for t in tokens))

    def comment(self, text):
        self.lines.append("# " + text)

    def text(self):
        return "\n".join(self.lines + ["END"]) + "\n"

    # -------------------------------------------------------------------------
    # Reset and timing
    # -------------------------------------------------------------------------
    def reset(self, cycles=RESET_CYCLES):
        self.emit("RESET", cycles)
        self.engine.reset()
        self.pending_bound = {}
        self.sw_tail = {}

    def wait_sweep(self):
        self.host_poll(m.REG_STATUS, 0x1, "EQ", 0, POLL_TIMEOUT)
        self.engine.settle_sweep()
        self.emit("TRACK_CLEAR")

    def idle(self, cycles):
        self.emit("IDLE", cycles)

    def start(self):
        self.reset()
        self.wait_sweep()

    # -------------------------------------------------------------------------
    # Register ports
    # -------------------------------------------------------------------------
    def host_wr(self, addr, data, strb=0xF, order="BOTH", expect=None):
        resp = self.engine.host_write(addr, data, strb)
        if expect is not None:
            assert resp == expect, (self.name, hex(addr), resp, expect)
        self.emit("HOST_WR", "%04x" % addr, "%08x" % (data & 0xFFFFFFFF), "%x" % strb,
                  m.RESP_NAME[resp], order)
        return resp

    def host_rd(self, addr, mask=None):
        value, known, resp = self.engine.host_read_masked(addr)
        if mask is not None:
            known &= mask
        self.emit("HOST_RD", "%04x" % addr, "%08x" % (value & known), "%08x" % known, m.RESP_NAME[resp])
        return value

    def host_write_read(self, write_addr, data, read_addr):
        """A write and a read in progress together, on different registers."""
        value, known, read_resp = self.engine.host_read_masked(read_addr)
        write_resp = self.engine.host_write(write_addr, data)
        self.emit("HOST_WR_RD", "%04x" % write_addr, "%08x" % data, m.RESP_NAME[write_resp], "%04x" % read_addr,
                  "%08x" % (value & known), "%08x" % known, m.RESP_NAME[read_resp])

    def host_poll(self, addr, mask, compare, value, timeout):
        self.emit("HOST_POLL", "%04x" % addr, "%08x" % mask, compare, "%08x" % value, timeout)

    def rot_wr(self, addr, data, strb=0xF, order="BOTH", expect=None):
        resp = self.engine.rot_write(addr, data, strb)
        if expect is not None:
            assert resp == expect, (self.name, hex(addr), resp, expect)
        self.emit("ROT_WR", "%03x" % addr, "%08x" % (data & 0xFFFFFFFF), "%x" % strb,
                  m.RESP_NAME[resp], order)
        return resp

    def rot_rd(self, addr, mask=0xFFFFFFFF):
        value, resp = self.engine.rot_read(addr)
        self.emit("ROT_RD", "%03x" % addr, "%08x" % (value & mask), "%08x" % mask, m.RESP_NAME[resp])
        return value

    def rot_poll(self, addr, mask, compare, value, timeout):
        self.emit("ROT_POLL", "%03x" % addr, "%08x" % mask, compare, "%08x" % value, timeout)

    # -------------------------------------------------------------------------
    # Host memory
    # -------------------------------------------------------------------------
    def mem(self, addr, data):
        self.engine.memory.write(addr, data)
        for offset in range(0, len(data), 256):
            self.emit("MEM", "%016x" % (addr + offset), hexbytes(data[offset: offset + 256]))

    def check_mem(self, addr, data):
        for offset in range(0, len(data), 256):
            self.emit("CHECK_MEM", "%016x" % (addr + offset), hexbytes(data[offset: offset + 256]))

    def check_nowrite(self, addr, length):
        self.emit("CHECK_NOWRITE", "%016x" % addr, length)

    def check_noread(self, addr, length):
        self.emit("CHECK_NOREAD", "%016x" % addr, length)

    def err_inject(self, kind, start, end, resp):
        self.engine.memory.errors.append(m.ErrorRange(kind, start, end, resp))
        self.emit("ERR_INJECT", kind, "%016x" % start, "%016x" % end, m.RESP_NAME[resp])

    def err_clear(self):
        self.engine.memory.errors = []
        self.emit("ERR_CLEAR")

    def alloc(self, size, align=1, skew=True):
        """Fresh buffer, with a random byte offset to vary the alignment."""
        base = m.align_up(self.next_buffer, 4096)
        if skew:
            base += self.rng.randrange(0, 4096) // align * align
        self.next_buffer = m.align_up(base + size + 64, 4096)
        return base

    # -------------------------------------------------------------------------
    # Queues
    # -------------------------------------------------------------------------
    def setup_queue(self, queue, sq_size=8, cq_size=8, weight=1, enable=True):
        sq_base = self.next_ring
        cq_base = self.next_ring + 0x40000
        self.next_ring += 0x100000
        self.mem(cq_base, bytes(16 * cq_size))
        page = lambda offset: m.qreg(queue, offset)
        self.host_wr(page(m.Q_SQ_BASE_LO), sq_base & 0xFFFFFFFF)
        self.host_wr(page(m.Q_SQ_BASE_HI), sq_base >> 32)
        self.host_wr(page(m.Q_CQ_BASE_LO), cq_base & 0xFFFFFFFF)
        self.host_wr(page(m.Q_CQ_BASE_HI), cq_base >> 32)
        self.host_wr(page(m.Q_SQ_SIZE), sq_size)
        self.host_wr(page(m.Q_CQ_SIZE), cq_size)
        self.host_wr(page(m.Q_WEIGHT), weight)
        if enable:
            self.enable(queue)

    def post(self, queue, desc, operands=None, bound=None):
        """Writes operands and the descriptor at the software tail."""
        if operands:
            self.mem(desc.src, b"".join(operands))
        state = self.engine.queues[queue]
        index = self.sw_tail.get(queue, 0)
        self.mem(state.sq_base + 64 * index, desc.pack())
        self.sw_tail[queue] = (index + 1) % state.sq_size
        self.pending_bound[queue] = self.pending_bound.get(queue, 0) + (bound or job_cycle_bound(desc))
        return index

    def doorbell(self, queue, order="BOTH"):
        self.host_wr(m.qreg(queue, m.Q_SQ_TAIL), self.sw_tail.get(queue, 0), order=order)

    def enable(self, queue, value=1):
        state = self.engine.queues[queue]
        if value & 1 and state.state == m.QS_DISABLED:
            # Software clears the completion ring before enabling it.
            self.mem(state.cq_base, bytes(16 * state.cq_size))
            self.sw_tail[queue] = 0
        self.host_wr(m.qreg(queue, m.Q_CTRL), value)

    def job(self, queue, opcode, n_bytes, e_bytes, operands, src=None, dst=None, **fields):
        """Posts one job with fresh buffers and returns the descriptor."""
        total = sum(len(op) for op in operands)
        src = src if src is not None else self.alloc(max(total, 1))
        dst = dst if dst is not None else self.alloc(max(n_bytes, 16) + 16)
        desc = m.Descriptor(opcode=opcode, n_bytes=n_bytes, e_bytes=e_bytes, src=src, dst=dst, **fields)
        self.post(queue, desc, operands)
        return desc

    def complete(self, together=None, group="-", timeout=None, check_result=True, queues=None):
        """Lets the model run every eligible job (of the given queues) and
        writes the checks of the records and results, in each queue's order."""
        done = self.engine.settle(together, queues)
        chosen = self.pending_bound if queues is None else {q: self.pending_bound.get(q, 0) for q in queues}
        budget = timeout or sum(chosen.values()) or POLL_TIMEOUT
        for queue in list(chosen):
            self.pending_bound.pop(queue, None)
        checks = []
        for record in done:
            if record.written:
                self.emit("WAIT_RECORD", "%016x" % record.address, record.phase, budget)
                self.emit("CHECK_RECORD", record.queue, "%016x" % record.address, record.sq_index,
                          "%02x" % record.status, record.result_bytes, record.phase, group,
                          exec_rule(record.status))
            if record.status == m.ST_OK and check_result and record.result:
                checks.append(("CHECK_MEM", record.dst, record.result))
                checks.append(("CHECK_NOWRITE", record.dst - 8, 8))
                checks.append(("CHECK_NOWRITE", record.dst + len(record.result), 8))
            elif record.result_known and record.dst:
                checks.append(("CHECK_NOWRITE", record.dst, 64))
        # A failed record write shows only in the queue's ERROR register.
        for queue in sorted({r.queue for r in done if not r.written}):
            self.host_poll(m.qreg(queue, m.Q_ERROR), 0x80000000, "EQ", 0x80000000, budget)
        for kind, addr, payload in checks:
            if kind == "CHECK_MEM":
                self.check_mem(addr, payload)
            else:
                self.check_nowrite(addr, payload)
        return done

    def ack(self, queue):
        """Acknowledges every record of the queue."""
        self.host_wr(m.qreg(queue, m.Q_CQ_HEAD), self.engine.queues[queue].cq_tail)

    def check_dropped(self, records):
        for record in records:
            if not record.written:
                self.check_nowrite(record.address, 16)

    def check_queue(self, queue, offsets=(m.Q_STATE, m.Q_SQ_HEAD, m.Q_SQ_TAIL, m.Q_CQ_HEAD, m.Q_CQ_TAIL,
                                          m.Q_ERROR, m.Q_JOB_COUNT, m.Q_ERR_COUNT, m.Q_DROP_COUNT)):
        for offset in offsets:
            self.host_rd(m.qreg(queue, offset))

    def wait_state(self, queue, state, timeout=POLL_TIMEOUT):
        self.host_poll(m.qreg(queue, m.Q_STATE), 0x3, "EQ", state, timeout)

    def wait_busy(self, threads_mask, timeout=POLL_TIMEOUT):
        """Polls STATUS until the given THREADn_BUSY bits are all set."""
        self.host_poll(m.REG_STATUS, threads_mask, "EQ", threads_mask, timeout)

    def wait_any_busy(self, timeout=POLL_TIMEOUT):
        self.host_poll(m.REG_STATUS, 0x6, "NE", 0, timeout)
