"""VXLAN with outer and inner fields rewritten, so that both levels of L4 checksum change."""

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.l2 import Ether
from scapy.layers.vxlan import VXLAN
from scapy.packet import Raw

from lgsmodel import phv as P
from lgsmodel import stage as S

from . import basic_graph as G

DESCRIPTION = __doc__
STAGES = 2

ACTION_REWRITE = 1
ACTION_INNER_TCP = 1
ACTION_INNER_UDP = 2

OUTER_DST = 0x0A63_0001
OUTER_SPORT = 0xC001
VNI = 0x00ABCD
INNER_SRC = 0xC0A8_6401
INNER_DPORT = 8080


def program(fw):
    G.program(fw)

    # stage 0: outer destination and source port, vni, inner source and ttl
    fw.action_word(0, ACTION_REWRITE, S.action_word([
        S.op(S.ALU_SET, P.W(G.word("ipv4", 16)), src_kind=S.SRC_ACTION_DATA),
        S.op(S.ALU_SET, P.W(G.word("udp")), lsb=16, width=16, src=OUTER_SPORT),
        S.op(S.ALU_SET, P.W(G.word("vxlan", 4)), lsb=8, width=24, src=VNI),
        S.op(S.ALU_SET, P.W(G.word("inner_ipv4", 12)), src=INNER_SRC),
        S.op(S.ALU_SUB, P.W(G.word("inner_ipv4", 8)), lsb=24, width=8, src=1),
    ]))
    fw.stage_policy(0, default_action=ACTION_REWRITE, default_data=OUTER_DST)

    # stage 1: inner destination port by inner protocol, so no byte of an absent header is written
    fw.xbar_select(1, G.key_select({16: P.cnt_phv_bytes(P.B(G.B_INNER_PROTO))[0]}))
    fw.action_word(1, ACTION_INNER_TCP, S.action_word([
        S.op(S.ALU_SET, P.W(G.word("inner_tcp")), lsb=0, width=16, src=INNER_DPORT)]))
    fw.action_word(1, ACTION_INNER_UDP, S.action_word([
        S.op(S.ALU_SET, P.W(G.word("inner_udp")), lsb=0, width=16, src=INNER_DPORT)]))
    fw.tcam_write(1, 0, 6 << 56, 0xFF << 56, ACTION_INNER_TCP)
    fw.tcam_write(1, 1, 17 << 56, 0xFF << 56, ACTION_INNER_UDP)
    fw.commit()


def expected(frame):
    """The egress frame with every checksum recomputed by scapy."""
    pkt = Ether(frame)
    outer_ip, outer_udp = pkt[IP], pkt[UDP]
    inner = pkt[VXLAN].payload
    inner_ip = inner[IP]
    inner_l4 = inner_ip.payload
    outer_ip.dst = "%d.%d.%d.%d" % tuple(OUTER_DST.to_bytes(4, "big"))
    outer_udp.sport = OUTER_SPORT
    pkt[VXLAN].vni = VNI
    inner_ip.src = "%d.%d.%d.%d" % tuple(INNER_SRC.to_bytes(4, "big"))
    inner_ip.ttl = (inner_ip.ttl - 1) & 0xFF
    inner_l4.dport = INNER_DPORT
    keep = [layer for layer in (outer_udp, inner_l4) if isinstance(layer, UDP) and layer.chksum == 0]
    for layer in (outer_ip, outer_udp, inner_ip, inner_l4):
        if not any(layer is unused for unused in keep):
            del layer.chksum
    return bytes(pkt)


def traffic(rng, count):
    """VXLAN frames over IPv4 with inner TCP or UDP; some UDP checksums are zero (unused)."""
    out = []
    for _ in range(count):
        l4 = rng.choice([TCP(sport=rng.randrange(65536), dport=rng.randrange(65536),
                             flags=rng.choice(["S", "A", "PA"]), seq=rng.getrandbits(32)),
                         UDP(sport=rng.randrange(65536), dport=rng.randrange(65536))])
        if isinstance(l4, UDP) and rng.random() < 0.15:
            l4.chksum = 0
        inner = (Ether(src="02:00:00:00:01:01", dst="02:00:00:00:01:02")
                 / IP(src="10.%d.0.1" % rng.randrange(256), dst="10.2.0.%d" % rng.randrange(256),
                      ttl=rng.randrange(1, 256), id=rng.randrange(65536))
                 / l4 / Raw(rng.randbytes(rng.randrange(0, 80))))
        outer_udp = UDP(sport=rng.randrange(49152, 65536), dport=G.VXLAN_PORT)
        if rng.random() < 0.15:
            outer_udp.chksum = 0
        frame = bytes(Ether(**G.MAC) / IP(src="172.16.0.1", dst="172.16.%d.2" % rng.randrange(256))
                      / outer_udp / VXLAN(flags=0x08, vni=rng.randrange(1 << 24)) / inner)
        out.append((rng.randrange(4), frame))
    return out
