"""Basic parse graph: Ethernet, two VLAN tags, MPLS, IPv4 with options, IPv6, TCP, UDP and VXLAN."""

from scapy.contrib import mpls
from scapy.layers import inet, inet6, l2, vxlan
from scapy.packet import Raw

from lgsmodel import phv as P
from lgsmodel.parser import CSUM_IPV4, CSUM_IPV6, CSUM_TCP, CSUM_UDP

DESCRIPTION = __doc__
STAGES = 1
MAC = dict(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")

# parse states
ETH, VLAN, MPLS, IPV4, IPV6, TCP, UDP, VXLAN = 1, 2, 3, 4, 5, 6, 7, 8
INNER_ETH, INNER_IPV4, INNER_TCP, INNER_UDP = 9, 10, 11, 12
IPOPT_BASE = 16
PROTO_TCP, PROTO_UDP, PROTO_OTHER = 0, 1, 2
MAX_OPTION_WORDS = 3

VXLAN_PORT = 4789

# header image: (first byte, length, header id)
IMAGE = {
    "eth": (2, 14, 0),
    "vlan0": (16, 4, 1),
    "vlan1": (20, 4, 2),
    "mpls0": (24, 4, 3),
    "mpls1": (28, 4, 4),
    "mpls2": (32, 4, 5),
    "mpls3": (36, 4, 6),
    "ipv4": (40, 20, 7),
    "ipv4_opt0": (60, 4, 8),
    "ipv4_opt1": (64, 4, 9),
    "ipv4_opt2": (68, 4, 10),
    "ipv6": (72, 40, 11),
    "tcp": (112, 20, 12),
    "udp": (132, 8, 13),
    "vxlan": (140, 8, 14),
    "inner_eth": (150, 14, 15),
    "inner_ipv4": (164, 20, 16),
    "inner_tcp": (184, 20, 17),
    "inner_udp": (204, 8, 18),
}
UNUSED_ID = 63

# metadata containers written by the parse graph
B_PROTO = 8
B_INNER_PROTO = 9
H_SPORT = 8
H_DPORT = 9
H_INNER_SPORT = 10
H_INNER_DPORT = 11


def hid(name):
    return IMAGE[name][2]


def byte(name, offset=0):
    """PHV byte number of a header byte, for key selection."""
    return 192 + IMAGE[name][0] + offset


def word(name, offset=0):
    """W container index of a header word; the offset must keep 4-byte alignment."""
    first = IMAGE[name][0] + offset
    if first % 4:
        raise ValueError("%s+%d is not word aligned" % (name, offset))
    return first // 4


def header_ids():
    ids = [UNUSED_ID] * 256
    for first, length, header in IMAGE.values():
        for k in range(first, first + length):
            ids[k] = header
    return ids


def _ethertype_entries(state, run, to_next):
    """Entries of a state whose lookahead piece 0 is an ethertype."""
    targets = [(0x8100, VLAN, 2, 4), (0x88A8, VLAN, 2, 4), (0x8847, MPLS, 2, 4),
               (0x0800, IPV4, 0, 8), (0x86DD, IPV6, 6, 0)]
    out = []
    for ethertype, nxt, off0, off1 in targets:
        if nxt not in to_next:
            continue
        out.append(dict(value_state=state, value_la=ethertype << 16, mask_la=0xFFFF0000,
                        next_state=nxt, next_off0=off0, next_off1=off1, **run))
    out.append(dict(value_state=state, accept=1, **run))
    return out


def _ports(sport, dport):
    return [(0, 2, P.H(sport)), (2, 2, P.H(dport))]


def _ipv4_entries(state, name, next_states, options, proto_container):
    first = IMAGE[name][0]
    common = dict(run_len=20, run_dst=first, marks=[IMAGE[name][2]], lc_en=1, lc_off=2, lc_add=0,
                  extracts=[(9, 1, P.B(proto_container))])
    ihl_shift = dict(shift_len=1, len_pos=24, len_width_m1=3, len_scale=2, len_min=5)
    out = []
    for proto, (nxt, off0, off1) in next_states.items():
        out.append(dict(value_state=state, value_la=0x4500_0000 | proto, mask_la=0xFF00_00FF,
                        next_state=nxt, next_off0=off0, next_off1=off1, csum=CSUM_IPV4,
                        **ihl_shift, **common))
    out.append(dict(value_state=state, value_la=0x4500_0000, mask_la=0xFF00_0000, accept=1,
                    csum=CSUM_IPV4, **ihl_shift, **common))
    if options:
        for words in range(1, MAX_OPTION_WORDS + 1):
            for proto, code in ((6, PROTO_TCP), (17, PROTO_UDP), (None, PROTO_OTHER)):
                value = (0x40 | (5 + words)) << 24 | (proto or 0)
                mask = 0xFF00_0000 | (0xFF if proto is not None else 0)
                out.append(dict(value_state=state, value_la=value, mask_la=mask, shift=20,
                                next_state=IPOPT_BASE + 3 * (words - 1) + code, csum=CSUM_IPV4,
                                **common))
    else:
        out.append(dict(value_state=state, value_la=0x4600_0000, mask_la=0xFE00_0000, accept=1,
                        shift=20, **common))

    # longer headers end the parse behind the fixed part, so their options stay in the payload
    out.append(dict(value_state=state, value_la=0x4800_0000, mask_la=0xF800_0000, accept=1,
                    shift=20, **common))
    out.append(dict(value_state=state, value_la=0x4000_0000, mask_la=0xF000_0000, accept=1,
                    **ihl_shift, **common))
    return out


def _option_entries():
    first, length, header = IMAGE["ipv4_opt0"]
    out = []
    for words in range(1, MAX_OPTION_WORDS + 1):
        for code in (PROTO_TCP, PROTO_UDP, PROTO_OTHER):
            entry = dict(value_state=IPOPT_BASE + 3 * (words - 1) + code, run_len=4, run_dst=first,
                         marks=[header], stack_en=1, stack_id=2, stack_stride=4,
                         stack_max=MAX_OPTION_WORDS, shift=4)
            if words > 1:
                entry["next_state"] = IPOPT_BASE + 3 * (words - 2) + code
            elif code == PROTO_TCP:
                entry.update(next_state=TCP, next_off0=0, next_off1=2)
            elif code == PROTO_UDP:
                entry.update(next_state=UDP, next_off0=2, next_off1=0)
            else:
                entry["accept"] = 1
            out.append(entry)
    return out


def entries():
    """Parse entries in priority order, as keyword sets of parser.parse_entry."""
    out = []
    eth = dict(run_len=14, run_dst=IMAGE["eth"][0], marks=[hid("eth")], shift=14)
    out += _ethertype_entries(ETH, eth, {VLAN, MPLS, IPV4, IPV6})

    vlan = dict(run_len=4, run_dst=IMAGE["vlan0"][0], marks=[hid("vlan0")], shift=4,
                stack_en=1, stack_id=0, stack_stride=4, stack_max=2)
    out += _ethertype_entries(VLAN, vlan, {VLAN, MPLS, IPV4, IPV6})

    mpls = dict(run_len=4, run_dst=IMAGE["mpls0"][0], marks=[hid("mpls0")], shift=4,
                stack_en=1, stack_id=1, stack_stride=4, stack_max=4)
    out += [
        dict(value_state=MPLS, value_la=0, mask_la=0x0100_0000, next_state=MPLS, next_off0=2,
             next_off1=4, **mpls),
        dict(value_state=MPLS, value_la=0x0100_4000, mask_la=0x0100_F000, next_state=IPV4,
             next_off0=0, next_off1=8, **mpls),
        dict(value_state=MPLS, value_la=0x0100_6000, mask_la=0x0100_F000, next_state=IPV6,
             next_off0=6, next_off1=0, **mpls),
        dict(value_state=MPLS, value_la=0x0100_0000, mask_la=0x0100_0000, accept=1, **mpls),
    ]

    out += _ipv4_entries(IPV4, "ipv4", {6: (TCP, 0, 2), 17: (UDP, 2, 0)}, options=True,
                         proto_container=B_PROTO)
    out += _option_entries()

    ipv6 = dict(run_len=40, run_dst=IMAGE["ipv6"][0], marks=[hid("ipv6")], shift=40,
                csum=CSUM_IPV6, lc_en=1, lc_off=4, lc_add=40, extracts=[(6, 1, P.B(B_PROTO))])
    out += [
        dict(value_state=IPV6, value_la=0x0600_0000, mask_la=0xFF00_0000, next_state=TCP,
             next_off0=0, next_off1=2, **ipv6),
        dict(value_state=IPV6, value_la=0x1100_0000, mask_la=0xFF00_0000, next_state=UDP,
             next_off0=2, next_off1=0, **ipv6),
        dict(value_state=IPV6, accept=1, **ipv6),
    ]

    out.append(dict(value_state=TCP, accept=1, run_len=20, run_dst=IMAGE["tcp"][0],
                    marks=[hid("tcp")], csum=CSUM_TCP, shift=20, extracts=_ports(H_SPORT, H_DPORT)))
    udp = dict(run_len=8, run_dst=IMAGE["udp"][0], marks=[hid("udp")], csum=CSUM_UDP, shift=8,
               extracts=_ports(H_SPORT, H_DPORT))
    out += [
        dict(value_state=UDP, value_la=VXLAN_PORT << 16, mask_la=0xFFFF_0000, next_state=VXLAN, **udp),
        dict(value_state=UDP, accept=1, **udp),
    ]
    out.append(dict(value_state=VXLAN, run_len=8, run_dst=IMAGE["vxlan"][0], marks=[hid("vxlan")],
                    shift=8, next_state=INNER_ETH, next_off0=12, next_off1=14))

    inner_eth = dict(run_len=14, run_dst=IMAGE["inner_eth"][0], marks=[hid("inner_eth")], shift=14)
    out += [
        dict(value_state=INNER_ETH, value_la=0x0800 << 16, mask_la=0xFFFF_0000, next_state=INNER_IPV4,
             next_off0=0, next_off1=8, **inner_eth),
        dict(value_state=INNER_ETH, accept=1, **inner_eth),
    ]
    out += _ipv4_entries(INNER_IPV4, "inner_ipv4", {6: (INNER_TCP, 0, 2), 17: (INNER_UDP, 2, 0)},
                         options=False, proto_container=B_INNER_PROTO)
    out.append(dict(value_state=INNER_TCP, accept=1, run_len=20, run_dst=IMAGE["inner_tcp"][0],
                    marks=[hid("inner_tcp")], csum=CSUM_TCP, shift=20,
                    extracts=_ports(H_INNER_SPORT, H_INNER_DPORT)))
    out.append(dict(value_state=INNER_UDP, accept=1, run_len=8, run_dst=IMAGE["inner_udp"][0],
                    marks=[hid("inner_udp")], csum=CSUM_UDP, shift=8,
                    extracts=_ports(H_INNER_SPORT, H_INNER_DPORT)))
    return out


STATES = [ETH, VLAN, MPLS, IPV4, IPV6, TCP, UDP, VXLAN, INNER_ETH, INNER_IPV4, INNER_TCP, INNER_UDP] + \
    list(range(IPOPT_BASE, IPOPT_BASE + 3 * MAX_OPTION_WORDS))


def program(fw, policy=0, cpu_port=0, first_entry=0):
    """Parser and deparser setup; returns the number of parse entries used."""
    graph = entries()
    for i, fields in enumerate(graph):
        fw.parser_entry(first_entry + i, **fields)
    for state in STATES:
        fw.parser_policy(state, policy)
    fw.parser_global(ETH, init_off0=12, init_off1=14)
    fw.deparse_hdr_ids(header_ids())
    fw.deparse_global(cpu_port=cpu_port)
    return len(graph)


def container_bytes(cid):
    return P.cnt_phv_bytes(cid)


def five_tuple_bytes():
    """PHV bytes of the outer IPv4 5-tuple: addresses, protocol, ports (13 bytes)."""
    return ([byte("ipv4", 12 + i) for i in range(8)] + container_bytes(P.B(B_PROTO))
            + container_bytes(P.H(H_SPORT)) + container_bytes(P.H(H_DPORT)))


def key_select(mapping):
    """64 key bytes from {key byte: phv byte}; unnamed key bytes read as zero."""
    select = [448] * 64
    for k, n in mapping.items():
        select[k] = n
    return select


def traffic(rng, count):
    """Random (port, frame) pairs over every header stack of the graph."""
    out = []
    for _ in range(count):
        stack = l2.Ether(**MAC)
        for i in range(rng.choice([0, 0, 1, 2])):
            tag = l2.Dot1AD if i == 0 and rng.random() < 0.3 else l2.Dot1Q
            stack = stack / tag(vlan=rng.randrange(4096))
        labels = rng.choice([0, 0, 1, 2, 4])
        for i in range(labels):
            stack = stack / mpls.MPLS(label=rng.randrange(1 << 20), s=int(i == labels - 1), ttl=64)
        if rng.random() < 0.7:
            ip = inet.IP(src="10.%d.0.1" % rng.randrange(256), dst="10.0.%d.2" % rng.randrange(256),
                         ttl=rng.randrange(1, 256), options=b"\x01" * 4 * rng.choice([0, 0, 1, 2, 3]))
        else:
            ip = inet6.IPv6(src="2001:db8::%x" % rng.randrange(65536), dst="2001:db8::1")
        kind = rng.choice(["tcp", "udp", "vxlan"])
        if kind == "tcp":
            l4 = inet.TCP(sport=rng.randrange(65536), dport=rng.randrange(65536),
                          flags=rng.choice(["S", "A", "SA"]))
        elif kind == "udp":
            l4 = inet.UDP(sport=rng.randrange(65536), dport=rng.choice([53, 4790]))
        else:
            inner = (l2.Ether(**MAC) / inet.IP(src="192.168.0.1", dst="192.168.0.2")
                     / rng.choice([inet.TCP(sport=1000, dport=80), inet.UDP(sport=7, dport=9)]))
            l4 = (inet.UDP(sport=rng.randrange(65536), dport=VXLAN_PORT)
                  / vxlan.VXLAN(flags=0x08, vni=rng.randrange(1 << 24)) / inner)
        payload = bytes(rng.randrange(256) for _ in range(rng.randrange(0, 60)))
        frame = bytes(stack / ip / l4 / Raw(payload))
        out.append((rng.randrange(4), frame + bytes(max(0, 60 - len(frame)))))
    return out
