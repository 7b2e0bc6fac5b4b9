import random

import pytest
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Ether
from scapy.packet import Raw

from lgsmodel import Model, csum, encoder as enc, ingress as I, phv as P
from lgsmodel import stage as S
from lgsmodel.ingress import Beat, frame_to_beats
from lgsmodel.deparser import DeparserConfig
from lgsmodel.model import hidden_writes as model_hidden_writes
from tests.cases import basic_graph as G
from tests.cases import vxlan_rewrite

MAC = dict(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")


def basic():
    m = Model()
    G.program(m.fw)
    return m


def test_rewrites_give_scapy_checksums():
    """Actions rewrite addresses, ports and TTL; the egress must equal scapy's full recomputation.

    Every frame takes the port writes of both TCP and UDP, and the one into the header that the
    frame does not have is left out of its checksum.
    """
    rng = random.Random(31)
    new_src, new_dst, new_port, ttl = 0xC0A80101, 0x0A000002, 0x1F90, 7
    m = basic()
    m.fw.action_word(0, 1, S.action_word([
        S.op(S.ALU_SET, P.W(G.word("ipv4", 12)), src=new_src),
        S.op(S.ALU_SET, P.W(G.word("ipv4", 16)), src_kind=S.SRC_ACTION_DATA),
        S.op(S.ALU_SET, P.W(G.word("ipv4", 8)), lsb=24, width=8, src=ttl),
        S.op(S.ALU_SET, P.W(G.word("tcp")), lsb=16, width=16, src=new_port),
        S.op(S.ALU_SET, P.W(G.word("udp")), lsb=0, width=16, src=new_port),
        S.op(S.ALU_ADD, P.W(G.word("ipv6", 36)), src=1),
    ]))
    m.fw.stage_policy(0, default_action=1, default_data=new_dst)
    m.fw.commit()
    zero_udp = ffff_udp = 0
    for n in range(300):
        payload = Raw(bytes(rng.randrange(256) for _ in range(rng.randrange(20, 80))))
        v6 = rng.random() < 0.25
        if v6:
            ip = IPv6(src="2001:db8::1", dst="2001:db8::%x" % rng.randrange(1 << 16))
        else:
            ip = IP(src="10.0.0.%d" % rng.randrange(256), dst="10.1.0.1", ttl=64)
        if rng.random() < 0.5:
            l4 = TCP(sport=rng.randrange(65536), dport=rng.randrange(65536))
        else:
            l4 = UDP(sport=rng.randrange(65536), dport=rng.randrange(65536))
            if rng.random() < 0.2:
                l4.chksum = 0
        frame = bytes(Ether(**MAC) / ip / l4 / payload)
        pkt = m.packet(0, frame)
        assert not pkt.hidden_writes

        want = Ether(frame)
        if v6:
            want[IPv6].dst = "2001:db8::%x" % ((int(want[IPv6].dst.split(":")[-1], 16) + 1) & 0xFFFF)
        else:
            want[IP].src, want[IP].dst, want[IP].ttl = "192.168.1.1", "10.0.0.2", ttl
            del want[IP].chksum
        l4 = want[TCP] if want.haslayer(TCP) else want[UDP]
        if want.haslayer(TCP):
            l4.sport = new_port
        else:
            l4.dport = new_port
        keep_zero = want.haslayer(UDP) and Ether(frame)[UDP].chksum == 0
        del l4.chksum
        want = bytes(want)
        if keep_zero:
            want = bytearray(want)
            at = 14 + (40 if v6 else 20) + 6
            want[at:at + 2] = b"\x00\x00"
            want = bytes(want)
            zero_udp += 1
        assert pkt.egress.data == want, (n, Ether(frame).summary())
    assert zero_udp > 5


def test_ingress_drop_reasons():
    m = basic()
    good = bytes(Ether(**MAC) / IP() / UDP() / Raw(b"g" * 40))
    cases = [
        (frame_to_beats(good[:59]), I.RX_RUNT),
        (frame_to_beats(good + bytes(9217 - len(good))), I.RX_OVERSIZE),
        (frame_to_beats(good, err=True), I.RX_FCS),
    ]
    beats = frame_to_beats(good)
    beats[0] = Beat(beats[0].data, keep=(1 << 31) - 1, sop=True)
    cases.append((beats, I.RX_KEEP))
    beats = frame_to_beats(good)
    beats[-1] = Beat(beats[-1].data, keep=0b1011, last=True)
    cases.append((beats, I.RX_KEEP_LAST))
    beats = frame_to_beats(good)
    beats[-1] = Beat(beats[-1].data, keep=0, last=True)
    cases.append((beats, I.RX_KEEP_LAST))
    cases.append((frame_to_beats(good)[1:], I.RX_NO_SOP))
    cases.append((frame_to_beats(good)[:-1], I.RX_NO_EOP))
    for beats, reason in cases:
        before = [list(x) for x in m.rx_drops]
        ids = m.ingress_beats(2, beats + frame_to_beats(good))
        assert len(ids) == 1, reason
        after = m.rx_drops[2]
        assert [after[r] - before[2][r] for r in range(8)] == [int(r == reason) for r in range(8)]
    assert len(m.waiting[2]) == len(cases)

    # exactly 60 and 9216 bytes pass, each lost fragment without sop is one drop
    assert len(m.ingress_frame(3, good[:60])) == 1
    assert len(m.ingress_frame(3, good + bytes(9216 - len(good)))) == 1
    stray = frame_to_beats(good)[1:] + frame_to_beats(good)[2:]
    assert m.ingress_beats(3, stray) == [] and m.rx_drops[3][I.RX_NO_SOP] == 2


def test_epochs_and_banks():
    m = basic()
    frame = bytes(Ether(**MAC) / IP() / UDP() / Raw(b"k" * 40))
    m.fw.stage_policy(0, default_action=2)
    m.fw.action_word(0, 2, S.action_word([S.op(S.ALU_SET, P.B(P.B_EGRESS_PORT), src=5)]))
    assert m.fw.commit().data == 1
    m.fw.action_word(0, 2, S.action_word([S.op(S.ALU_SET, P.B(P.B_EGRESS_PORT), src=6)]))

    # shadow writes wait for the commit, an old-epoch packet keeps its bank
    assert m.packet(0, frame).egress.tuser.egress_port == 5
    assert m.fw.commit().data == 2
    assert m.packet(0, frame).egress.tuser.egress_port == 6
    assert m.packet(0, frame, epoch=1).egress.tuser.egress_port == 5

    # before the first commit the reset configuration drops everything at a parse miss
    fresh = Model()
    G.program(fresh.fw)
    assert fresh.packet(0, frame).meta.perr == P.PERR_MISS


def test_exact_and_tcam_resolution():
    m = basic()
    select = G.key_select({i: G.byte("ipv4", 12 + i) for i in range(8)} |
                          {16 + i: G.byte("ipv4", 12 + i) for i in range(8)})
    m.fw.xbar_select(0, select)
    for action, port in ((1, 1), (2, 2), (3, 3), (4, 7)):
        m.fw.action_word(0, action, S.action_word([
            S.op(S.ALU_SET, P.B(P.B_EGRESS_PORT), src=port),
            S.op(S.ALU_SET, P.W(60), src_kind=S.SRC_ACTION_DATA)]))
    m.fw.stage_policy(0, default_action=4, default_data=0xD)
    m.fw.commit()

    def run(src):
        pkt = m.packet(0, bytes(Ether(**MAC) / IP(src=src, dst="9.9.9.9") / UDP() / Raw(b"r" * 30)))
        return pkt.egress.tuser.egress_port, pkt.phv.get(P.W(60))

    key = bytes([10, 0, 0, 1, 9, 9, 9, 9]) + bytes(8)
    assert m.fw.exact_insert(0, key, 1, 0xE).status == enc.ST_OK
    assert m.fw.exact_insert(0, key, 3, 0xF).status == enc.ST_DUP
    m.fw.tcam_write(0, 5, 0x0A00_0000 << 32, 0xFF00_0000 << 32, 2, 0x7)
    m.fw.tcam_write(0, 2, 0x0A00_0001 << 32, 0xFFFF_FFFF << 32, 3, 0x3)
    assert run("10.0.0.1") == (1, 0xE)
    assert run("10.0.0.2") == (2, 0x7)
    assert run("11.0.0.1") == (7, 0xD)

    m.fw.stage_policy(0, default_action=4, default_data=0xD, tcam_first=1)
    m.fw.commit()
    assert run("10.0.0.1") == (3, 0x3)
    m.fw.stage_policy(0, default_action=4, default_data=0xD, tcam_off=1)
    m.fw.commit()
    assert run("10.0.0.2") == (7, 0xD)
    assert m.fw.exact_delete(0, key).status == enc.ST_OK
    assert m.fw.exact_delete(0, key).status == enc.ST_MISSING
    assert run("10.0.0.1") == (7, 0xD)
    assert m.fw.exact_seed(0, 1, 2).status == enc.ST_OK
    m.fw.exact_insert(0, key, 1, 0)
    assert m.fw.exact_seed(0, 3, 4).status == enc.ST_LOCKED


def test_exact_insert_bounds():
    m = Model(exact_depth=256)
    rng = random.Random(32)
    keys = [rng.getrandbits(128) for _ in range(900)]
    for n, key in enumerate(keys):
        call = m.fw.exact_insert(0, key, n & 0xFF, n)
        exp = call.expect
        assert exp.response.status == enc.ST_OK
        if n < 8:
            assert exp.allowed == set()
        if exp.moves_max == 0:
            assert not exp.check(enc.Response(enc.ST_OK, moves=1, opcode=enc.OP_EXACT_INSERT))
        assert exp.check(enc.Response(enc.ST_OK, moves=0, opcode=enc.OP_EXACT_INSERT))
    full = enc.Response(enc.ST_FULL, opcode=enc.OP_EXACT_INSERT)
    assert exp.check(full)
    exp.accept(full)
    assert keys[-1] not in m.stages[0].exact.entries and len(m.stages[0].exact.entries) == 899


def test_deferred_control_slots_in_pipeline_order():
    m = basic()
    m.fw.action_word(0, 1, S.action_word(salu0=S.salu_ctl(0, S.index_sel(S.IDX_ACTION_DATA))))
    m.fw.salu_program(0, 0, 0, S.salu_program(updates=[S.salu_update(lo_op=2, lo_src=2)] * 4, k0=1))
    m.fw.stage_policy(0, default_action=1, default_data=17)
    m.fw.commit()
    m.deferred = True
    first = m.fw.reg_read(0, 0, 17)
    second = m.fw.reg_write(0, 0, 17, 100)
    assert first.status is None
    frame = bytes(Ether(**MAC) / IP() / UDP() / Raw(b"d" * 40))
    ids = [m.submit(p, frame) for p in (0, 1, 0, 2)]
    m.run([ids[0], ids[1], "ctrl", ids[2], {"kind": "ctrl", "ts_pipe": 9}, ids[3]])
    assert first.status == enc.ST_OK and first.data == 2
    assert second.data == 3
    assert m.reg(0, 0, 17) == 101
    assert [m.packets[i].port for i in m.egress[0]] == [0, 0]


def test_drop_mirror_punt_and_empty_header():
    m = Model()
    G.program(m.fw, policy=P.POLICY_CPU, cpu_port=0x40)
    m.fw.deparse_global(cpu_port=0x40, cpu_queue=5)
    m.fw.xbar_select(0, G.key_select({16: G.byte("ipv4", 1)}))
    flags = P.B(P.B_EGRESS_FLAGS)
    m.fw.action_word(0, 1, S.action_word([S.op(S.ALU_SET, flags, src=1)]))
    m.fw.action_word(0, 2, S.action_word([S.op(S.ALU_SET, flags, src=3),
                                          S.op(S.ALU_SET, P.B(P.B_MIRROR_SESSION), src=0x77)]))
    m.fw.action_word(0, 3, S.action_word(hdr_clear=(1 << 64) - 1))
    for index, tos in enumerate((1, 2, 3)):
        m.fw.tcam_write(0, index, tos << 56, 0xFF << 56, tos)
    m.fw.commit()

    def frame(tos):
        return bytes(Ether(**MAC) / IP(tos=tos, src="1.1.1.1", dst="2.2.2.2") / UDP() / Raw(b"m" * 40))

    drop = m.packet(3, frame(1))
    assert not drop.egress.sent and drop.egress.drop == 1 and m.tx_drops[3] == [0, 1]
    mirror = m.packet(3, frame(2))
    assert mirror.egress.data == frame(2)
    user = mirror.egress.tuser
    assert (user.drop, user.mirror, user.mirror_session, user.egress_port) == (1, 1, 0x77, 3)
    empty = m.packet(3, frame(3))
    assert not empty.egress.sent and m.tx_drops[3] == [0, 2]

    bad = bytearray(frame(0))
    bad[14] = 0x55
    punt = m.packet(2, bytes(bad))
    assert punt.meta.kind == P.SLOT_PUNT and punt.egress.data == bytes(bad)
    assert (punt.egress.tuser.egress_port, punt.egress.tuser.queue, punt.egress.tuser.perr) == (0x40, 5, P.PERR_MISS)
    assert [e.sent for e in m.expected_egress(3)] == [False, True, False]


def test_pipeline_order_decides_stateful_results():
    def build():
        m = basic()
        # register 0 = register * 2 + opnd0, with opnd0 the ingress port
        m.fw.salu_program(0, 0, 0, S.salu_program(updates=[S.salu_update(lo_op=2, lo_src=0, out=2)] * 4))
        m.fw.salu_program(0, 1, 0, S.salu_program(updates=[S.salu_update(lo_op=1, lo_src=0, out=0)] * 4))
        m.fw.action_word(0, 1, S.action_word(
            salu0=S.salu_ctl(0, S.index_sel(S.IDX_ACTION_DATA), opnd0=P.B(P.B_INGRESS_PORT), out_dst=P.W(60)),
            salu1=S.salu_ctl(0, S.index_sel(S.IDX_ACTION_DATA), opnd0=P.B(P.B_INGRESS_PORT), out_dst=P.W(61))))
        m.fw.stage_policy(0, default_action=1)
        m.fw.commit()
        return m

    frame = bytes(Ether(**MAC) / IP() / UDP() / Raw(b"o" * 40))
    a, b = build(), build()
    ids_a = [a.submit(p, frame) for p in (1, 2, 1)]
    ids_b = [b.submit(p, frame) for p in (1, 2, 1)]
    a.run(ids_a)
    b.run([ids_b[0], ids_b[2], ids_b[1]])
    assert [a.packets[i].phv.get(P.W(61)) for i in ids_a] == [0, 1, 2]
    assert [b.packets[i].phv.get(P.W(61)) for i in ids_b] == [0, 1, 1]
    assert a.reg(0, 1, 0) == 1 and b.reg(0, 1, 0) == 2
    c = build()
    c.submit(0, frame)
    with pytest.raises(ValueError):
        c.process(c.submit(0, frame))


def test_busy_commit_changes_nothing():
    m = basic()
    frame = bytes(Ether(**MAC) / IP() / UDP() / Raw(b"b" * 40))
    word = lambda port: S.action_word([S.op(S.ALU_SET, P.B(P.B_EGRESS_PORT), src=port)])
    m.fw.stage_policy(0, default_action=1)
    m.fw.action_word(0, 1, word(5))
    m.fw.commit()
    m.packet(0, frame, epoch=0)
    m.fw.action_word(0, 1, word(6))
    call = m.fw.commit()
    busy = enc.Response(enc.ST_BUSY, opcode=enc.OP_COMMIT)
    assert call.data == 2 and call.expect.check(busy)
    call.expect.accept(busy)
    assert m.epoch == 1
    assert m.packet(0, frame, epoch=0).meta.perr == P.PERR_MISS
    assert m.packet(0, frame).egress.tuser.egress_port == 5
    assert m.fw.commit().data == 2
    assert m.packet(0, frame).egress.tuser.egress_port == 6


def test_busy_commit_needs_a_packet_of_the_replaced_epoch():
    m = basic()
    frame = bytes(Ether(**MAC) / IP() / UDP() / Raw(b"b" * 40))
    busy = enc.Response(enc.ST_BUSY, opcode=enc.OP_COMMIT)
    assert not m.fw.commit().expect.check(busy)
    m.packet(0, frame)
    assert not m.fw.commit().expect.check(busy)
    assert m.epoch == 2


def test_busy_commit_counts_packets_until_its_response():
    """Two commits pushed back to back: the packets of the first drain come out after both calls."""
    m = basic()
    frame = bytes(Ether(**MAC) / IP() / UDP() / Raw(b"b" * 40))
    busy = enc.Response(enc.ST_BUSY, opcode=enc.OP_COMMIT)
    m.fw.commit()
    first, second = m.execute(enc.commit() + enc.commit())
    assert (first.response.data, second.response.data) == (2, 3)
    assert not second.check(busy)
    m.packet(0, frame, epoch=1)
    assert second.check(busy)
    second.accept(busy)
    assert m.epoch == 2
    assert m.fw.commit().data == 3


def test_exact_insert_full_needs_a_full_stash():
    m = Model(exact_depth=256)
    table = m.stages[0].exact
    rng = random.Random(33)
    target = rng.getrandbits(128)
    want = table.slots(target)
    blockers = []
    for way in range(4):
        while True:
            key = rng.getrandbits(128)
            if table.slots(key)[way] == want[way]:
                blockers.append(key)
                break
    for key in blockers:
        assert m.fw.exact_insert(0, key, 1, 0).status == enc.ST_OK
    exp = m.fw.exact_insert(0, target, 1, 0).expect
    assert exp.moves_max == 8 and exp.allowed == set()
    assert exp.check(enc.Response(enc.ST_OK, moves=8, opcode=enc.OP_EXACT_INSERT))
    assert not exp.check(enc.Response(enc.ST_FULL, opcode=enc.OP_EXACT_INSERT))


def test_vxlan_rewrites_keep_both_checksum_levels():
    """Outer and inner fields rewritten; scapy recomputes every checksum of the expected frame."""
    m = Model(num_stages=2)
    vxlan_rewrite.program(m.fw)
    rng = random.Random(41)
    zero_outer = 0
    for n, (port, frame) in enumerate(vxlan_rewrite.traffic(rng, 200)):
        pkt = m.packet(port, frame)
        assert pkt.egress.data == vxlan_rewrite.expected(frame), (n, Ether(frame).summary())
        assert not pkt.hidden_writes
        zero_outer += Ether(frame)[UDP].chksum == 0
    assert zero_outer > 10


def test_unsent_writes_leave_l4_checksums():
    """Writes into the UDP image bytes of a TCP frame and into bytes that no header holds change
    no checksum, so the frame leaves as it came."""
    m = basic()
    ids = G.header_ids()
    assert ids[252] == G.UNUSED_ID
    m.fw.action_word(0, 1, S.action_word([S.op(S.ALU_SET, P.W(G.word("udp")), src=0x12345678),
                                          S.op(S.ALU_SET, P.W(63), src=0x9ABCDEF0)]))
    m.fw.stage_policy(0, default_action=1)
    m.fw.commit()
    rng = random.Random(33)
    for n in range(100):
        ip = IP(src="10.0.0.%d" % n, dst="10.0.1.2") if n % 2 else IPv6(src="2001:db8::%x" % n, dst="2001:db8::1")
        l4 = TCP(sport=rng.randrange(65536), dport=2) if n % 4 < 2 else UDP(sport=rng.randrange(65536), dport=53)
        frame = bytes(Ether(**MAC) / ip / l4 / Raw(bytes(rng.randrange(256) for _ in range(rng.randrange(40)))))
        frame += bytes(max(0, 60 - len(frame)))
        pkt = m.packet(0, frame)
        assert not pkt.hidden_writes
        if isinstance(l4, UDP):
            # the udp write lands in the frame's own header, and the checksum follows it
            want = Ether(frame)
            want[UDP].sport, want[UDP].dport = 0x1234, 0x5678
            del want[UDP].chksum
            assert pkt.egress.data == bytes(want), n
        else:
            assert pkt.egress.data == frame, n


def test_extracted_bytes_that_are_not_sent():
    """Image bytes that the parser wrote under a header that is not valid count in neither sum,
    so a frame without actions keeps its checksum."""
    m = Model()
    G.program(m.fw)
    ids = G.header_ids()
    tcp = G.IMAGE["tcp"][0]
    ids[tcp + 18] = ids[tcp + 19] = G.UNUSED_ID
    m.fw.deparse_hdr_ids(ids)
    m.fw.commit()
    frame = bytes(Ether(**MAC) / IP(src="10.0.0.1", dst="10.0.0.2") / TCP(sport=1, dport=2, urgptr=0x4321)
                  / Raw(b"t" * 20))
    pkt = m.packet(0, frame)
    at = 14 + 20 + 16
    assert pkt.egress.data == frame[:14 + 20 + 18] + frame[14 + 20 + 20:]
    assert pkt.egress.data[at:at + 2] == frame[at:at + 2]


def test_hidden_writes_name_unsent_bytes_that_a_checksum_counts():
    """An unsent byte inside an IPv4 header or its addresses still counts, one in an L4 region
    does not."""
    parsed = bytearray(256)
    parsed[40] = 0x45
    meta = P.Meta(hdr_valid=1 << 7)
    meta.csum[P.CSUM_OUTER] = P.CsumInfo(ip_kind=1, ip_off=40, l4_kind=1, l4_off=112)
    cfg = DeparserConfig({})
    cfg.hdr_id = [7 if 40 <= k < 58 else 63 for k in range(256)]
    for k, hidden in ((58, True), (120, False), (255, False), (30, False)):
        final = bytearray(parsed)
        final[k] = 1
        assert model_hidden_writes(cfg, bytes(parsed), bytes(final), meta) == hidden, k
