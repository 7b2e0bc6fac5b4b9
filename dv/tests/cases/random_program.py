"""Random actions, stateful programs, counters, meters and lookups in every stage over the basic graph."""

import random

from lgsmodel import phv as P
from lgsmodel import stage as S

from . import basic_graph as G

DESCRIPTION = __doc__
STAGES = 1
ACTIONS = 16
TCAM_ROWS = 12
METER_COUNT = 8

# containers that are never emitted, and header fields that are; W containers are all image
# bytes, which the L4 checksums cover, so scratch stays in B and H
SCRATCH = [P.B(i) for i in range(8, 16)] + [P.H(i) for i in range(8, 16)]
FIELDS = [
    (P.W(G.word("ipv4", 8)), 24, 8),
    (P.W(G.word("ipv4")), 16, 8),
    (P.W(G.word("ipv4", 12)), 0, 32),
    (P.W(G.word("ipv4", 16)), 0, 16),
    (P.W(G.word("tcp")), 0, 16),
    (P.W(G.word("tcp")), 16, 16),
    (P.W(G.word("udp")), 16, 16),
    (P.W(G.word("vlan0")), 16, 12),
    (P.W(G.word("ipv6", 36)), 0, 32),
    (P.B(P.B_EGRESS_PORT), 0, 8),
    (P.B(P.B_EGRESS_QUEUE), 0, 4),
    (P.B(P.B_MIRROR_SESSION), 0, 8),
]
KEY_POOL = ([G.byte("ipv4", 12 + i) for i in range(8)] + [G.byte("ipv4", 1), G.byte("ipv4", 8)]
            + [G.byte("tcp", i) for i in range(4)] + [G.byte("udp", i) for i in range(4)]
            + [G.byte("eth", i) for i in range(12, 14)] + list(range(0, 16)) + list(range(80, 96))
            + [448])


def random_op(rng):
    if rng.random() < 0.7:
        dst = rng.choice(SCRATCH)
        width = P.WIDTH[P.cnt_split(dst)[0]]
        lsb = rng.randrange(width)
        width = rng.randrange(1, 33)
    else:
        dst, lsb, width = rng.choice(FIELDS)
    kind = rng.choice([S.SRC_CONTAINER, S.SRC_ACTION_DATA, S.SRC_IMMEDIATE, S.SRC_HASH0, S.SRC_HASH1])
    if kind == S.SRC_IMMEDIATE:
        src = rng.getrandbits(32)
    else:
        src = rng.choice(SCRATCH + [f[0] for f in FIELDS] + [P.B(0), P.H(0), P.H(1)])
    opcode = rng.choice([S.ALU_SET, S.ALU_ADD, S.ALU_SUB, S.ALU_AND, S.ALU_OR, S.ALU_XOR, S.ALU_NOT,
                         S.ALU_SHL, S.ALU_SHR, S.ALU_MIN, S.ALU_MAX])
    return S.op(opcode, dst, lsb=lsb, width=width, src_kind=kind, src=src, shift=rng.randrange(32))


def random_index(rng):
    kind = rng.randrange(4)
    return S.index_sel(kind, cnt=rng.choice(SCRATCH + [P.B(0), P.H(G.H_SPORT)]), shift=rng.randrange(8))


def random_salu(rng):
    def update():
        return S.salu_update(lo_op=rng.randrange(8), lo_src=rng.randrange(4), hi_op=rng.randrange(8),
                             hi_src=rng.randrange(4), out=rng.randrange(8))
    return S.salu_program(updates=[update() for _ in range(4)], cconst0=rng.getrandbits(32),
                          cconst1=rng.choice([0, 1, 100, rng.getrandbits(32)]), k0=rng.choice([1, rng.getrandbits(32)]),
                          k1=rng.getrandbits(32), func0=rng.randrange(8), asel0=rng.randrange(8),
                          bsel0=rng.randrange(8), func1=rng.randrange(8), asel1=rng.randrange(8),
                          bsel1=rng.randrange(8))


def random_word(rng):
    ops = [(rng.randrange(32), random_op(rng)) for _ in range(rng.randrange(0, 9))]
    salu = [S.salu_ctl(rng.randrange(4), random_index(rng), opnd0=rng.choice(SCRATCH + [0xC0]),
                       opnd1=rng.choice(SCRATCH + [P.H(0)]),
                       out_dst=rng.choice(SCRATCH + [None]))
            if rng.random() < 0.5 else 0 for _ in range(2)]
    cntmtr = 0
    if rng.random() < 0.5:
        cntmtr = S.cntmtr_ctl(cnt_index=random_index(rng) if rng.random() < 0.7 else None,
                              mtr_index=S.index_sel(S.IDX_ACTION_DATA) if rng.random() < 0.4 else None,
                              color_src=rng.choice([0xC0, P.B(9), P.B(10)]),
                              color_dst=rng.choice(SCRATCH + [None]))
    hdr_clear = 1 << G.hid("vlan0") if rng.random() < 0.05 else 0
    if rng.random() < 0.1:
        ops.append((rng.randrange(32), S.op(S.ALU_SET, P.B(P.B_EGRESS_FLAGS), src=rng.choice([1, 2, 3]))))
    return S.action_word(ops, hdr_clear=hdr_clear, salu0=salu[0], salu1=salu[1], cntmtr=cntmtr)


def program(fw, seed=1, stages=1):
    rng = random.Random(seed)
    G.program(fw)
    for stage in range(stages):
        select = [rng.choice(KEY_POOL) for _ in range(64)]
        select[0], select[1] = P.cnt_phv_bytes(P.B(P.B_INGRESS_PORT))[0], P.cnt_phv_bytes(P.B(G.B_PROTO))[0]
        select[2:16] = [448] * 14
        fw.xbar_select(stage, select)
        fw.hash_cfg(stage, seed0=rng.getrandbits(32), seed1=rng.getrandbits(32), mask=rng.getrandbits(64))
        fw.stage_policy(stage, default_action=rng.randrange(ACTIONS), default_data=rng.getrandbits(32),
                        tcam_first=rng.randrange(2))
        for index in range(ACTIONS):
            fw.action_word(stage, index, random_word(rng))
        for array in range(2):
            for prog in range(4):
                fw.salu_program(stage, array, prog, random_salu(rng))

        # exact keys on ingress port and protocol, so most packets can hit
        for port in range(4):
            for proto in (6, 17):
                if rng.random() < 0.6:
                    fw.exact_insert(stage, bytes([port, proto]) + bytes(14), rng.randrange(ACTIONS),
                                    rng.getrandbits(32))
        for row in range(TCAM_ROWS):
            value = mask = 0
            for _ in range(rng.randrange(1, 3)):
                at = 8 * rng.randrange(8)
                mask |= 0xFF << at
                value |= rng.choice([0x00, 0x00, 0x06, 0x11, 0x40, 0x45, rng.randrange(256)]) << at
            fw.tcam_write(stage, rng.randrange(16), value, mask, rng.randrange(ACTIONS), rng.getrandbits(32))
        for meter in range(METER_COUNT):
            fw.meter_cfg(stage, meter, rng.randrange(1 << 16), rng.randrange(64, 4000),
                         rng.randrange(1 << 17), rng.randrange(64, 8000), color_aware=rng.random() < 0.3)
    fw.commit()


traffic = G.traffic
