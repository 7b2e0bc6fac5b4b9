"""Operation slots of one action word, applied with the per-container merge."""

NUM_CNT = 64
WIDTH = {0: 8, 1: 16, 2: 32}
BASE = {0: 0, 1: 8 * NUM_CNT, 2: 8 * NUM_CNT + 16 * NUM_CNT}
PHV_BITS = 8 * NUM_CNT + 16 * NUM_CNT + 32 * NUM_CNT
OPS = 32
OP_BITS = 60

NOP, SET, ADD, SUB, AND, OR, XOR, NOT, SHL, SHR, MIN, MAX = range(12)
SRC_CONTAINER, SRC_DATA, SRC_IMMEDIATE, SRC_HASH0, SRC_HASH1 = range(5)
NONE_CLASS = 3


def cnt(cls, idx):
    return cls << 6 | idx


def read(phv, cid):
    cls, idx = cid >> 6, cid & 63
    if cls == NONE_CLASS:
        return 0
    return (phv >> (BASE[cls] + WIDTH[cls] * idx)) & ((1 << WIDTH[cls]) - 1)


def write(phv, cid, value):
    cls, idx = cid >> 6, cid & 63
    lsb, width = BASE[cls] + WIDTH[cls] * idx, WIDTH[cls]
    mask = ((1 << width) - 1) << lsb
    return (phv & ~mask) | ((value << lsb) & mask)


def op(opcode, dst, lsb=0, width=32, kind=SRC_IMMEDIATE, src=0, shift=0, reserved=0):
    if kind != SRC_IMMEDIATE:
        src = (src & 0xFF) | shift << 8 | (src & ~0x1FFF)
    return (opcode | dst << 4 | lsb << 12 | (width - 1) << 17 | kind << 22 |
            (src & 0xFFFFFFFF) << 25 | reserved << 57)


def pack(slots):
    """slots: {slot number: encoded operation}"""
    word = 0
    for slot, value in slots.items():
        word |= value << (OP_BITS * slot)
    return word


def decode(value):
    return dict(opcode=value & 15, dst=(value >> 4) & 255, lsb=(value >> 12) & 31,
                width=((value >> 17) & 31) + 1, kind=(value >> 22) & 7,
                src=(value >> 25) & 0xFFFFFFFF)


def operand_b(o, phv, data, hash0, hash1):
    shift = (o["src"] >> 8) & 31
    if o["kind"] == SRC_CONTAINER:
        return read(phv, o["src"] & 0xFF) >> shift
    if o["kind"] == SRC_DATA:
        return data >> shift
    if o["kind"] == SRC_IMMEDIATE:
        return o["src"]
    if o["kind"] == SRC_HASH0:
        return hash0 >> shift
    if o["kind"] == SRC_HASH1:
        return hash1 >> shift
    return 0


def result(o, phv, data, hash0, hash1):
    mask = (1 << o["width"]) - 1
    a = (read(phv, o["dst"]) >> o["lsb"]) & mask
    full = operand_b(o, phv, data, hash0, hash1)
    b = full & mask
    n = full & 63
    code = o["opcode"]
    if code == SET:
        r = b
    elif code == ADD:
        r = a + b
    elif code == SUB:
        r = a - b
    elif code == AND:
        r = a & b
    elif code == OR:
        r = a | b
    elif code == XOR:
        r = a ^ b
    elif code == NOT:
        r = ~b
    elif code == SHL:
        r = a << n if n < 32 else 0
    elif code == SHR:
        r = a >> n if n < 32 else 0
    elif code == MIN:
        r = min(a, b)
    else:
        r = max(a, b)
    return r & mask


def inserted(o, phv, value):
    """Input value of the destination with the field replaced, bits past the top dropped."""
    cls = o["dst"] >> 6
    old = read(phv, o["dst"])
    for i in range(o["width"]):
        pos = o["lsb"] + i
        if pos < WIDTH[cls]:
            old = (old & ~(1 << pos)) | (((value >> i) & 1) << pos)
    return old


def apply(word, phv, data, hash0, hash1):
    """Every slot reads the input PHV. A container takes the inserted value of the
    highest slot that names it; lower slots naming it are discarded."""
    winners = {}
    for slot in range(OPS):
        o = decode((word >> (OP_BITS * slot)) & ((1 << OP_BITS) - 1))
        if not SET <= o["opcode"] <= MAX or o["dst"] >> 6 == NONE_CLASS:
            continue
        winners[o["dst"]] = inserted(o, phv, result(o, phv, data, hash0, hash1))
    out = phv
    for dst, value in winners.items():
        out = write(out, dst, value)
    return out
