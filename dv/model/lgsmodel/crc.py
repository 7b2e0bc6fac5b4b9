from functools import lru_cache

EXACT_KEY_BYTES = 16
XBAR_KEY_BYTES = 64
POLY = 0xEDB88320


def _table():
    table = []
    for n in range(256):
        c = n
        for _ in range(8):
            c = (c >> 1) ^ (POLY if c & 1 else 0)
        table.append(c)
    return table


TABLE = _table()


def crc32(data, seed=0):
    c = ~seed & 0xFFFFFFFF
    for b in data:
        c = TABLE[(c ^ b) & 0xFF] ^ (c >> 8)
    return ~c & 0xFFFFFFFF


@lru_cache(maxsize=65536)
def exact_index_pair(key, seed_a, seed_b):
    key = bytes(key)
    if len(key) != EXACT_KEY_BYTES:
        raise ValueError("exact key must be 16 bytes")
    return crc32(key, seed_a), crc32(key[::-1], seed_b)


def exact_way_indices(crc_a, crc_b, depth):
    fields = [crc_a & 0xFFF, (crc_a >> 12) & 0xFFF, crc_b & 0xFFF, (crc_b >> 12) & 0xFFF]
    return [f & (depth - 1) for f in fields]


@lru_cache(maxsize=256)
def _byte_mask(mask, nbytes):
    return int.from_bytes(bytes(0xFF if (mask >> i) & 1 else 0 for i in range(nbytes)), "little")


def masked_key(key, mask):
    key = bytes(key)
    value = int.from_bytes(key, "little") & _byte_mask(mask, len(key))
    return value.to_bytes(len(key), "little")


@lru_cache(maxsize=65536)
def hash_pair(key, mask, seed0, seed1):
    data = masked_key(key, mask)
    if len(data) != XBAR_KEY_BYTES:
        raise ValueError("crossbar key must be 64 bytes")
    return crc32(data, seed0), crc32(data[::-1], seed1)
