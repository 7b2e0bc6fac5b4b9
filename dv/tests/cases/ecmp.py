"""ECMP split: the egress port is two bits of hash0 over the outer IPv4 5-tuple."""

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

from lgsmodel import phv as P
from lgsmodel import stage as S

from . import basic_graph as G

DESCRIPTION = __doc__
STAGES = 1

STAGE = 0
SEED = 0x0EC3_0000
MASK = (1 << 13) - 1
SHIFT = 7
ACTION_ECMP = 1


def program(fw):
    G.program(fw)
    fw.xbar_select(STAGE, G.key_select({k: n for k, n in enumerate(G.five_tuple_bytes())}))
    fw.hash_cfg(STAGE, seed0=SEED, mask=MASK)

    # bits 7:2 of the egress port come from the parser, which wrote the ingress port (0 to 3)
    fw.action_word(STAGE, ACTION_ECMP, S.action_word([
        S.op(S.ALU_SET, P.B(P.B_EGRESS_PORT), lsb=0, width=2, src_kind=S.SRC_HASH0, shift=SHIFT),
    ]))
    fw.stage_policy(STAGE, default_action=ACTION_ECMP)
    fw.commit()


def traffic(rng, count):
    """TCP and UDP frames of random IPv4 5-tuples."""
    out = []
    for _ in range(count):
        ip = IP(src="10.%d.0.1" % rng.randrange(256), dst="10.0.%d.1" % rng.randrange(256))
        ports = dict(sport=rng.randrange(65536), dport=rng.randrange(65536))
        l4 = UDP(**ports) if rng.random() < 0.5 else TCP(**ports)
        out.append((rng.randrange(4), bytes(Ether(**G.MAC) / ip / l4 / Raw(b"e" * 20))))
    return out
