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
