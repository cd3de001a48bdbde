# =============================================================================
# gen_top_ed25519.py : top-level scripts of the Ed25519 job formats
# =============================================================================

import ipk_ed25519 as ed
import ipk_model as m
from ipk_script import POLL_TIMEOUT


def test_ed25519_formats(script):
    """Descriptors of both Ed25519 job types, which this release checks and
    then answers UNSUPPORTED."""
    script.start()
    rng = script.rng
    seed = rng.randbytes(32)
    modulus = rng.getrandbits(128) | 1 << 127 | 1
    modadd = [m.to_bytes(5, 16), m.to_bytes(6, 16), m.to_bytes(modulus, 16)]

    script.comment("well-formed descriptors, inline and with KEY_SLOT")
    queue = 0
    script.setup_queue(queue, sq_size=16, cq_size=16)
    for e_bytes in (0, 3, ed.MESSAGE_LIMIT):
        script.job(queue, m.OP_ED25519_SIGN, 32, e_bytes, [rng.randbytes(e_bytes), seed])
    script.job(queue, m.OP_ED25519_SIGN, 32, 5, [rng.randbytes(5)], flags=m.FLAG_KEY_SLOT, slot=2)
    script.job(queue, m.OP_ED25519_PUBKEY, 32, 0, [seed])
    script.job(queue, m.OP_ED25519_PUBKEY, 32, 0xFFFF, [seed])
    script.job(queue, m.OP_ED25519_PUBKEY, 32, 0, [], flags=m.FLAG_KEY_SLOT, slot=5)
    script.job(queue, m.OP_MODADD, 16, 0, modadd)
    script.doorbell(queue)
    script.complete()
    script.check_queue(queue)

    script.comment("malformed descriptors stop their queue before any operand is read")
    cases = [
        dict(opcode=m.OP_ED25519_SIGN, n_bytes=32, e_bytes=ed.MESSAGE_LIMIT + 1),
        dict(opcode=m.OP_ED25519_SIGN, n_bytes=32, e_bytes=0xFFFF),
        dict(opcode=m.OP_ED25519_SIGN, n_bytes=31, e_bytes=3),
        dict(opcode=m.OP_ED25519_PUBKEY, n_bytes=64, e_bytes=0),
        dict(opcode=m.OP_ED25519_SIGN, n_bytes=32, e_bytes=3, flags=m.FLAG_GEN_POINT),
        dict(opcode=m.OP_ED25519_PUBKEY, n_bytes=32, e_bytes=0, flags=m.FLAG_GEN_POINT | m.FLAG_KEY_SLOT),
        dict(opcode=m.OP_ED25519_PUBKEY, n_bytes=32, e_bytes=0, reserved0=1),
    ]
    operands = [rng.randbytes(64), seed]
    for index, fields in enumerate(cases):
        queue = 1 + index
        script.setup_queue(queue, sq_size=4, cq_size=4)
        fields = dict(fields)
        opcode, length, e_bytes = fields.pop("opcode"), fields.pop("n_bytes"), fields.pop("e_bytes")
        script.comment("case %s" % " ".join("%s=%s" % item for item in sorted(cases[index].items())))
        desc = script.job(queue, opcode, length, e_bytes, operands, **fields)
        script.job(queue, m.OP_MODADD, 16, 0, modadd)
        script.doorbell(queue)
        script.complete(together={queue: 2})
        script.check_noread(desc.src, sum(len(op) for op in operands))
        script.check_queue(queue)

    script.comment("slot type 2 is refused and policy bits 5 and 6 are held")
    script.rot_wr(m.ROT_SLOT_SEL, 1)
    script.rot_wr(m.ROT_SLOT_CMD, m.CMD_LOAD, expect=m.OKAY)
    script.rot_wr(m.ROT_SLOT_TYPE, ed.SLOT_TYPE_ED25519, expect=m.SLVERR)
    script.rot_rd(m.ROT_SLOT_TYPE)
    script.rot_wr(m.ROT_SLOT_POLICY, 1 << ed.POLICY_BIT[m.OP_ED25519_SIGN] | 1 << ed.POLICY_BIT[m.OP_ED25519_PUBKEY])
    script.rot_rd(m.ROT_SLOT_POLICY)
    script.rot_wr(m.ROT_SLOT_CMD, m.CMD_ZEROIZE, expect=m.OKAY)
    script.rot_poll(m.ROT_SLOT_STATUS, 0x7, "EQ", m.SS_EMPTY, POLL_TIMEOUT)
    script.rot_rd(m.ROT_SLOT_STATUS)


DEFAULT = [
    ("ed25519_formats", 133, "Ed25519 descriptors answered UNSUPPORTED or MALFORMED", test_ed25519_formats),
]
LONG = []
