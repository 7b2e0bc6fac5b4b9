"""VXLAN rewrites of outer, inner and checksum fields, in one stage or split over two."""

import socket
import struct

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Ether
from scapy.layers.vxlan import VXLAN
from scapy.packet import Raw
from scapy.utils import checksum

from lgsmodel import phv as P
from lgsmodel import stage as S
from lgsmodel.csum import ones_add

from . import basic_graph as G

DESCRIPTION = __doc__
STAGES = 2

# the low byte of the VNI selects the rewrite
MODE_NONE = 0
MODE_OUTER = 1
MODE_INNER = 2
MODE_BOTH_ONE_STAGE = 3
MODE_INNER_THEN_OUTER = 4
MODE_OUTER_THEN_INNER = 5
MODE_ZERO_OUTER_UDP = 6
MODE_ZERO_INNER_UDP = 7
MODE_IP_CSUM_FIELDS = 8
MODE_V6_OUTER = 9
MODE_V6_BOTH = 10
MODES = range(11)

IPV4_MODES = [MODE_NONE, MODE_OUTER, MODE_INNER, MODE_BOTH_ONE_STAGE, MODE_INNER_THEN_OUTER,
              MODE_OUTER_THEN_INNER, MODE_ZERO_OUTER_UDP, MODE_ZERO_INNER_UDP, MODE_IP_CSUM_FIELDS]
IPV6_MODES = [MODE_NONE, MODE_INNER, MODE_ZERO_OUTER_UDP, MODE_ZERO_INNER_UDP, MODE_V6_OUTER, MODE_V6_BOTH]

PROTO_TCP = 6
PROTO_UDP = 17

OUTER_SRC = 0xAC10_FE01
OUTER_DST = 0x0A63_0001
OUTER_DST_LATE = 0x0A63_0102
OUTER_SPORT = 0xC001
OUTER_SPORT_BOTH = 0xD00D
OUTER_SPORT_LATE = 0xE123
INNER_SRC = 0xC0A8_6401
INNER_SRC_LATE = 0xC0A8_C802
INNER_DST = 0xC0A8_0A0A
INNER_SPORT = 4242
INNER_DPORT = 8080
INNER_DPORT_LATE = 9090
OUTER_IP_CSUM_JUNK = 0xBEEF
INNER_IP_CSUM_JUNK = 0x1234
V6_SRC_HIGH = 0x2001_0DB9
V6_DST_LOW = 0x0000_0A0B

# stage 0 action words
S0_OUTER = 1
S0_BOTH_TCP = 2
S0_BOTH_UDP = 3
S0_INNER_TCP = 4
S0_INNER_UDP = 5
S0_ZERO_OUTER_UDP = 6
S0_IP_CSUM = 7
S0_V6_OUTER = 8
S0_V6_SRC = 9

# stage 1 action words
S1_INNER_TCP = 1
S1_INNER_UDP = 2
S1_OUTER_LATE = 3
S1_ZERO_INNER_UDP = 4

# (mode, inner protocol or None) -> action, per stage
STAGE0_RULES = {
    (MODE_OUTER, None): S0_OUTER,
    (MODE_OUTER_THEN_INNER, None): S0_OUTER,
    (MODE_BOTH_ONE_STAGE, PROTO_TCP): S0_BOTH_TCP,
    (MODE_BOTH_ONE_STAGE, PROTO_UDP): S0_BOTH_UDP,
    (MODE_INNER_THEN_OUTER, PROTO_TCP): S0_INNER_TCP,
    (MODE_INNER_THEN_OUTER, PROTO_UDP): S0_INNER_UDP,
    (MODE_ZERO_OUTER_UDP, None): S0_ZERO_OUTER_UDP,
    (MODE_IP_CSUM_FIELDS, None): S0_IP_CSUM,
    (MODE_V6_OUTER, None): S0_V6_OUTER,
    (MODE_V6_BOTH, None): S0_V6_SRC,
}
STAGE1_RULES = {
    (MODE_INNER, PROTO_TCP): S1_INNER_TCP,
    (MODE_INNER, PROTO_UDP): S1_INNER_UDP,
    (MODE_OUTER_THEN_INNER, PROTO_TCP): S1_INNER_TCP,
    (MODE_OUTER_THEN_INNER, PROTO_UDP): S1_INNER_UDP,
    (MODE_V6_BOTH, PROTO_TCP): S1_INNER_TCP,
    (MODE_V6_BOTH, PROTO_UDP): S1_INNER_UDP,
    (MODE_INNER_THEN_OUTER, None): S1_OUTER_LATE,
    (MODE_ZERO_INNER_UDP, PROTO_UDP): S1_ZERO_INNER_UDP,
}


