from .crc import exact_index_pair, exact_way_indices
from .encoder import ST_DUP, ST_FULL, ST_LOCKED, ST_MISSING, ST_OK

STASH = 8
MAX_MOVES = 8


def key_bytes(key):
    return key.to_bytes(16, "little") if isinstance(key, int) else bytes(key)


class ExactTable:
    """Installed keys of one stage; placement is not modelled, only what it bounds."""

    def __init__(self, depth):
        self.depth = depth
        self.seed_a = 0
        self.seed_b = 0
        self.entries = {}
        self.claims = [{} for _ in range(4)]

    def slots(self, key):
        a, b = exact_index_pair(key_bytes(key), self.seed_a, self.seed_b)
        return exact_way_indices(a, b, self.depth)

    def _claim(self, key, step):
        for way, idx in enumerate(self.slots(key)):
            count = self.claims[way].get(idx, 0) + step
            if count:
                self.claims[way][idx] = count
            else:
                del self.claims[way][idx]

    def lookup(self, key):
        return self.entries.get(key)

    def certainly_free(self, key):
        return any(idx not in self.claims[way] for way, idx in enumerate(self.slots(key)))

    def insert(self, key, action, data):
        """Return (expected status, allowed statuses, moves bound) and install the key."""
        if key in self.entries:
            return ST_DUP, {ST_DUP}, 0
        free = self.certainly_free(key)
        allowed = {ST_OK}
        if not free and len(self.entries) >= STASH:
            allowed.add(ST_FULL)
        self.entries[key] = (action & 0xFF, data & 0xFFFFFFFF)
        self._claim(key, 1)
        return ST_OK, allowed, 0 if free else MAX_MOVES

    def undo_insert(self, key):
        if key in self.entries:
            self.delete(key)

    def delete(self, key):
        if key not in self.entries:
            return ST_MISSING
        del self.entries[key]
        self._claim(key, -1)
        return ST_OK

    def seed(self, seed_a, seed_b):
        if self.entries:
            return ST_LOCKED
        self.seed_a = seed_a & 0xFFFFFFFF
        self.seed_b = seed_b & 0xFFFFFFFF
        return ST_OK


def _crc_pair_bits(key_value, seed_a, seed_b):
    key = key_value.to_bytes(16, "little")
    a, b = exact_index_pair(key, seed_a, seed_b)
    return a | b << 32


def key_for_slots(slots, depth, seed_a=0, seed_b=0, rng=None):
    """A 16-byte key whose four candidate slots are `slots` (way 0 to 3).

    Both CRCs are affine in the key bits, so the way index bits are a linear system over
    GF(2) that is solved by elimination; free key bits are drawn from rng.
    """
    width = depth.bit_length() - 1
    fields = [(0, width), (12, width), (32, width), (44, width)]
    base = _crc_pair_bits(0, seed_a, seed_b)
    columns = [_crc_pair_bits(1 << bit, seed_a, seed_b) ^ base for bit in range(128)]

    # one row per constrained index bit: (key bit mask, wanted value)
    rows = []
    for way, (lsb, nbits) in enumerate(fields):
        for k in range(nbits):
            position = lsb + k
            mask = sum(1 << bit for bit in range(128) if columns[bit] >> position & 1)
            rows.append([mask, (slots[way] >> k & 1) ^ (base >> position & 1)])

    pivots = []
    for row in rows:
        for pivot_bit, pivot in pivots:
            if row[0] >> pivot_bit & 1:
                row[0] ^= pivot[0]
                row[1] ^= pivot[1]
        if row[0] == 0:
            if row[1]:
                raise ValueError("slots cannot be reached")
            continue
        pivot_bit = row[0].bit_length() - 1
        for _, other in pivots:
            if other[0] >> pivot_bit & 1:
                other[0] ^= row[0]
                other[1] ^= row[1]
        pivots.append((pivot_bit, row))

    key = rng.getrandbits(128) if rng is not None else 0
    for pivot_bit, _ in pivots:
        key &= ~(1 << pivot_bit)
    for pivot_bit, (mask, value) in pivots:
        rest = mask & ~(1 << pivot_bit)
        parity = bin(key & rest).count("1") & 1
        if parity ^ value:
            key |= 1 << pivot_bit
    return key.to_bytes(16, "little")
