from dataclasses import dataclass, field

NUM_B = 64
NUM_H = 64
NUM_W = 64
NUM_HEADERS = 64
IMAGE_BYTES = NUM_W * 4
PHV_BYTES = NUM_B + 2 * NUM_H + 4 * NUM_W
BASE_H = NUM_B
BASE_W = NUM_B + 2 * NUM_H

CLS_B = 0
CLS_H = 1
CLS_W = 2
WIDTH = {CLS_B: 8, CLS_H: 16, CLS_W: 32}

# intrinsic containers
B_INGRESS_PORT = 0
B_PARSE_ERROR = 1
B_EGRESS_PORT = 2
B_EGRESS_QUEUE = 3
B_EGRESS_FLAGS = 4
B_MIRROR_SESSION = 5
H_FRAME_LEN = 0
H_INGRESS_TIME_LO = 1
H_INGRESS_TIME_HI = 2
FLAG_DROP = 1
FLAG_MIRROR = 2

# slot kinds
SLOT_NONE = 0
SLOT_PKT = 1
SLOT_DROP = 2
SLOT_PUNT = 3
SLOT_CTRL = 4
SLOT_SCRUB = 5

# parse errors
PERR_NONE = 0
PERR_TRUNC = 1
PERR_LEN_MIN = 2
PERR_LEN_MATCH = 3
PERR_STACK = 4
PERR_BUDGET = 5
PERR_MISS = 6

# parse policies
POLICY_DROP = 0
POLICY_CONTINUE = 1
POLICY_CPU = 2


def cnt_id(cls, idx):
    return (cls << 6) | idx


def cnt_split(cid):
    return (cid >> 6) & 3, cid & 63


def B(idx):
    return cnt_id(CLS_B, idx)


def H(idx):
    return cnt_id(CLS_H, idx)


def W(idx):
    return cnt_id(CLS_W, idx)


def cnt_phv_bytes(cid):
    cls, idx = cnt_split(cid)
    if cls == CLS_B:
        return [idx]
    if cls == CLS_H:
        return [BASE_H + 2 * idx, BASE_H + 2 * idx + 1]
    return [BASE_W + 4 * idx + k for k in range(4)]


CSUM_OUTER = 0
CSUM_INNER = 1


@dataclass
class CsumInfo:
    ip_kind: int = 0
    ip_off: int = 0
    l4_kind: int = 0
    l4_off: int = 0
    l4_sum: int = 0


@dataclass
class Meta:
    kind: int = SLOT_PKT
    epoch: int = 0
    port: int = 0
    hdr_valid: int = 0
    perr: int = PERR_NONE
    payload_off: int = 0
    frame_len: int = 0
    ts_ingress: int = 0
    ts_pipe: int = 0
    csum: list = field(default_factory=lambda: [CsumInfo(), CsumInfo()])


class Phv:
    def __init__(self):
        self.b = [0] * NUM_B
        self.h = [0] * NUM_H
        self.w = [0] * NUM_W

    def copy(self):
        other = Phv()
        other.b = list(self.b)
        other.h = list(self.h)
        other.w = list(self.w)
        return other

    def __eq__(self, other):
        return self.b == other.b and self.h == other.h and self.w == other.w

    def _array(self, cls):
        return {CLS_B: self.b, CLS_H: self.h, CLS_W: self.w}[cls]

    def get(self, cid):
        cls, idx = cnt_split(cid)
        return self._array(cls)[idx]

    def set(self, cid, value):
        cls, idx = cnt_split(cid)
        self._array(cls)[idx] = value & ((1 << WIDTH[cls]) - 1)

    def get_bits(self, cid, lsb, width):
        return (self.get(cid) >> lsb) & ((1 << width) - 1)

    def set_bits(self, cid, lsb, width, value):
        mask = ((1 << width) - 1) << lsb
        self.set(cid, (self.get(cid) & ~mask) | ((value << lsb) & mask))

    # phv byte numbering of the crossbar, big-endian inside a container
    def byte(self, n):
        if n < BASE_H:
            return self.b[n]
        if n < BASE_W:
            i, k = divmod(n - BASE_H, 2)
            return (self.h[i] >> (8 * (1 - k))) & 0xFF
        if n < PHV_BYTES:
            i, k = divmod(n - BASE_W, 4)
            return (self.w[i] >> (8 * (3 - k))) & 0xFF
        return 0

    def set_byte(self, n, value):
        value &= 0xFF
        if n < BASE_H:
            self.b[n] = value
        elif n < BASE_W:
            i, k = divmod(n - BASE_H, 2)
            sh = 8 * (1 - k)
            self.h[i] = (self.h[i] & ~(0xFF << sh)) | (value << sh)
        else:
            i, k = divmod(n - BASE_W, 4)
            sh = 8 * (3 - k)
            self.w[i] = (self.w[i] & ~(0xFF << sh)) | (value << sh)

    def flat(self):
        """All 448 PHV bytes in crossbar numbering, followed by the 64 constant zero bytes."""
        return (bytes(self.b) + b"".join(x.to_bytes(2, "big") for x in self.h)
                + b"".join(x.to_bytes(4, "big") for x in self.w) + bytes(64))

    def image(self):
        return b"".join(x.to_bytes(4, "big") for x in self.w)

    def image_byte(self, k):
        return self.byte(BASE_W + k)

    def set_image_byte(self, k, value):
        self.set_byte(BASE_W + k, value)

    def to_int(self):
        value = 0
        for i in range(NUM_W - 1, -1, -1):
            value = (value << 32) | self.w[i]
        for i in range(NUM_H - 1, -1, -1):
            value = (value << 16) | self.h[i]
        for i in range(NUM_B - 1, -1, -1):
            value = (value << 8) | self.b[i]
        return value

    @classmethod
    def from_int(cls, value):
        phv = cls()
        for i in range(NUM_B):
            phv.b[i] = value & 0xFF
            value >>= 8
        for i in range(NUM_H):
            phv.h[i] = value & 0xFFFF
            value >>= 16
        for i in range(NUM_W):
            phv.w[i] = value & 0xFFFFFFFF
            value >>= 32
        return phv