def w(name, offset=0):
    return P.W(G.word(name, offset))


def set_word(name, offset, value, lsb=0, width=32):
    return S.op(S.ALU_SET, w(name, offset), lsb=lsb, width=width, src=value)


def inner_port(proto, port, value):
    """Set the inner source (port 0) or destination (port 1) port of a TCP or UDP header."""
    return set_word("inner_tcp" if proto == PROTO_TCP else "inner_udp", 0, value, lsb=16 * (1 - port),
                    width=16)


def outer_rewrite(dst, sport):
    return [set_word("ipv4", 16, dst), set_word("udp", 0, sport, lsb=16, width=16)]


def inner_rewrite(proto, src, dport):
    return [set_word("inner_ipv4", 12, src), inner_port(proto, 1, dport)]


def both_rewrite(proto):
    return [set_word("ipv4", 12, OUTER_SRC), set_word("udp", 0, OUTER_SPORT_BOTH, lsb=16, width=16),
            set_word("inner_ipv4", 16, INNER_DST), inner_port(proto, 0, INNER_SPORT),
            S.op(S.ALU_SUB, w("inner_ipv4", 8), lsb=24, width=8, src=1)]


def rule_key(mode, proto):
    value = mode << 56
    mask = 0xFF << 56
    if proto is not None:
        value |= proto << 48
        mask |= 0xFF << 48
    return value, mask


def program(fw):
    G.program(fw)
    select = G.key_select({16: G.byte("vxlan", 6), 17: P.cnt_phv_bytes(P.B(G.B_INNER_PROTO))[0]})

    # stage 0
    words = {
        S0_OUTER: outer_rewrite(OUTER_DST, OUTER_SPORT),
        S0_BOTH_TCP: both_rewrite(PROTO_TCP),
        S0_BOTH_UDP: both_rewrite(PROTO_UDP),
        S0_INNER_TCP: inner_rewrite(PROTO_TCP, INNER_SRC, INNER_DPORT),
        S0_INNER_UDP: inner_rewrite(PROTO_UDP, INNER_SRC, INNER_DPORT),
        S0_ZERO_OUTER_UDP: [set_word("udp", 4, 0, width=16)],
        S0_IP_CSUM: [set_word("ipv4", 8, OUTER_IP_CSUM_JUNK, width=16),
                     set_word("inner_ipv4", 8, INNER_IP_CSUM_JUNK, width=16)],
        S0_V6_OUTER: [set_word("ipv6", 36, V6_DST_LOW), set_word("udp", 0, OUTER_SPORT, lsb=16, width=16)],
        S0_V6_SRC: [set_word("ipv6", 8, V6_SRC_HIGH)],
    }
    fw.xbar_select(0, select)
    fw.stage_policy(0, default_action=0)
    for index, ops in words.items():
        fw.action_word(0, index, S.action_word(ops))
    for row, ((mode, proto), action) in enumerate(STAGE0_RULES.items()):
        fw.tcam_write(0, row, *rule_key(mode, proto), action)

    # stage 1
    words = {
        S1_INNER_TCP: inner_rewrite(PROTO_TCP, INNER_SRC_LATE, INNER_DPORT_LATE),
        S1_INNER_UDP: inner_rewrite(PROTO_UDP, INNER_SRC_LATE, INNER_DPORT_LATE),
        S1_OUTER_LATE: outer_rewrite(OUTER_DST_LATE, OUTER_SPORT_LATE),
        S1_ZERO_INNER_UDP: [set_word("inner_udp", 4, 0, width=16)],
    }
    fw.xbar_select(1, select)
    fw.stage_policy(1, default_action=0)
    for index, ops in words.items():
        fw.action_word(1, index, S.action_word(ops))
    for row, ((mode, proto), action) in enumerate(STAGE1_RULES.items()):
        fw.tcam_write(1, row, *rule_key(mode, proto), action)
    fw.commit()


def address(value):
    return "%d.%d.%d.%d" % tuple(value.to_bytes(4, "big"))


def v6_with_word(text, index, value):
    """An IPv6 address with its 32-bit word `index` replaced."""
    data = bytearray(socket.inet_pton(socket.AF_INET6, text))
    data[4 * index:4 * index + 4] = value.to_bytes(4, "big")
    return socket.inet_ntop(socket.AF_INET6, bytes(data))


