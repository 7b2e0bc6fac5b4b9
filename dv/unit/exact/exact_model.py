"""Reference model of the exact match table, written from its format document."""

import zlib

NUM_WAYS = 4
STASH_ENTRIES = 8
MAX_MOVES = 8
KEY_BYTES = 16

ST_OK = 0
ST_DUP = 1
ST_FULL = 2
ST_MISSING = 3
ST_BAD_OPCODE = 6
ST_ECC_ERROR = 10
ST_LOCKED = 11

TBL_INSERT = 0
TBL_DELETE = 1
TBL_SEED = 2

# entry fields in the ram word
DATA_LSB = 0
ACTION_LSB = 32
KEY_LSB = 40
VALID_BIT = 168
ENTRY_W = 169
CODE_W = 178


def key_bytes(key):
    """Key byte i is key bits [8i+7:8i]."""
    return key.to_bytes(KEY_BYTES, "little")


def crc_pair(key, seed_a, seed_b):
    data = key_bytes(key)
    return zlib.crc32(data, seed_a), zlib.crc32(data[::-1], seed_b)


def slots(key, depth, seed_a, seed_b):
    crc_a, crc_b = crc_pair(key, seed_a, seed_b)
    fields = [crc_a & 0xFFF, (crc_a >> 12) & 0xFFF, crc_b & 0xFFF, (crc_b >> 12) & 0xFFF]
    return [f % depth for f in fields]


def _parity_masks():
    masks = [0] * HAM_W
    pos = 3
    for i in range(ENTRY_W):
        while pos & (pos - 1) == 0:
            pos += 1
        for j in range(HAM_W):
            if (pos >> j) & 1:
                masks[j] |= 1 << i
        pos += 1
    return masks


HAM_W = CODE_W - ENTRY_W - 1
_MASKS = _parity_masks()


def encode(data):
    """SECDED code word of an entry, as lgs_secded_enc builds it."""
    hamming = sum((bin(data & m).count("1") & 1) << j for j, m in enumerate(_MASKS))
    word = (hamming << ENTRY_W) | data
    overall = bin(word).count("1") & 1
    return (overall << (CODE_W - 1)) | word


def is_codeword(word):
    return encode(word & ((1 << ENTRY_W) - 1)) == word


def pack_entry(key, action, data, valid=1):
    return (valid << VALID_BIT) | (key << KEY_LSB) | (action << ACTION_LSB) | data


def unpack_entry(word):
    return {
        "valid": (word >> VALID_BIT) & 1,
        "key": (word >> KEY_LSB) & ((1 << 128) - 1),
        "action": (word >> ACTION_LSB) & 0xFF,
        "data": word & 0xFFFFFFFF,
    }


class ExactModel:
    """Installed keys, seeds and the status rules that depend on them alone."""

    def __init__(self, depth):
        self.depth = depth
        self.reset()

    def reset(self):
        self.seed_a = 0
        self.seed_b = 0
        self.keys = {}
        self.version = getattr(self, "version", 0) + 1

    def slots(self, key):
        return slots(key, self.depth, self.seed_a, self.seed_b)

    def crc_pair(self, key):
        return crc_pair(key, self.seed_a, self.seed_b)

    def lookup(self, key):
        """Expected (hit, action, data) on a table without injected errors."""
        if key in self.keys:
            action, data = self.keys[key]
            return 1, action, data
        return 0, 0, 0

    def allowed(self, op, key):
        """Statuses that the model allows for a request."""
        if op == TBL_INSERT:
            if key in self.keys:
                return {ST_DUP}
            return {ST_OK, ST_FULL}
        if op == TBL_DELETE:
            return {ST_OK} if key in self.keys else {ST_MISSING}
        if op == TBL_SEED:
            return {ST_LOCKED} if self.keys else {ST_OK}
        return {ST_BAD_OPCODE}

    def apply(self, op, key, action, data, status):
        if status != ST_OK:
            return
        self.version += 1
        if op == TBL_INSERT:
            self.keys[key] = (action, data)
        elif op == TBL_DELETE:
            del self.keys[key]
        elif op == TBL_SEED:
            self.seed_a = key & 0xFFFFFFFF
            self.seed_b = (key >> 32) & 0xFFFFFFFF


def _crc_columns(reverse):
    """CRC-32 with seed 0 is affine in the key: crc(k) = sum of columns ^ crc(0)."""
    base = zlib.crc32(bytes(KEY_BYTES))
    cols = []
    for i in range(8 * KEY_BYTES):
        data = (1 << i).to_bytes(KEY_BYTES, "little")
        if reverse:
            data = data[::-1]
        cols.append(zlib.crc32(data) ^ base)
    return base, cols


def key_for_slots(want, depth, rng):
    """A random key whose way slots (seeds zero) are want[0..3], by solving over GF(2)."""
    bits = depth.bit_length() - 1
    base_a, cols_a = _crc_columns(False)
    base_b, cols_b = _crc_columns(True)
    rows = []
    for way, slot in enumerate(want):
        base, cols = (base_a, cols_a) if way < 2 else (base_b, cols_b)
        shift = 12 * (way % 2)
        for b in range(bits):
            pos = shift + b
            mask = sum(1 << i for i, c in enumerate(cols) if (c >> pos) & 1)
            rhs = ((slot >> b) & 1) ^ ((base >> pos) & 1)
            rows.append([mask, rhs])
    # gaussian elimination, free variables random
    pivots = []
    for row in rows:
        for pivot_bit, prow in pivots:
            if (row[0] >> pivot_bit) & 1:
                row[0] ^= prow[0]
                row[1] ^= prow[1]
        if row[0] == 0:
            assert row[1] == 0, "inconsistent slot request"
            continue
        pivot_bit = row[0].bit_length() - 1
        for _, prow in pivots:
            if (prow[0] >> pivot_bit) & 1:
                prow[0] ^= row[0]
                prow[1] ^= row[1]
        pivots.append((pivot_bit, row))
    key = rng.getrandbits(8 * KEY_BYTES)
    for pivot_bit, _ in pivots:
        key &= ~(1 << pivot_bit)
    for pivot_bit, (mask, rhs) in pivots:
        value = rhs ^ (bin(key & mask & ~(1 << pivot_bit)).count("1") & 1)
        key |= value << pivot_bit
    assert slots(key, depth, 0, 0) == list(want)
    return key
