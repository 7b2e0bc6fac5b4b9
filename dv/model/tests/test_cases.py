import random
import zlib

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.l2 import Ether
from scapy.layers.vxlan import VXLAN
from scapy.packet import Raw

from lgsmodel import Model, Recorder, encoder as enc, phv as P
from lgsmodel.parser import parse
from test_stateful import Rfc2698
from tests.cases import basic_graph as G
from tests.cases import (ecmp, meter_classes, odd_checksums, parse_budget, random_program, syn_counter,
                         unsent_checksums, vxlan_acl, vxlan_rewrite)

MAC = dict(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")


def configured(case):
    m = Model()
    case.program(m.fw)
    return m


def test_every_program_encodes_and_is_accepted():
    for case in (G, vxlan_acl, syn_counter, meter_classes, ecmp, random_program, vxlan_rewrite, parse_budget,
                 unsent_checksums, odd_checksums):
        assert case.DESCRIPTION.strip()
        rec = Recorder()
        case.program(rec)
        m = Model()
        expects = m.execute(rec.descriptors())
        assert len(expects) == len(rec.descriptors()) > 16
        assert all(e.response.status == enc.ST_OK for e in expects), case.__name__


def _vxlan(rng, inner_src, inner_dst, inner_l4):
    inner = Ether(src="02:00:00:00:01:01", dst="02:00:00:00:01:02") / IP(src=inner_src, dst=inner_dst) / inner_l4
    inner = inner / Raw(bytes(rng.randrange(256) for _ in range(rng.randrange(0, 40))))
    outer = (Ether(**MAC) / IP(src="172.16.0.1", dst="172.16.0.2")
             / UDP(sport=rng.randrange(49152, 65536), dport=G.VXLAN_PORT) / VXLAN(vni=100))
    return bytes(outer / inner), bytes(inner)


def test_vxlan_acl():
    m = configured(vxlan_acl)
    rng = random.Random(21)
    seen = {True: 0, False: 0}
    for n in range(200):
        src = rng.choice(["10.1.%d.1" % rng.randrange(256), "10.9.0.1", "192.168.1.1"])
        dst = rng.choice(["10.2.0.%d" % rng.randrange(256), "10.3.0.1"])
        l4 = rng.choice([TCP(sport=1234, dport=rng.choice([80, 22, 443])), UDP(sport=5, dport=53)])
        frame, inner = _vxlan(rng, src, dst, l4)
        pkt = m.packet(n % 4, frame)
        port = vxlan_acl.expected_port(src, dst, 6 if isinstance(l4, TCP) else 17, l4.dport)
        if port is None:
            assert not pkt.egress.sent and pkt.egress.drop == 1
        else:
            assert pkt.egress.data == inner
            assert pkt.egress.tuser.egress_port == port
            assert Ether(pkt.egress.data)[IP].src == src
        seen[port is None] += 1
    assert seen[True] > 20 and seen[False] > 20

    plain = bytes(Ether(**MAC) / IP(src="10.1.0.1", dst="10.2.0.1") / TCP(dport=80) / Raw(b"x" * 20))
    pkt = m.packet(1, plain)
    assert pkt.egress.data == plain and pkt.egress.tuser.egress_port == 1


def test_syn_counter():
    m = configured(syn_counter)
    rng = random.Random(22)
    flows = [("10.0.0.%d" % i, "10.0.1.%d" % (i * 7 % 256), 1000 + i, 80) for i in range(20)]
    counts = {}
    for n in range(400):
        src, dst, sport, dport = rng.choice(flows)
        flags = rng.choice(["S", "S", "SA", "A", "F", "R"])
        frame = bytes(Ether(**MAC) / IP(src=src, dst=dst) / TCP(sport=sport, dport=dport, flags=flags)
                      / Raw(b"z" * 10))
        pkt = m.packet(n % 4, frame)
        if flags == "S":
            key = (bytes(IP(src=src, dst=dst))[12:20] + bytes([6]) + sport.to_bytes(2, "big")
                   + dport.to_bytes(2, "big")).ljust(64, b"\x00")
            index = zlib.crc32(key, syn_counter.SEED) & (m.salu_depth - 1)
            counts[index] = counts.get(index, 0) + 1
            assert pkt.phv.get(P.H(syn_counter.H_COUNT)) == counts[index]
        assert pkt.egress.data == frame
    for index, count in counts.items():
        assert m.fw.reg_read(syn_counter.STAGE, syn_counter.ARRAY, index).data == count
    assert m.fw.reg_read(0, 0, (max(counts) + 1) % m.salu_depth).data == counts.get((max(counts) + 1) % m.salu_depth, 0)


def test_meter_classes():
    m = configured(meter_classes)
    refs = {k: Rfc2698(*v) for k, v in meter_classes.METERS.items()}
    rng = random.Random(23)
    time = 0
    colors = {0: 0, 1: 0, 2: 0}
    sent = {}
    for n in range(600):
        time += rng.choice([1, 2, 8, 100])
        tos = rng.choice([46 << 2, 34 << 2, 0, 8])
        size = rng.randrange(60, 1400)
        frame = bytes(Ether(**MAC) / IP(src="1.1.1.1", dst="2.2.2.2", tos=tos) / UDP(sport=1, dport=2))
        frame += bytes(size - len(frame))
        meter = meter_classes.meter_of(tos)
        color = refs[meter].packet(time, len(frame))
        pkt = m.packet(0, frame, ts_pipe=time)
        assert pkt.phv.get(P.B(meter_classes.B_COLOR)) == color
        if color == 2:
            assert not pkt.egress.sent and pkt.egress.drop == 1
        else:
            assert pkt.egress.data == frame
            assert pkt.egress.tuser.queue == (meter_classes.YELLOW_QUEUE if color == 1 else 0)
        colors[color] += 1
        sent[meter] = (sent.get(meter, (0, 0))[0] + 1, sent.get(meter, (0, 0))[1] + len(frame))
    assert min(colors.values()) > 30
    for meter, (packets, nbytes) in sent.items():
        assert m.fw.counter_read(0, meter, clear=True).data == packets | nbytes << 64
        assert m.fw.counter_read(0, meter).data == 0


def test_ecmp_split():
    m = configured(ecmp)
    rng = random.Random(24)
    ports = [0] * 4
    for n in range(400):
        src, dst = "10.%d.0.1" % rng.randrange(256), "10.0.%d.1" % rng.randrange(256)
        sport, dport = rng.randrange(65536), rng.randrange(65536)
        udp = rng.random() < 0.5
        l4 = UDP(sport=sport, dport=dport) if udp else TCP(sport=sport, dport=dport)
        frame = bytes(Ether(**MAC) / IP(src=src, dst=dst) / l4 / Raw(b"e" * 20))
        pkt = m.packet(n % 4, frame)
        key = (bytes(IP(src=src, dst=dst))[12:20] + bytes([17 if udp else 6]) + sport.to_bytes(2, "big")
               + dport.to_bytes(2, "big")).ljust(64, b"\x00")
        want = (zlib.crc32(key, ecmp.SEED) >> ecmp.SHIFT) & 3
        assert pkt.egress.tuser.egress_port == want
        assert pkt.egress.lane == n % 4
        ports[want] += 1
    assert min(ports) > 60


def test_case_traffic():
    rng = random.Random(25)
    m = configured(G)
    m.fw.commit()
    for port, frame in G.traffic(rng, 200):
        pkt = m.packet(port, frame)
        assert pkt.meta.perr == P.PERR_NONE and pkt.egress.data == frame
    for case in (vxlan_acl, syn_counter, meter_classes, ecmp):
        m = configured(case)
        results = [m.packet(port, frame, ts_pipe=10 * n) for n, (port, frame) in enumerate(case.traffic(rng, 100))]
        assert all(r.meta.perr == P.PERR_NONE for r in results), case.__name__
        assert any(r.egress.sent for r in results), case.__name__


def test_parse_budget_cases():
    m = configured(parse_budget)
    for name, (frame, perr) in parse_budget.CASES.items():
        pkt = m.packet(0, frame)
        assert (pkt.meta.perr, pkt.meta.kind) == (perr, P.SLOT_PKT), name
        assert pkt.egress.data == frame[:14] + frame[pkt.meta.payload_off:], name
    assert m.perr_counts[P.PERR_BUDGET] == 2
    steps = {name: parse(m.config.parser(1), frame, 0).steps for name, (frame, _) in parse_budget.CASES.items()}
    assert steps == {"accept_on_31": 31, "accept_on_32": 32, "budget_on_last_byte": 32, "needs_33": 32}


def test_random_program_is_reproducible_and_reaches_every_table():
    runs = []
    for _ in range(2):
        m = Model(num_stages=3)
        m.trace = True
        rec = Recorder()
        random_program.program(rec, seed=7, stages=3)
        assert all(e.response.status == enc.ST_OK for e in m.execute(rec.descriptors()))
        packets = [m.packet(port, frame, ts_pipe=5 * n)
                   for n, (port, frame) in enumerate(random_program.traffic(random.Random(8), 150))]
        runs.append(packets)
    sources = {t["source"] for p in runs[0] for t in p.trace}
    assert sources == {"exact", "tcam", "default"}
    assert [p.egress.data for p in runs[0]] == [p.egress.data for p in runs[1]]
    assert any(p.egress.sent and p.egress.data != p.frame for p in runs[0])


def test_unsent_checksums():
    """Every frame leaves unchanged, its TCP or UDP checksum verified by scapy, at two and eight
    stages and with the writes of absent headers."""
    for stages, absent in ((2, False), (2, True), (8, False), (8, True)):
        m = Model(num_stages=stages)
        unsent_checksums.program(m.fw, stages, absent_headers=absent)
        rng = random.Random(stages + absent)
        kinds = set()
        for port, frame in unsent_checksums.traffic(rng, 80):
            pkt = m.packet(port, frame)
            assert not pkt.hidden_writes
            assert pkt.egress.data == frame, (stages, absent, Ether(frame).summary())
            packet = Ether(pkt.egress.data)
            layer = unsent_checksums.l4_layer(packet)
            assert layer.chksum == unsent_checksums.l4_rebuilt_checksum(packet)
            tail = [pkt.phv.get(P.W(unsent_checksums.TAIL_WORD + k)) for k in range(unsent_checksums.TAIL_WORDS)]
            assert all(tail[:min(stages, unsent_checksums.TAIL_WORDS)])
            if absent:
                assert any(pkt.phv.get(P.W(w)) for w in (10, 12, 15, 16, 25, 28, 29, 30, 31))
            kinds.add((type(layer).__name__, IP in packet))
        assert len(kinds) == 4, kinds


def test_odd_checksums():
    """Headers at odd image bytes: the model's egress equals the rebuild of the checksum rules."""
    m = Model(num_stages=odd_checksums.STAGES)
    odd_checksums.program(m.fw)
    kinds = set()
    for port, frame in odd_checksums.traffic(random.Random(74), 200):
        pkt = m.packet(port, frame)
        assert not pkt.hidden_writes
        assert pkt.egress.data == odd_checksums.expected(frame), odd_checksums.kind_of(frame)
        kinds.add(odd_checksums.kind_of(frame)[:3])
    assert len(kinds) == 4 * len(odd_checksums.MODES)
