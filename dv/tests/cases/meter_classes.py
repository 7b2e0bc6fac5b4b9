"""Metered rate classes: DSCP picks a meter and counter in stage 0, red is dropped in stage 1."""

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether

from lgsmodel import phv as P
from lgsmodel import stage as S

from . import basic_graph as G

DESCRIPTION = __doc__
STAGES = 2

B_COLOR = 11
ACTION_METER = 1
ACTION_RED = 1
ACTION_YELLOW = 2
YELLOW_QUEUE = 1

# dscp (None for any) -> meter and counter index
CLASSES = [(46, 1), (34, 2), (None, 0)]

# meter index -> cir, cbs, pir, pbs (rates in 2^-16 bytes per cycle)
METERS = {
    0: (1 << 12, 1000, 1 << 13, 2000),
    1: (1 << 16, 3000, 1 << 17, 6000),
    2: (1 << 14, 1500, 1 << 15, 3000),
}


def program(fw):
    G.program(fw)

    fw.xbar_select(0, G.key_select({16: G.byte("ipv4", 1)}))
    fw.action_word(0, ACTION_METER, S.action_word(cntmtr=S.cntmtr_ctl(
        cnt_index=S.index_sel(S.IDX_ACTION_DATA), mtr_index=S.index_sel(S.IDX_ACTION_DATA),
        color_dst=P.B(B_COLOR))))
    for index, (dscp, meter) in enumerate(CLASSES):
        value, mask = (dscp << 58, 0xFC << 56) if dscp is not None else (0, 0)
        fw.tcam_write(0, index, value, mask, ACTION_METER, meter)

    fw.xbar_select(1, G.key_select({16: P.cnt_phv_bytes(P.B(B_COLOR))[0]}))
    fw.action_word(1, ACTION_RED, S.action_word(
        [S.op(S.ALU_SET, P.B(P.B_EGRESS_FLAGS), lsb=0, width=1, src=1)]))
    fw.action_word(1, ACTION_YELLOW, S.action_word(
        [S.op(S.ALU_SET, P.B(P.B_EGRESS_QUEUE), src=YELLOW_QUEUE)]))
    fw.tcam_write(1, 0, 2 << 56, 0xFF << 56, ACTION_RED)
    fw.tcam_write(1, 1, 1 << 56, 0xFF << 56, ACTION_YELLOW)

    for meter, (cir, cbs, pir, pbs) in METERS.items():
        fw.meter_cfg(0, meter, cir, cbs, pir, pbs)
    fw.commit()


def meter_of(tos):
    for dscp, meter in CLASSES:
        if dscp is None or tos >> 2 == dscp:
            return meter


def traffic(rng, count):
    """UDP frames of 60 to 1,399 bytes in the three DSCP classes and one unlisted one."""
    out = []
    for _ in range(count):
        tos = rng.choice([46 << 2, 34 << 2, 0, 8])
        frame = bytes(Ether(**G.MAC) / IP(src="1.1.1.1", dst="2.2.2.2", tos=tos) / UDP(sport=1, dport=2))
        out.append((rng.randrange(4), frame + bytes(rng.randrange(60, 1400) - len(frame))))
    return out
