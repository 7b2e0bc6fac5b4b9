"""VXLAN termination with an ACL on the inner 5-tuple, in the TCAMs of stages 0 and 1."""

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.l2 import Ether
from scapy.layers.vxlan import VXLAN
from scapy.packet import Raw

from lgsmodel import phv as P
from lgsmodel import stage as S

from . import basic_graph as G

DESCRIPTION = __doc__
STAGES = 2

B_CLASS = 10
ACTION_CLASS = 1
ACTION_PERMIT = 1
ACTION_DENY = 2
ACTION_PLAIN = 3
VXLAN_FLAGS = 0x08

OUTER = ["eth", "vlan0", "vlan1", "mpls0", "mpls1", "mpls2", "mpls3", "ipv4", "ipv4_opt0",
         "ipv4_opt1", "ipv4_opt2", "ipv6", "tcp", "udp", "vxlan"]

# stage 0: (inner source, prefix length, inner destination, prefix length) -> class
ADDRESS_RULES = [
    ("10.1.0.0", 16, "10.2.0.0", 16, 1),
    ("10.0.0.0", 8, "0.0.0.0", 0, 2),
]

# stage 1: (class, protocol or None, destination port or None) -> egress port, or None to deny
PORT_RULES = [
    (1, 6, 80, 1),
    (1, 17, None, 2),
    (2, 6, 22, None),
    (2, None, None, 3),
]


def ip_value(text):
    return int.from_bytes(bytes(int(x) for x in text.split(".")), "big")


def prefix_mask(length):
    return ((1 << length) - 1) << (32 - length) if length else 0


def outer_mask():
    return sum(1 << G.hid(name) for name in OUTER)


def program(fw):
    G.program(fw)

    # stage 0: address class
    fw.xbar_select(0, G.key_select({16 + i: G.byte("inner_ipv4", 12 + i) for i in range(8)}))
    fw.action_word(0, ACTION_CLASS, S.action_word([
        S.op(S.ALU_SET, P.B(B_CLASS), src_kind=S.SRC_ACTION_DATA)]))
    for index, (src, src_len, dst, dst_len, cls) in enumerate(ADDRESS_RULES):
        value = ip_value(src) << 32 | ip_value(dst)
        mask = prefix_mask(src_len) << 32 | prefix_mask(dst_len)
        fw.tcam_write(0, index, value, mask, ACTION_CLASS, cls)

    # stage 1: class, protocol, ports and the vxlan flags
    select = {16: P.cnt_phv_bytes(P.B(B_CLASS))[0], 17: P.cnt_phv_bytes(P.B(G.B_INNER_PROTO))[0],
              22: G.byte("vxlan")}
    for i, n in enumerate(P.cnt_phv_bytes(P.H(G.H_INNER_SPORT)) + P.cnt_phv_bytes(P.H(G.H_INNER_DPORT))):
        select[18 + i] = n
    fw.xbar_select(1, G.key_select(select))
    fw.action_word(1, ACTION_PERMIT, S.action_word(
        [S.op(S.ALU_SET, P.B(P.B_EGRESS_PORT), src_kind=S.SRC_ACTION_DATA)], hdr_clear=outer_mask()))
    fw.action_word(1, ACTION_DENY, S.action_word(
        [S.op(S.ALU_SET, P.B(P.B_EGRESS_FLAGS), lsb=0, width=1, src=1)]))
    fw.stage_policy(1, default_action=ACTION_DENY)

    # only the I flag is compared, because VXLAN-GPE senders also set bit 2 and the next protocol
    for index, (cls, proto, dport, port) in enumerate(PORT_RULES):
        value = cls << 56 | VXLAN_FLAGS << 8
        mask = 0xFF << 56 | VXLAN_FLAGS << 8
        if proto is not None:
            value |= proto << 48
            mask |= 0xFF << 48
        if dport is not None:
            value |= dport << 16
            mask |= 0xFFFF << 16
        action = ACTION_DENY if port is None else ACTION_PERMIT
        fw.tcam_write(1, index, value, mask, action, port or 0)
    fw.tcam_write(1, len(PORT_RULES), 0, VXLAN_FLAGS << 8, ACTION_PLAIN)
    fw.commit()


def expected_port(src, dst, proto, dport):
    """Egress port of a VXLAN packet by the rule tables, None when denied."""
    cls = 0
    for rule_src, src_len, rule_dst, dst_len, rule_cls in ADDRESS_RULES:
        if ((ip_value(src) ^ ip_value(rule_src)) & prefix_mask(src_len)) == 0 and \
                ((ip_value(dst) ^ ip_value(rule_dst)) & prefix_mask(dst_len)) == 0:
            cls = rule_cls
            break
    for rule_cls, rule_proto, rule_dport, port in PORT_RULES:
        if cls == rule_cls and rule_proto in (None, proto) and rule_dport in (None, dport):
            return port
    return None


def traffic(rng, count):
    """VXLAN frames over the address and port rules, with some plain frames between them."""
    out = []
    for _ in range(count):
        src = rng.choice(["10.1.%d.1" % rng.randrange(256), "10.9.0.1", "192.168.1.1"])
        dst = rng.choice(["10.2.0.%d" % rng.randrange(256), "10.3.0.1"])
        l4 = rng.choice([TCP(sport=1234, dport=rng.choice([80, 22, 443])), UDP(sport=5, dport=53)])
        inner = Ether(src="02:00:00:00:01:01", dst="02:00:00:00:01:02") / IP(src=src, dst=dst) / l4
        inner = inner / Raw(bytes(rng.randrange(256) for _ in range(rng.randrange(0, 40))))
        if rng.random() < 0.1:
            frame = bytes(inner)
        else:
            frame = bytes(Ether(**G.MAC) / IP(src="172.16.0.1", dst="172.16.0.2")
                          / UDP(sport=rng.randrange(49152, 65536), dport=G.VXLAN_PORT)
                          / VXLAN(flags=VXLAN_FLAGS, vni=100) / inner)
        out.append((rng.randrange(4), frame + bytes(max(0, 60 - len(frame)))))
    return out
