"""Reference model of one match-action stage, from the stage format manual."""

import zlib

M32 = 0xFFFFFFFF

NUM_B = NUM_H = NUM_W = 64
PHV_BITS = 8 * NUM_B + 16 * NUM_H + 32 * NUM_W
B_LSB, H_LSB, W_LSB = 0, 8 * NUM_B, 8 * NUM_B + 16 * NUM_H
CLASS_WIDTH = {0: 8, 1: 16, 2: 32}
CLASS_LSB = {0: B_LSB, 1: H_LSB, 2: W_LSB}
NONE_CNT = 0xC0

KEY_BYTES = 64
OP_BITS = 60
OPS = 32
WORD_BITS = 2304
HDR_SET_LSB = 1920
HDR_CLEAR_LSB = 1984
SALU_LSB = (2048, 2096)
CNTMTR_LSB = 2144

(ALU_NOP, ALU_SET, ALU_ADD, ALU_SUB, ALU_AND, ALU_OR, ALU_XOR, ALU_NOT, ALU_SHL, ALU_SHR,
 ALU_MIN, ALU_MAX) = range(12)
SRC_CONTAINER, SRC_ACTION_DATA, SRC_IMMEDIATE, SRC_HASH0, SRC_HASH1 = range(5)
IDX_HASH0, IDX_HASH1, IDX_CONTAINER, IDX_ACTION_DATA = range(4)
ECC_EXACT, ECC_ACTION, ECC_SALU0, ECC_SALU1, ECC_COUNTER, ECC_METER = range(6)


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def cnt(cls, idx):
    return (cls << 6) | idx


# containers

def cnt_location(cid):
    cls, idx = cid >> 6, cid & 63
    if cls == 3:
        return None
    width = CLASS_WIDTH[cls]
    return CLASS_LSB[cls] + width * idx, width


def cnt_read(phv, cid):
    loc = cnt_location(cid)
    return 0 if loc is None else field(phv, *loc)


def cnt_write_bits(phv, cid, lsb, width, value):
    loc = cnt_location(cid)
    if loc is None:
        return phv
    base, cw = loc
    for i in range(width):
        if lsb + i < cw:
            bit = base + lsb + i
            phv = (phv & ~(1 << bit)) | (((value >> i) & 1) << bit)
    return phv


def cnt_write(phv, cid, value):
    loc = cnt_location(cid)
    if loc is None:
        return phv
    return cnt_write_bits(phv, cid, 0, loc[1], value)


