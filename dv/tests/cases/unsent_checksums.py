"""TCP and UDP over IPv4 and IPv6 whose actions write image bytes that no sent header holds."""

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Ether
from scapy.packet import Raw

from lgsmodel import phv as P
from lgsmodel import stage as S
from lgsmodel.parser import CSUM_IPV4, CSUM_IPV6, CSUM_TCP, CSUM_UDP

DESCRIPTION = __doc__
STAGES = 2
MAC = dict(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")

# parse states
ETH, IPV4, IPV6, TCP_STATE, UDP_STATE = 1, 2, 3, 4, 5

# header image: (first byte, length, header id); no parse entry marks the tail id
IMAGE = {
    "eth": (4, 14, 0),
    "ipv4": (38, 20, 1),
    "ipv6": (58, 40, 2),
    "tcp": (98, 20, 3),
    "udp": (118, 8, 4),
    "tail": (236, 20, 40),
}
UNUSED_ID = 63

# protocol in B8, first byte of the IP header in B9
B_PROTO = 8
B_VERSION = 9
PROTO_TCP = 6
PROTO_UDP = 17

# the tail words W59 to W63, one per stage
TAIL_WORD = 59
TAIL_WORDS = 5
ACT_TAIL = 1

# stage 0 TCAM rows: one per L4 and IP kind, each with an action that writes the headers that
# such a frame does not have
ACT_ABSENT = {(PROTO_TCP, 4): 2, (PROTO_TCP, 6): 3, (PROTO_UDP, 4): 4, (PROTO_UDP, 6): 5}
ZERO_BYTE = 448


def hid(name):
    return IMAGE[name][2]


def header_ids():
    ids = [UNUSED_ID] * 256
    for first, length, header in IMAGE.values():
        for k in range(first, first + length):
            ids[k] = header
    return ids


def tail_value(stage):
    """A nonzero immediate of each stage."""
    return (0x9E37_79B9 * (stage + 1)) & 0xFFFF_FFFF or 1


def tail_op(stage):
    return S.op(S.ALU_SET, P.W(TAIL_WORD + stage % TAIL_WORDS), src_kind=S.SRC_IMMEDIATE,
                src=tail_value(stage))


def absent_ops(proto, version):
    """Writes into the image bytes of the other L4 header and of the other IP header.

    W29 bits [15:0] and W30 are UDP bytes 0 to 5, W31 bits [31:16] the UDP checksum, W25 and
    W28 TCP bytes 2 to 5 and 14 to 17 (the TCP checksum), W15 and W16 IPv6 bytes 2 to 9, and
    W10 and W12 IPv4 bytes 2 to 5 and 10 to 13 (the header checksum).
    """
    if proto == PROTO_TCP:
        ops = [S.op(S.ALU_SET, P.W(29), lsb=0, width=16, src=0x1357),
               S.op(S.ALU_SET, P.W(30), src=0x2468_ACE0),
               S.op(S.ALU_SET, P.W(31), lsb=16, width=16, src=0xBEEF)]
    else:
        ops = [S.op(S.ALU_SET, P.W(25), src=0x0F1E_2D3C), S.op(S.ALU_SET, P.W(28), src=0x4B5A_6978)]
    if version == 4:
        ops += [S.op(S.ALU_SET, P.W(15), src=0x8796_A5B4), S.op(S.ALU_SET, P.W(16), src=0xC3D2_E1F0)]
    else:
        ops += [S.op(S.ALU_SET, P.W(10), src=0x1122_3344), S.op(S.ALU_SET, P.W(12), src=0x5566_7788)]
    return ops


def entries():
    """Parse entries in priority order, as keyword sets of parser.parse_entry."""
    eth = dict(run_len=14, run_dst=IMAGE["eth"][0], marks=[hid("eth")], shift=14)
    out = [
        dict(value_state=ETH, value_la=0x0800 << 16, mask_la=0xFFFF_0000, next_state=IPV4,
             next_off0=0, next_off1=8, **eth),
        dict(value_state=ETH, value_la=0x86DD << 16, mask_la=0xFFFF_0000, next_state=IPV6,
             next_off0=6, next_off1=0, **eth),
        dict(value_state=ETH, accept=1, **eth),
    ]

    ipv4 = dict(run_len=20, run_dst=IMAGE["ipv4"][0], marks=[hid("ipv4")], shift=20, csum=CSUM_IPV4,
                lc_en=1, lc_off=2, lc_add=0, extracts=[(9, 1, P.B(B_PROTO)), (0, 1, P.B(B_VERSION))])
    out += [
        dict(value_state=IPV4, value_la=0x4500_0000 | PROTO_TCP, mask_la=0xFF00_00FF, next_state=TCP_STATE,
             **ipv4),
        dict(value_state=IPV4, value_la=0x4500_0000 | PROTO_UDP, mask_la=0xFF00_00FF, next_state=UDP_STATE,
             **ipv4),
        dict(value_state=IPV4, value_la=0x4500_0000, mask_la=0xFF00_0000, accept=1, **ipv4),
    ]

    ipv6 = dict(run_len=40, run_dst=IMAGE["ipv6"][0], marks=[hid("ipv6")], shift=40, csum=CSUM_IPV6,
                lc_en=1, lc_off=4, lc_add=40, extracts=[(6, 1, P.B(B_PROTO)), (0, 1, P.B(B_VERSION))])
    out += [
        dict(value_state=IPV6, value_la=PROTO_TCP << 24, mask_la=0xFF00_0000, next_state=TCP_STATE, **ipv6),
        dict(value_state=IPV6, value_la=PROTO_UDP << 24, mask_la=0xFF00_0000, next_state=UDP_STATE, **ipv6),
        dict(value_state=IPV6, accept=1, **ipv6),
    ]

    out.append(dict(value_state=TCP_STATE, accept=1, run_len=20, run_dst=IMAGE["tcp"][0], marks=[hid("tcp")],
                    csum=CSUM_TCP, shift=20))
    out.append(dict(value_state=UDP_STATE, accept=1, run_len=8, run_dst=IMAGE["udp"][0], marks=[hid("udp")],
                    csum=CSUM_UDP, shift=8))
    return out


def program(fw, stages=STAGES, absent_headers=False):
    """Parse graph, header ids and the tail writes of every stage, then a commit.

    With absent_headers, stage 0 also writes the headers that the frame does not have, chosen
    by TCAM rows on the protocol and the IP version.
    """
    for index, fields in enumerate(entries()):
        fw.parser_entry(index, **fields)
    fw.parser_global(ETH, init_off0=12, init_off1=14)
    fw.deparse_hdr_ids(header_ids())
    fw.deparse_global(cpu_port=0)
    for stage in range(stages):
        fw.action_word(stage, ACT_TAIL, S.action_word([tail_op(stage)]))
        fw.stage_policy(stage, default_action=ACT_TAIL)
    if absent_headers:
        key = [ZERO_BYTE] * 16 + [B_PROTO, B_VERSION]
        fw.xbar_select(0, key)
        for row, ((proto, version), action) in enumerate(sorted(ACT_ABSENT.items())):
            fw.action_word(0, action, S.action_word([tail_op(0)] + absent_ops(proto, version)))
            fw.tcam_write(0, row, proto << 56 | version << 52, 0xFF << 56 | 0xF << 52, action)
    fw.commit()


def traffic(rng, count):
    """TCP and UDP frames over IPv4 and IPv6, each with checksums computed by scapy."""
    out = []
    for n in range(count):
        if n % 4 < 2:
            ip = IP(src="10.%d.%d.1" % (rng.randrange(256), rng.randrange(256)),
                    dst="10.0.%d.2" % rng.randrange(256), ttl=rng.randrange(1, 256), id=rng.randrange(65536))
        else:
            ip = IPv6(src="2001:db8::%x" % rng.randrange(65536), dst="2001:db8:1::%x" % rng.randrange(65536),
                      hlim=rng.randrange(1, 256))
        ports = dict(sport=rng.randrange(65536), dport=rng.randrange(65536))
        if n % 2:
            l4 = UDP(**ports)
        else:
            l4 = TCP(seq=rng.getrandbits(32), ack=rng.getrandbits(32), flags=rng.choice(["S", "A", "PA"]),
                     window=rng.randrange(65536), urgptr=rng.randrange(65536), **ports)
        payload = Raw(bytes(rng.randrange(256) for _ in range(rng.randrange(0, 120))))
        frame = bytes(Ether(**MAC) / ip / l4 / payload)
        out.append((rng.randrange(4), frame + bytes(max(0, 60 - len(frame)))))
    return out


def l4_layer(packet):
    """The TCP or UDP layer of a dissected frame, or None."""
    for cls in (TCP, UDP):
        if cls in packet:
            return packet[cls]
    return None


def l4_rebuilt_checksum(packet):
    """The TCP or UDP checksum that scapy computes for the frame's own bytes."""
    copy = packet.copy()
    layer = l4_layer(copy)
    del layer.chksum
    return l4_layer(Ether(bytes(copy))).chksum
