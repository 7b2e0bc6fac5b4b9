import random
import zlib

from lgsmodel import crc


def test_crc32_matches_zlib():
    rng = random.Random(1)
    for _ in range(300):
        data = bytes(rng.randrange(256) for _ in range(rng.randrange(0, 80)))
        seed = rng.getrandbits(32)
        assert crc.crc32(data, seed) == zlib.crc32(data, seed)


def test_exact_pair_matches_zlib():
    rng = random.Random(2)
    for _ in range(200):
        key = bytes(rng.randrange(256) for _ in range(16))
        sa, sb = rng.getrandbits(32), rng.getrandbits(32)
        a, b = crc.exact_index_pair(key, sa, sb)
        assert a == zlib.crc32(key, sa)
        assert b == zlib.crc32(bytes(reversed(key)), sb)


def test_exact_way_fields():
    a, b = 0x00ABC123, 0x00456DEF
    assert crc.exact_way_indices(a, b, 4096) == [0x123, 0xABC, 0xDEF, 0x456]
    assert crc.exact_way_indices(a, b, 256) == [0x23, 0xBC, 0xEF, 0x56]


def test_hash_pair_mask_and_order():
    rng = random.Random(3)
    for _ in range(100):
        key = bytes(rng.randrange(256) for _ in range(64))
        mask = rng.getrandbits(64)
        s0, s1 = rng.getrandbits(32), rng.getrandbits(32)
        data = bytes(key[i] if mask >> i & 1 else 0 for i in range(64))
        assert crc.hash_pair(key, mask, s0, s1) == (zlib.crc32(data, s0), zlib.crc32(data[::-1], s1))


def test_known_value():
    assert crc.crc32(b"123456789") == 0xCBF43926


def test_key_for_slots_reaches_every_way():
    import random

    from lgsmodel.exact import ExactTable, key_for_slots

    rng = random.Random(3)
    for depth in (256, 1024, 4096):
        table = ExactTable(depth)
        table.seed_a, table.seed_b = rng.getrandbits(32), rng.getrandbits(32)
        for _ in range(20):
            slots = [rng.randrange(depth) for _ in range(4)]
            key = key_for_slots(slots, depth, table.seed_a, table.seed_b, rng)
            assert table.slots(key) == slots