def phv_byte(phv, n):
    if n < 64:
        return field(phv, B_LSB + 8 * n, 8)
    if n < 192:
        h = field(phv, H_LSB + 16 * ((n - 64) // 2), 16)
        return h >> 8 if (n - 64) % 2 == 0 else h & 0xFF
    if n < 448:
        w = field(phv, W_LSB + 32 * ((n - 192) // 4), 32)
        return (w >> (24 - 8 * ((n - 192) % 4))) & 0xFF
    return 0


# key and hashes

def select_key(phv, select):
    return [phv_byte(phv, n) for n in select]


def hashes(key, mask, seed0, seed1):
    masked = [b if (mask >> i) & 1 else 0 for i, b in enumerate(key)]
    return zlib.crc32(bytes(masked), seed0), zlib.crc32(bytes(masked[::-1]), seed1)


def exact_pair(key, seed_a, seed_b):
    exact = bytes(key[:16])
    return zlib.crc32(exact, seed_a), zlib.crc32(exact[::-1], seed_b)


def exact_slots(key, seed_a, seed_b, depth):
    """Slot index of the key in exact ways 0 to 3."""
    crc_a, crc_b = exact_pair(key, seed_a, seed_b)
    fields = [crc_a, crc_a >> 12, crc_b, crc_b >> 12]
    return [f & 0xFFF & (depth - 1) for f in fields]


def ecc_source(unit, index):
    """Source number of an event within its stage, in the order of the stage manual."""
    if unit == ECC_EXACT:
        return 0
    if unit == ECC_ACTION:
        return 8 + (index >> 8)
    return {ECC_SALU0: 11, ECC_SALU1: 12, ECC_COUNTER: 13, ECC_METER: 14}[unit]


def exact_key(key):
    return int.from_bytes(bytes(key[:16]), "little")


def tcam_key(key):
    return int.from_bytes(bytes(key[16:24]), "big")


def xbar_entries(select):
    """CfgXbarSelect entries (index, data) for 64 PHV byte numbers."""
    out = []
    for j in range(8):
        data = 0
        for i in range(8):
            data |= select[8 * j + i] << (9 * i)
        out.append((j, data))
    return out


def hash_cfg(seed0, seed1, mask):
    return seed0 | seed1 << 32 | mask << 64


# tcam and resolution

def tcam_entry(value, mask, action, data, valid=1):
    return value | mask << 64 | action << 128 | data << 136 | valid << 168


def tcam_lookup(entries, key64):
    for index in sorted(entries):
        e = entries[index]
        if field(e, 168, 1) and (key64 & field(e, 64, 64)) == (field(e, 0, 64) & field(e, 64, 64)):
            return field(e, 128, 8), field(e, 136, 32)
    return None


def policy(default_action=0, default_data=0, error_action=0, error_data=0, tcam_first=0,
           exact_off=0, tcam_off=0):
    return (default_data | default_action << 32 | error_data << 40 | error_action << 72 |
            tcam_first << 80 | exact_off << 81 | tcam_off << 82)


def resolve(pol, exact_hit, exact_dbe, tcam_hit):
    """exact_hit and tcam_hit are (action, data) or None."""
    if field(pol, 81, 1):
        exact_hit, exact_dbe = None, False
    if field(pol, 82, 1):
        tcam_hit = None
    if exact_hit and tcam_hit:
        return tcam_hit if field(pol, 80, 1) else exact_hit
    if exact_hit:
        return exact_hit
    if tcam_hit:
        return tcam_hit
    if exact_dbe:
        return field(pol, 72, 8), field(pol, 40, 32)
    return field(pol, 32, 8), field(pol, 0, 32)


# action word

def op(opcode, dst, lsb=0, width=32, src_kind=SRC_IMMEDIATE, src=0, shift=0):
    if src_kind != SRC_IMMEDIATE:
        src = (src & 0xFF) | (shift << 8)
    return (opcode | dst << 4 | lsb << 12 | (width - 1) << 17 | src_kind << 22 |
            (src & M32) << 25)


def index_sel(kind, cid=0, shift=0):
    return kind | cid << 2 | shift << 10


def salu_ctl(prog, index, opnd0=NONE_CNT, opnd1=NONE_CNT, out_dst=None):
    out_en = out_dst is not None
    return (1 | prog << 1 | index << 3 | opnd0 << 18 | opnd1 << 26 | int(out_en) << 34 |
            (out_dst if out_en else 0) << 35)


def cntmtr_ctl(cnt_index=None, mtr_index=None, color_src=NONE_CNT, color_dst=None):
    word = 0
    if cnt_index is not None:
        word |= 1 | cnt_index << 1
    if mtr_index is not None:
        word |= 1 << 16 | mtr_index << 17
    word |= color_src << 32
    if color_dst is not None:
        word |= 1 << 40 | color_dst << 41
    return word


def action_word(ops=(), hdr_set=0, hdr_clear=0, salu=(0, 0), cntmtr=0):
    word = 0
    for slot, value in ops:
        word |= value << (OP_BITS * slot)
    word |= hdr_set << HDR_SET_LSB | hdr_clear << HDR_CLEAR_LSB
    word |= salu[0] << SALU_LSB[0] | salu[1] << SALU_LSB[1] | cntmtr << CNTMTR_LSB
    return word


def alu(opcode, a, b, full_b, width):
    m = (1 << width) - 1
    n = full_b & 63
    if opcode == ALU_SET:
        r = b
    elif opcode == ALU_ADD:
        r = a + b
    elif opcode == ALU_SUB:
        r = a - b
    elif opcode == ALU_AND:
        r = a & b
    elif opcode == ALU_OR:
        r = a | b
    elif opcode == ALU_XOR:
        r = a ^ b
    elif opcode == ALU_NOT:
        r = ~b
    elif opcode == ALU_SHL:
        r = 0 if n >= 32 else a << n
    elif opcode == ALU_SHR:
        r = a >> n
    elif opcode == ALU_MIN:
        r = min(a, b)
    elif opcode == ALU_MAX:
        r = max(a, b)
    else:
        return None
    return r & m


def apply_ops(ops_bits, phv_in, data, hash0, hash1):
    """Apply the 32 operation slots of an action word to a PHV given as an integer.

    The merge is per container: the highest slot that names a container inserts its field
    into the container's input value, and lower slots naming it are discarded.
    """
    out = phv_in
    for slot in range(OPS):
        o = field(ops_bits, OP_BITS * slot, OP_BITS)
        opcode = field(o, 0, 4)
        dst = field(o, 4, 8)
        lsb = field(o, 12, 5)
        width = field(o, 17, 5) + 1
        kind = field(o, 22, 3)
        src = field(o, 25, 32)
        shift = field(src, 8, 5)
        if kind == SRC_CONTAINER:
            full_b = cnt_read(phv_in, src & 0xFF) >> shift
        elif kind == SRC_ACTION_DATA:
            full_b = data >> shift
        elif kind == SRC_IMMEDIATE:
            full_b = src
        elif kind == SRC_HASH0:
            full_b = hash0 >> shift
        elif kind == SRC_HASH1:
            full_b = hash1 >> shift
        else:
            full_b = 0
        m = (1 << width) - 1
        a = (cnt_read(phv_in, dst) >> lsb) & m
        r = alu(opcode, a, full_b & m, full_b, width)
        if r is not None:
            inserted = cnt_read(cnt_write_bits(phv_in, dst, lsb, width, r), dst)
            out = cnt_write(out, dst, inserted)
    return out


def index_value(sel, phv, data, hash0, hash1, depth):
    kind, cid, shift = field(sel, 0, 2), field(sel, 2, 8), field(sel, 10, 5)
    source = [hash0, hash1, cnt_read(phv, cid), data][kind]
    return (source >> shift) & (depth - 1)


def apply_header_masks(hdr_valid, word):
    return (hdr_valid & ~field(word, HDR_CLEAR_LSB, 64)) | field(word, HDR_SET_LSB, 64)
