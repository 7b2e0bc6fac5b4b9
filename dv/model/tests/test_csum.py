import random

from scapy.layers.inet import IP, TCP, UDP
from scapy.packet import Raw

from lgsmodel import csum


def _fields(pkt):
    ip = pkt[IP]
    l4 = pkt[ip.payload.__class__]
    return (bytes.fromhex("%08x%08x" % (int.from_bytes(bytes(map(int, ip.src.split("."))), "big"),
                                         int.from_bytes(bytes(map(int, ip.dst.split("."))), "big")))
            + l4.sport.to_bytes(2, "big") + l4.dport.to_bytes(2, "big"))


def _built(pkt):
    return pkt.__class__(bytes(pkt))


def _random_ip(rng):
    return ".".join(str(rng.randrange(256)) for _ in range(4))


def _check(rng, l4cls, old_pkt, new_src, new_sport):
    old = _built(old_pkt)
    new = old.copy()
    new[IP].src = new_src
    new[l4cls].sport = new_sport
    del new[IP].chksum
    del new[l4cls].chksum
    new = _built(new)
    kind = "udp" if l4cls is UDP else "tcp"
    got = csum.l4_update(kind, old[l4cls].chksum, csum.ones_sum(_fields(old)), csum.ones_sum(_fields(new)))
    return got, new[l4cls].chksum


def test_ipv4_header_checksum():
    rng = random.Random(4)
    for _ in range(200):
        pkt = _built(IP(src=_random_ip(rng), dst=_random_ip(rng), ttl=rng.randrange(256),
                        id=rng.randrange(65536), options=b"\x01" * 4 * rng.randrange(3)) / Raw(b"x"))
        hdr = bytes(pkt)[:pkt.ihl * 4]
        assert csum.ipv4_header_checksum(hdr) == pkt.chksum


def test_rfc1624_against_recompute():
    rng = random.Random(5)
    for _ in range(400):
        l4cls = rng.choice([UDP, TCP])
        payload = bytes(rng.randrange(256) for _ in range(rng.randrange(0, 40)))
        l4 = l4cls(sport=rng.randrange(65536), dport=rng.randrange(65536))
        pkt = IP(src=_random_ip(rng), dst=_random_ip(rng)) / l4 / Raw(payload)
        got, want = _check(rng, l4cls, pkt, _random_ip(rng), rng.randrange(65536))
        assert got == want


def _sport_for_zero_udp(pkt):
    probe = pkt.copy()
    probe[UDP].sport = 0
    del probe[UDP].chksum
    del probe[IP].chksum
    computed = _built(probe)[UDP].chksum
    # with sport 0 the sum is ~computed, so sport = computed closes the sum to 0xffff
    return computed if computed != 0xFFFF else None


def test_udp_result_zero_sent_as_ffff():
    rng = random.Random(6)
    hits = 0
    for _ in range(200):
        pkt = IP(src=_random_ip(rng), dst=_random_ip(rng)) / UDP(sport=rng.randrange(65536), dport=53) / Raw(b"ab")
        target = pkt.copy()
        target[IP].src = _random_ip(rng)
        sport = _sport_for_zero_udp(target)
        if sport is None:
            continue
        got, want = _check(rng, UDP, pkt, target[IP].src, sport)
        assert want == 0xFFFF
        assert got == 0xFFFF
        hits += 1
    assert hits > 150


def test_udp_from_ffff_and_zero():
    rng = random.Random(7)
    hits = 0
    for _ in range(100):
        pkt = IP(src=_random_ip(rng), dst=_random_ip(rng)) / UDP(sport=1, dport=53) / Raw(b"ab")
        pkt[UDP].sport = _sport_for_zero_udp(pkt) or 1
        old = _built(pkt)
        if old[UDP].chksum != 0xFFFF:
            continue
        got, want = _check(rng, UDP, old, _random_ip(rng), rng.randrange(65536))
        assert got == want
        hits += 1
    assert hits > 50

    old = _built(IP(src="10.0.0.1", dst="10.0.0.2") / UDP(sport=1, dport=2, chksum=0) / Raw(b"abcd"))
    assert old[UDP].chksum == 0
    assert csum.l4_update("udp", 0, 0x1234, 0x4321) == 0


def test_tcp_zero_result_kept():
    assert csum.l4_update("tcp", 0x0000, 0x1234, 0x1234) == 0x0000
    assert csum.rfc1624_update(0xFFFE, 0x0001, 0x0000) == 0x0000


def test_region_sum_leaves_out_unsent_bytes():
    rng = random.Random(8)
    for _ in range(200):
        image = bytes(rng.randrange(256) for _ in range(256))
        sent = [rng.random() < 0.7 for _ in range(256)]
        start = rng.randrange(256)
        skip = start + rng.randrange(0, 40)
        masked = bytearray(b if flag else 0 for b, flag in zip(image, sent))
        assert csum.region_sum(image, start, skip, sent) == csum.region_sum(masked, start, skip)
    # an odd start keeps the word pairs of the image
    image = bytearray(256)
    image[3], image[4] = 0x12, 0x34
    sent = [k != 4 for k in range(256)]
    assert csum.region_sum(image, 3, None, sent) == 0x1200
    assert csum.region_sum(image, 3, None, [True] * 256) == 0x1234
    assert csum.region_sum(image, 3, 3, sent) == 0


def test_sent_bytes_follow_the_valid_bits():
    ids = [k % 64 for k in range(256)]
    sent = csum.sent_bytes(ids, (1 << 5) | (1 << 63))
    assert [k for k in range(256) if sent[k]] == [5, 63, 69, 127, 133, 191, 197, 255]