def layers(pkt):
    """Outer IP, outer UDP, VXLAN, inner IP and inner L4 of a dissected frame."""
    outer_ip = pkt[IPv6] if IPv6 in pkt else pkt[IP]
    outer_udp = pkt[UDP]
    inner_ip = pkt[VXLAN].payload[IP]
    return outer_ip, outer_udp, pkt[VXLAN], inner_ip, inner_ip.payload


def mode_of(frame):
    return Ether(frame)[VXLAN].vni & 0xFF


def expected(frame):
    """The egress frame of a test frame, built by scapy with every checksum recomputed.

    A UDP checksum that arrives as zero, or that the action sets to zero, stays zero.
    """
    pkt = Ether(frame)
    outer_ip, outer_udp, vxlan, inner_ip, inner_l4 = layers(pkt)
    mode = vxlan.vni & 0xFF
    proto = inner_ip.proto

    # rewrites in stage order
    if mode in (MODE_OUTER, MODE_OUTER_THEN_INNER):
        outer_ip.dst, outer_udp.sport = address(OUTER_DST), OUTER_SPORT
    if mode == MODE_BOTH_ONE_STAGE:
        outer_ip.src, outer_udp.sport = address(OUTER_SRC), OUTER_SPORT_BOTH
        inner_ip.dst, inner_l4.sport = address(INNER_DST), INNER_SPORT
        inner_ip.ttl = (inner_ip.ttl - 1) & 0xFF
    if mode == MODE_INNER_THEN_OUTER:
        inner_ip.src, inner_l4.dport = address(INNER_SRC), INNER_DPORT
        outer_ip.dst, outer_udp.sport = address(OUTER_DST_LATE), OUTER_SPORT_LATE
    if mode in (MODE_INNER, MODE_OUTER_THEN_INNER, MODE_V6_BOTH):
        inner_ip.src, inner_l4.dport = address(INNER_SRC_LATE), INNER_DPORT_LATE
    if mode == MODE_V6_OUTER:
        outer_ip.dst = v6_with_word(outer_ip.dst, 3, V6_DST_LOW)
        outer_udp.sport = OUTER_SPORT
    if mode == MODE_V6_BOTH:
        outer_ip.src = v6_with_word(outer_ip.src, 0, V6_SRC_HIGH)

    keep = []
    if mode == MODE_ZERO_OUTER_UDP:
        outer_udp.chksum = 0
    if mode == MODE_ZERO_INNER_UDP and proto == PROTO_UDP:
        inner_l4.chksum = 0
    for layer in (outer_udp, inner_l4):
        if isinstance(layer, UDP) and layer.chksum == 0:
            keep.append(layer)
    for layer in (outer_ip, outer_udp, inner_ip, inner_l4):
        if isinstance(layer, IPv6) or any(layer is kept for kept in keep):
            continue
        del layer.chksum
    return bytes(pkt)


def _pseudo(ip_layer, proto, length):
    if isinstance(ip_layer, IPv6):
        return bytes(ip_layer)[8:40] + struct.pack("!I3xB", length, proto)
    return bytes(ip_layer)[12:20] + struct.pack("!BBH", 0, proto, length)


def fresh_checksum(frame, level):
    """The L4 checksum that a sender computes for level 0 (outer) or 1 (inner) of a frame."""
    pkt = Ether(frame)
    outer_ip, outer_udp, _, inner_ip, inner_l4 = layers(pkt)
    ip_layer, l4 = (outer_ip, outer_udp) if level == 0 else (inner_ip, inner_l4)
    segment = bytearray(bytes(l4))
    if isinstance(ip_layer, IP):
        segment = segment[:ip_layer.len - 4 * ip_layer.ihl]
    at = 16 if isinstance(l4, TCP) else 6
    segment[at:at + 2] = b"\x00\x00"
    proto = PROTO_TCP if isinstance(l4, TCP) else PROTO_UDP
    return checksum(_pseudo(ip_layer, proto, len(segment)) + bytes(segment))


