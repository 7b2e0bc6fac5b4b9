import random

from scapy.contrib.mpls import MPLS
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.layers.vxlan import VXLAN
from scapy.packet import Raw

from lgsmodel import Model, phv as P
from lgsmodel.csum import ones_add
from lgsmodel.parser import CSUM_IPV4, CSUM_IPV6, CSUM_TCP, CSUM_UDP, ParserConfig, parse, parse_entry
from tests.cases import basic_graph as G

MAC = dict(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")


def basic_model(policy=P.POLICY_DROP):
    m = Model()
    G.program(m.fw, policy=policy, cpu_port=9)
    assert m.fw.commit().data == 1
    return m


def random_stack(rng):
    """Random frame of the basic graph with the header ids it must mark."""
    layers = Ether(**MAC)
    names = ["eth"]
    for i in range(rng.choice([0, 0, 1, 2])):
        layers = layers / (Dot1AD if i == 0 and rng.random() < 0.3 else Dot1Q)(vlan=rng.randrange(4096))
        names.append("vlan%d" % i)
    labels = rng.choice([0, 0, 1, 2, 4])
    for i in range(labels):
        layers = layers / MPLS(label=rng.randrange(1 << 20), s=int(i == labels - 1), ttl=rng.randrange(256))
        names.append("mpls%d" % i)
    payload = Raw(bytes(rng.randrange(256) for _ in range(rng.randrange(0, 60))))
    if rng.random() < 0.7:
        words = rng.choice([0, 0, 1, 2, 3])
        ip = IP(src="10.%d.0.1" % rng.randrange(256), dst="10.0.%d.2" % rng.randrange(256),
                ttl=rng.randrange(1, 256), options=b"\x01" * 4 * words)
        names.append("ipv4")
        names += ["ipv4_opt%d" % k for k in range(words)]
    else:
        ip = IPv6(src="2001:db8::%x" % rng.randrange(65536), dst="2001:db8::1", hlim=rng.randrange(256))
        names.append("ipv6")
    kind = rng.choice(["tcp", "udp", "vxlan"])
    if kind == "tcp":
        l4 = TCP(sport=rng.randrange(65536), dport=rng.randrange(65536), flags="S")
        names.append("tcp")
    elif kind == "udp":
        l4 = UDP(sport=rng.randrange(65536), dport=rng.choice([53, 4790]))
        names.append("udp")
    else:
        inner = (Ether(**MAC) / IP(src="192.168.0.1", dst="192.168.0.2")
                 / rng.choice([TCP(sport=1000, dport=80), UDP(sport=7, dport=9)]))
        l4 = UDP(sport=rng.randrange(65536), dport=G.VXLAN_PORT) / VXLAN(vni=rng.randrange(1 << 24)) / inner
        names += ["udp", "vxlan", "inner_eth", "inner_ipv4",
                  "inner_tcp" if inner.haslayer(TCP) else "inner_udp"]
    frame = bytes(layers / ip / l4 / payload)
    if len(frame) < 60:
        frame = bytes(layers / ip / l4 / Raw(payload.load + bytes(60 - len(frame))))
    return frame, names


def test_random_stacks_round_trip():
    m = basic_model()
    rng = random.Random(11)
    for n in range(300):
        frame, names = random_stack(rng)
        pkt = m.packet(n % 4, frame)
        want = sum(1 << G.hid(x) for x in names)
        assert pkt.meta.perr == P.PERR_NONE, names
        assert pkt.meta.hdr_valid == want, names
        assert pkt.egress.sent and pkt.egress.data == frame, names
        assert pkt.egress.tuser.egress_port == n % 4
        assert pkt.phv.get(P.H(P.H_FRAME_LEN)) == len(frame)


def test_fields_land_in_containers():
    m = basic_model()
    frame = bytes(Ether(**MAC) / Dot1Q(vlan=0x123) / Dot1Q(vlan=0x456)
                  / IP(src="1.2.3.4", dst="5.6.7.8", ttl=9, proto=6) / TCP(sport=0x1111, dport=0x2222) / Raw(b"p" * 30))
    pkt = m.packet(2, frame)
    phv = pkt.phv
    assert phv.get(P.W(G.word("ipv4", 12))) == 0x01020304
    assert phv.get(P.W(G.word("ipv4", 16))) == 0x05060708
    assert phv.get(P.W(G.word("tcp"))) == 0x11112222
    assert phv.get(P.W(G.word("vlan0"))) >> 16 == 0x123
    assert phv.get(P.W(G.word("vlan1"))) >> 16 == 0x456
    assert phv.get(P.B(P.B_INGRESS_PORT)) == 2 and phv.get(P.B(P.B_EGRESS_PORT)) == 2
    assert pkt.meta.payload_off == 14 + 8 + 20 + 20
    outer, inner = pkt.meta.csum
    assert outer.ip_kind == 1 and outer.ip_off == 40
    assert outer.l4_kind == 1 and outer.l4_off == 112
    assert (inner.ip_kind, inner.l4_kind, inner.l4_sum) == (0, 0, 0)


def _error_frames():
    base = Ether(**MAC)
    good = IP(src="1.1.1.1", dst="2.2.2.2") / UDP(sport=1, dport=2) / Raw(b"a" * 40)
    short_ihl = bytearray(bytes(base / good))
    short_ihl[14] = 0x44
    long_total = bytearray(bytes(base / good))
    long_total[16:18] = (len(long_total) - 14 + 1).to_bytes(2, "big")
    cut = bytes(base / IP(src="1.1.1.1", dst="2.2.2.2", options=b"\x01" * 8) / Raw(b"a" * 28))[:14 + 26]
    cut += bytes(60 - len(cut))
    return [
        (bytes(short_ihl), P.PERR_LEN_MIN, G.IPV4),
        (bytes(long_total), P.PERR_LEN_MATCH, G.IPV4),
        (bytes(base / Dot1Q() / Dot1Q() / Dot1Q() / good), P.PERR_STACK, G.VLAN),
        (bytes(base / IP(version=5) / Raw(b"a" * 40)), P.PERR_MISS, G.IPV4),
    ], cut


def test_errors_and_policies():
    frames, _ = _error_frames()
    for policy, kind in ((P.POLICY_DROP, P.SLOT_DROP), (P.POLICY_CONTINUE, P.SLOT_PKT),
                         (P.POLICY_CPU, P.SLOT_PUNT), (3, P.SLOT_DROP)):
        m = basic_model(policy)
        for frame, perr, state in frames:
            pkt = m.packet(1, frame)
            assert pkt.meta.perr == perr
            assert pkt.meta.kind == kind
            assert pkt.phv.get(P.B(P.B_PARSE_ERROR)) == perr
            if kind == P.SLOT_DROP:
                assert not pkt.egress.sent
            elif kind == P.SLOT_PUNT:
                assert pkt.egress.data == frame and pkt.egress.tuser.egress_port == 9
                assert pkt.egress.tuser.perr == perr
            else:
                assert pkt.egress.sent and pkt.egress.tuser.perr == perr
        assert m.perr_counts[P.PERR_STACK] == 1


def test_truncation():
    m = basic_model(P.POLICY_CONTINUE)
    tcp = bytes(Ether(**MAC) / IP(src="1.1.1.1", dst="2.2.2.2", len=60) / TCP())
    frame = tcp[:14 + 20 + 10] + bytes(20)
    frame = frame[:60]
    pkt = m.packet(0, frame[:14 + 20 + 10] + b"")
    assert pkt.meta.perr in (P.PERR_TRUNC, P.PERR_LEN_MATCH)

    # the tcp run extract needs 20 bytes past the ip header, only 6 remain
    eth_ip = bytes(Ether(**MAC) / IP(src="1.1.1.1", dst="2.2.2.2", proto=6, len=26))
    pkt = m.packet(0, eth_ip + bytes(6))
    assert pkt.meta.perr == P.PERR_TRUNC
    assert pkt.meta.payload_off == 34
    assert pkt.meta.hdr_valid == (1 << G.hid("eth")) | (1 << G.hid("ipv4"))
    assert pkt.egress.data == pkt.frame


def chain_config(steps, accept_last=True, loop=False):
    entries = {}
    for s in range(1, steps + 1):
        last = s == steps
        entries[s - 1] = parse_entry(value_state=s, shift=1, next_state=1 if loop else s + 1,
                                     accept=int(last and accept_last))
    glob = 1
    return ParserConfig(entries, {}, glob)


def test_budget_boundary():
    frame = bytes(range(60))
    r = parse(chain_config(32), frame, 0)
    assert r.perr == P.PERR_NONE and r.steps == 32 and r.meta.payload_off == 32
    r = parse(chain_config(31), frame, 0)
    assert r.perr == P.PERR_NONE and r.steps == 31
    r = parse(chain_config(33), frame, 0)
    assert r.perr == P.PERR_BUDGET and r.steps == 32 and r.meta.payload_off == 32
    r = parse(chain_config(1, accept_last=False, loop=True), frame, 0)
    assert r.perr == P.PERR_BUDGET and r.meta.payload_off == 32


def test_lowest_index_wins_and_lookahead():
    entries = {
        3: parse_entry(value_state=1, value_la=0xAB00_0000, mask_la=0xFF00_0000, accept=1, shift=1),
        7: parse_entry(value_state=1, value_la=0xAB00_0000, mask_la=0xFF00_0000, accept=1, shift=2),
        9: parse_entry(value_state=1, accept=1, shift=3),
    }
    cfg = ParserConfig(entries, {}, 1 | 10 << 8 | 20 << 16)
    frame = bytearray(64)
    frame[10] = 0xAB
    assert parse(cfg, bytes(frame), 0).meta.payload_off == 1
    frame[10] = 0xAC
    assert parse(cfg, bytes(frame), 0).meta.payload_off == 3

    # a piece past the frame end is truncated only when the entry compares it
    cfg = ParserConfig({0: parse_entry(value_state=1, value_la=0, mask_la=0xFFFF, accept=1)}, {},
                       1 | 70 << 16)
    assert parse(cfg, bytes(64), 0).perr == P.PERR_TRUNC
    cfg = ParserConfig({0: parse_entry(value_state=1, value_la=0, mask_la=0xFFFF_0000, accept=1)}, {},
                       1 | 70 << 16)
    assert parse(cfg, bytes(64), 0).perr == P.PERR_NONE


def test_window_limit():
    entries = {0: parse_entry(value_state=1, shift=64, next_state=1)}
    cfg = ParserConfig(entries, {}, 1)
    r = parse(cfg, bytes(1000), 0)
    assert r.perr == P.PERR_TRUNC and r.meta.payload_off == 256 and r.steps == 4


def test_checksum_bookkeeping_sum():
    m = basic_model()
    frame = bytes(Ether(**MAC) / IP(src="1.2.3.4", dst="5.6.7.8") / UDP(sport=0x0102, dport=0x0304) / Raw(b"x" * 30))
    pkt = m.packet(0, frame)
    # addresses, then the udp header from the image without its checksum: ports and length 8 + 30
    total = 0x0102 + 0x0304 + 0x0506 + 0x0708 + 0x0102 + 0x0304 + 38
    total = (total & 0xFFFF) + (total >> 16)
    outer = pkt.meta.csum[P.CSUM_OUTER]
    assert outer.l4_sum == total
    assert outer.l4_kind == 2 and outer.l4_off == 132
    assert pkt.meta.csum[P.CSUM_INNER].l4_kind == 0


def test_checksum_levels_of_vxlan():
    m = basic_model()
    inner = Ether(**MAC) / IP(src="9.9.9.9", dst="8.8.8.8") / TCP(sport=7, dport=80) / Raw(b"i" * 12)
    frame = bytes(Ether(**MAC) / IP(src="1.2.3.4", dst="5.6.7.8") / UDP(sport=5000, dport=4789)
                  / VXLAN(vni=3) / inner)
    pkt = m.packet(0, frame)
    outer, inner_level = pkt.meta.csum
    assert (outer.ip_kind, outer.ip_off, outer.l4_kind, outer.l4_off) == (1, 40, 2, 132)
    assert (inner_level.ip_kind, inner_level.ip_off, inner_level.l4_kind, inner_level.l4_off) == (1, 164, 1, 184)

    # the outer sum covers every image byte from the udp header on, the inner one from the tcp header on
    image = pkt.phv.image()

    def words(data):
        data = bytes(data) + bytes(len(data) % 2)
        total = sum(int.from_bytes(data[i:i + 2], "big") for i in range(0, len(data), 2))
        while total >> 16:
            total = (total & 0xFFFF) + (total >> 16)
        return total

    def fold(*parts):
        total = sum(parts)
        while total >> 16:
            total = (total & 0xFFFF) + (total >> 16)
        return total

    outer_region = bytearray(image[132:])
    outer_region[6:8] = b"\x00\x00"
    assert outer.l4_sum == fold(words(frame[26:34]), words(outer_region))
    inner_region = bytearray(image[184:])
    inner_region[16:18] = b"\x00\x00"
    assert inner_level.l4_sum == fold(words(image[176:184]), words(inner_region))


def _level_graph():
    """Tiny graph: each header is 8 bytes and names its checksum role in its first byte."""
    roles = {1: CSUM_IPV4, 2: CSUM_IPV6, 3: CSUM_TCP, 4: CSUM_UDP}
    entries = {}
    for index, (first, role) in enumerate(roles.items()):
        entries[index] = parse_entry(value_state=1, value_la=first << 24, mask_la=0xFF00_0000, csum=role,
                                     run_len=8, run_dst=0, stack_en=1, stack_id=0, stack_stride=8,
                                     stack_max=8, shift=8, next_state=1)
    entries[len(roles)] = parse_entry(value_state=1, value_la=0, mask_la=0xFF00_0000, accept=1)
    return ParserConfig(entries, {}, 1)


def _levels(cfg, kinds):
    frame = b"".join(bytes([k]) + bytes(range(1, 8)) for k in kinds) + bytes(200)
    return [(r.ip_kind, r.ip_off, r.l4_kind, r.l4_off) for r in parse(cfg, frame, 0).meta.csum]


def test_checksum_level_rule():
    cfg = _level_graph()
    ip4, ip6, tcp, udp = 1, 2, 3, 4
    assert _levels(cfg, [ip4, udp]) == [(1, 0, 2, 8), (0, 0, 0, 0)]
    # ip in ip with no l4 between replaces the ip of the current level
    assert _levels(cfg, [ip4, ip6, tcp]) == [(2, 8, 1, 16), (0, 0, 0, 0)]
    assert _levels(cfg, [ip4, udp, ip4, tcp]) == [(1, 0, 2, 8), (1, 16, 1, 24)]
    # a third ip after the inner l4 replaces the inner level
    assert _levels(cfg, [ip6, udp, ip4, udp, ip4]) == [(2, 0, 2, 8), (1, 32, 0, 0)]
    assert _levels(cfg, [ip4, udp, ip4, udp, ip6, tcp]) == [(1, 0, 2, 8), (2, 32, 1, 40)]
    # an l4 with no ip before it, and a second l4 on one level
    assert _levels(cfg, [udp, tcp]) == [(0, 0, 1, 8), (0, 0, 0, 0)]
    # the l4 sum of a level without l4 is zero, and so are unused levels
    frame = bytes([ip4]) + bytes(range(1, 8)) + bytes(200)
    assert [r.l4_sum for r in parse(cfg, frame, 0).meta.csum] == [0, 0]


def test_checksum_sum_counts_only_sent_bytes():
    """The parser's L4 sum leaves out the image bytes whose header is not valid."""
    m = basic_model()
    frame = bytes(Ether(**MAC) / IP(src="1.2.3.4", dst="5.6.7.8") / TCP(sport=1, dport=2, urgptr=0x4321)
                  / Raw(b"u" * 10))
    ids = G.header_ids()
    tcp = G.IMAGE["tcp"][0]
    ids[tcp + 18] = ids[tcp + 19] = G.UNUSED_ID
    config = m.config.parser(1)
    full = parse(config, frame, 0).meta.csum[P.CSUM_OUTER]
    sent = parse(config, frame, 0, hdr_id=ids).meta.csum[P.CSUM_OUTER]
    assert full.l4_sum == ones_add(sent.l4_sum, 0x4321)
    assert parse(config, frame, 0, hdr_id=G.header_ids()).meta.csum[P.CSUM_OUTER].l4_sum == full.l4_sum

    # without a valid bit for the image bytes behind the tcp header, only the address sum is left
    ids = [G.UNUSED_ID if k >= tcp else h for k, h in enumerate(G.header_ids())]
    addresses = 0x0102 + 0x0304 + 0x0506 + 0x0708
    assert parse(config, frame, 0, hdr_id=ids).meta.csum[P.CSUM_OUTER].l4_sum == addresses
