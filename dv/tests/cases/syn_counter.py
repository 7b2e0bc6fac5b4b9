"""Per-flow TCP SYN counter in stateful array 0 of stage 0, indexed by hash0 of the 5-tuple."""

from scapy.layers.inet import IP, TCP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

from lgsmodel import phv as P
from lgsmodel import stage as S

from . import basic_graph as G

DESCRIPTION = __doc__
STAGES = 1

STAGE = 0
ARRAY = 0
SEED = 0x5EED_0001
MASK = (1 << 13) - 1
ACTION_SYN = 1
H_COUNT = 12


def program(fw):
    G.program(fw)
    select = {k: n for k, n in enumerate(G.five_tuple_bytes())}
    select[16] = G.byte("tcp", 13)
    select[17] = P.cnt_phv_bytes(P.B(G.B_PROTO))[0]
    fw.xbar_select(STAGE, G.key_select(select))
    fw.hash_cfg(STAGE, seed0=SEED, mask=MASK)

    # lo += 1, output the new count
    fw.salu_program(STAGE, ARRAY, 0, S.salu_program(
        updates=[S.salu_update(lo_op=2, lo_src=2, out=2)] * 4, k0=1))
    fw.action_word(STAGE, ACTION_SYN, S.action_word(
        salu0=S.salu_ctl(0, S.index_sel(S.IDX_HASH0), out_dst=P.H(H_COUNT))))

    # syn set, ack clear, protocol tcp
    fw.tcam_write(STAGE, 0, 0x02 << 56 | 6 << 48, 0x12 << 56 | 0xFF << 48, ACTION_SYN)
    fw.commit()


def flows(count):
    return [("10.0.0.%d" % i, "10.0.1.%d" % (i * 7 % 256), 1000 + i, 80) for i in range(count)]


def traffic(rng, count, flow_count=20):
    """TCP frames of a few flows with mixed flags; about a third are SYN only."""
    out = []
    for _ in range(count):
        src, dst, sport, dport = rng.choice(flows(flow_count))
        flags = rng.choice(["S", "S", "SA", "A", "F", "R"])
        frame = bytes(Ether(**G.MAC) / IP(src=src, dst=dst) / TCP(sport=sport, dport=dport, flags=flags)
                      / Raw(b"z" * 10))
        out.append((rng.randrange(4), frame))
    return out