def build(spec):
    """A test frame from its description, every checksum computed by scapy unless zeroed."""
    inner_l4 = spec["l4"](sport=spec["sport"], dport=spec["dport"])
    if spec["l4"] is TCP:
        inner_l4.flags, inner_l4.seq = "PA", spec["seq"]
    if spec["inner_zero"]:
        inner_l4.chksum = 0
    inner = (Ether(src=spec["inner_mac"], dst="02:00:00:00:01:02")
             / IP(src=spec["inner_src"], dst=spec["inner_dst"], ttl=spec["ttl"], id=spec["id"])
             / inner_l4 / Raw(bytes(spec["payload"])))
    if spec["outer"] == "ipv6":
        outer = IPv6(src=spec["v6_src"], dst=spec["v6_dst"], hlim=64)
    else:
        outer = IP(src="172.16.0.1", dst="172.16.%d.2" % spec["net"], ttl=64, options=spec["options"])
    outer_udp = UDP(sport=spec["outer_sport"], dport=G.VXLAN_PORT)
    if spec["outer_zero"]:
        outer_udp.chksum = 0
    return bytes(Ether(**G.MAC) / outer / outer_udp / VXLAN(flags=0x08, vni=spec["vni"]) / inner)


def _word_add(data, at, value):
    word = int.from_bytes(data[at:at + 2], "big")
    data[at:at + 2] = ones_add(word, value).to_bytes(2, "big")


def _steer_to_zero(spec, level):
    """Change a word that no action writes, so that the egress checksum of `level` computes to zero.

    The inner level is steered through its payload and the outer one through the inner source
    MAC, which lies outside the inner level. A payload change leaves the outer sum as it was,
    because the inner checksum moves by the opposite amount.
    """
    current = fresh_checksum(expected(build(spec)), level)
    if current == 0:
        return
    if level == 1:
        payload = bytearray(spec["payload"])
        _word_add(payload, 0, current)
        spec["payload"] = bytes(payload)
    else:
        mac = bytearray(int(x, 16) for x in spec["inner_mac"].split(":"))
        _word_add(mac, 0, current)
        spec["inner_mac"] = ":".join("%02x" % b for b in mac)


def spec_of(rng, mode, outer, proto, options_words=0):
    return {
        "outer": outer, "l4": TCP if proto == PROTO_TCP else UDP,
        "sport": rng.randrange(1024, 65536), "dport": rng.randrange(1, 65536), "seq": rng.getrandbits(32),
        "inner_zero": proto == PROTO_UDP and rng.random() < 0.2,
        "inner_mac": "02:00:00:00:%02x:%02x" % (rng.randrange(256), rng.randrange(256)),
        "inner_src": "10.%d.0.1" % rng.randrange(256), "inner_dst": "10.2.0.%d" % rng.randrange(256),
        "ttl": rng.randrange(1, 256), "id": rng.randrange(65536),
        "payload": rng.randbytes(rng.randrange(2, 80)),
        "v6_src": "2001:db8:%x::%x" % (rng.randrange(1, 65536), rng.randrange(1, 65536)),
        "v6_dst": "2001:db8::%x:%x" % (rng.randrange(1, 65536), rng.randrange(1, 65536)),
        "net": rng.randrange(256), "options": b"\x94\x04\x00\x00" + b"\x01" * 4 * (options_words - 1)
        if options_words else b"",
        "outer_sport": rng.randrange(49152, 65536), "outer_zero": rng.random() < 0.2,
        "vni": rng.randrange(1 << 16) << 8 | mode,
    }


def frame_spec(rng):
    """A random frame description over outer IPv4 (with and without options), IPv6 and every mode."""
    outer = rng.choice(["ipv4", "ipv4", "ipv4_options", "ipv6"])
    mode = rng.choice(IPV6_MODES if outer == "ipv6" else IPV4_MODES)
    proto = rng.choice([PROTO_TCP, PROTO_UDP])
    if mode == MODE_ZERO_INNER_UDP:
        proto = PROTO_UDP
    spec = spec_of(rng, mode, "ipv6" if outer == "ipv6" else "ipv4", proto,
                   rng.randrange(1, 4) if outer == "ipv4_options" else 0)

    # some frames whose updated checksums compute to zero, inner level first
    if rng.random() < 0.25:
        levels = rng.choice([[0], [1], [1, 0]])
        for level in levels:
            if level == 0 and (spec["outer_zero"] or mode == MODE_ZERO_OUTER_UDP):
                continue
            if level == 1 and (spec["inner_zero"] or mode == MODE_ZERO_INNER_UDP):
                continue
            _steer_to_zero(spec, level)
    return spec


def traffic(rng, count):
    return [(rng.randrange(4), build(frame_spec(rng))) for _ in range(count)]
