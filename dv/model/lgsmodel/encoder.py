from dataclasses import dataclass

OP_ARG = 0x01
OP_CFG_WRITE = 0x02
OP_COMMIT = 0x03
OP_EXACT_INSERT = 0x04
OP_EXACT_DELETE = 0x05
OP_TCAM_WRITE = 0x06
OP_REG_READ = 0x07
OP_REG_WRITE = 0x08
OP_COUNTER_READ = 0x09
OP_METER_CFG = 0x0A
OP_EXACT_SEED = 0x0B
OP_METER_READ = 0x0C

OPCODES = {
    OP_ARG: "OpArg", OP_CFG_WRITE: "OpCfgWrite", OP_COMMIT: "OpCommit",
    OP_EXACT_INSERT: "OpExactInsert", OP_EXACT_DELETE: "OpExactDelete",
    OP_TCAM_WRITE: "OpTcamWrite", OP_REG_READ: "OpRegRead", OP_REG_WRITE: "OpRegWrite",
    OP_COUNTER_READ: "OpCounterRead", OP_METER_CFG: "OpMeterCfg",
    OP_EXACT_SEED: "OpExactSeed", OP_METER_READ: "OpMeterRead",
}

ST_OK = 0
ST_DUP = 1
ST_FULL = 2
ST_MISSING = 3
ST_BAD_INDEX = 4
ST_BAD_STAGE = 5
ST_BAD_OPCODE = 6
ST_RESERVED = 7
ST_BUSY = 8
ST_ARG_ERROR = 9
ST_ECC_ERROR = 10
ST_LOCKED = 11
ST_BAD_ARRAY = 12

STATUS_NAMES = {
    ST_OK: "StOk", ST_DUP: "StDup", ST_FULL: "StFull", ST_MISSING: "StMissing",
    ST_BAD_INDEX: "StBadIndex", ST_BAD_STAGE: "StBadStage", ST_BAD_OPCODE: "StBadOpcode",
    ST_RESERVED: "StReserved", ST_BUSY: "StBusy", ST_ARG_ERROR: "StArgError",
    ST_ECC_ERROR: "StEccError", ST_LOCKED: "StLocked", ST_BAD_ARRAY: "StBadArray",
}

CFG_PARSE_ENTRY = 0
CFG_PARSE_POLICY = 1
CFG_PARSE_GLOBAL = 2
CFG_DEPARSE_HDR_ID = 3
CFG_DEPARSE_GLOBAL = 4
CFG_XBAR_SELECT = 5
CFG_HASH_CFG = 6
CFG_STAGE_POLICY = 7
CFG_ACTION_WORD = 8
CFG_SALU_PROGRAM = 9

# target: (per stage, entries, chunks)
CFG_TARGETS = {
    CFG_PARSE_ENTRY: (False, 128, 3),
    CFG_PARSE_POLICY: (False, 256, 1),
    CFG_PARSE_GLOBAL: (False, 1, 1),
    CFG_DEPARSE_HDR_ID: (False, 16, 1),
    CFG_DEPARSE_GLOBAL: (False, 1, 1),
    CFG_XBAR_SELECT: (True, 8, 1),
    CFG_HASH_CFG: (True, 1, 2),
    CFG_STAGE_POLICY: (True, 1, 1),
    CFG_ACTION_WORD: (True, 256, 24),
    CFG_SALU_PROGRAM: (True, 8, 3),
}

ARG_SLOTS = 24
SLOT_BITS = 96
SLOT_MASK = (1 << SLOT_BITS) - 1
COUNTERS = 1024
METERS = 512


@dataclass
class Descriptor:
    opcode: int
    tag: int = 0
    stage: int = 0
    count: int = 0
    index: int = 0
    array: int = 0
    clear: int = 0
    target: int = 0
    imm_lo: int = 0
    imm_hi: int = 0
    reserved0: int = 0
    reserved1: int = 0
    word1: int = None

    def words(self):
        w0 = ((self.opcode & 0xFF) | (self.tag & 0xFF) << 8 | (self.stage & 0xF) << 16
              | (self.count & 0x1F) << 20 | (self.reserved0 & 0x7F) << 25)
        if self.word1 is not None:
            w1 = self.word1 & 0xFFFFFFFF
        else:
            w1 = ((self.index & 0xFFFF) | (self.array & 0xF) << 16 | (self.clear & 1) << 20
                  | (self.target & 0x1F) << 24 | (self.reserved1 & 0xE0E00000))
        return [w0, w1, self.imm_lo & 0xFFFFFFFF, self.imm_hi & 0xFFFFFFFF]

    def value(self):
        w = self.words()
        return w[0] | w[1] << 32 | w[2] << 64 | w[3] << 96


def decode(words):
    w0, w1, w2, w3 = [w & 0xFFFFFFFF for w in words]
    return Descriptor(
        opcode=w0 & 0xFF, tag=(w0 >> 8) & 0xFF, stage=(w0 >> 16) & 0xF, count=(w0 >> 20) & 0x1F,
        reserved0=(w0 >> 25) & 0x7F, index=w1 & 0xFFFF, array=(w1 >> 16) & 0xF,
        clear=(w1 >> 20) & 1, target=(w1 >> 24) & 0x1F, reserved1=w1 & 0xE0E00000,
        imm_lo=w2, imm_hi=w3, word1=w1)


def arg(slot, data, tag=0):
    data &= SLOT_MASK
    return Descriptor(OP_ARG, tag=tag, count=slot, imm_lo=(data >> 32) & 0xFFFFFFFF,
                      imm_hi=data >> 64, word1=data & 0xFFFFFFFF)


def args(data, slots, tag=0):
    return [arg(s, data >> (SLOT_BITS * s), tag) for s in range(slots)]


# firmware calls, each a list of descriptors

def cfg_write(target, index, entry, stage=0, tag=0):
    chunks = CFG_TARGETS[target][2]
    return args(entry, chunks, tag) + [
        Descriptor(OP_CFG_WRITE, tag=tag, stage=stage, count=chunks, index=index, target=target)]


def commit(tag=0):
    return [Descriptor(OP_COMMIT, tag=tag)]


def exact_key(key):
    if isinstance(key, (bytes, bytearray)):
        if len(key) != 16:
            raise ValueError("exact key is 16 bytes")
        return int.from_bytes(key, "little")
    return key & ((1 << 128) - 1)


def exact_insert(stage, key, action, data, tag=0):
    return args(exact_key(key), 2, tag) + [
        Descriptor(OP_EXACT_INSERT, tag=tag, stage=stage, count=2, imm_lo=action & 0xFF, imm_hi=data)]


def exact_delete(stage, key, tag=0):
    return args(exact_key(key), 2, tag) + [Descriptor(OP_EXACT_DELETE, tag=tag, stage=stage, count=2)]


def exact_seed(stage, seed_a, seed_b, tag=0):
    return [Descriptor(OP_EXACT_SEED, tag=tag, stage=stage, imm_lo=seed_a, imm_hi=seed_b)]


def tcam_operand(value, mask, action, data=0, valid=True):
    return ((value & (2**64 - 1)) | (mask & (2**64 - 1)) << 64 | (action & 0xFF) << 128
            | (data & 0xFFFFFFFF) << 136 | int(bool(valid)) << 168)


def tcam_write(stage, index, value, mask, action, data=0, valid=True, tag=0):
    return args(tcam_operand(value, mask, action, data, valid), 2, tag) + [
        Descriptor(OP_TCAM_WRITE, tag=tag, stage=stage, count=2, index=index)]


def reg_read(stage, array, index, tag=0):
    return [Descriptor(OP_REG_READ, tag=tag, stage=stage, array=array, index=index)]


def reg_write(stage, array, index, value, tag=0):
    return [Descriptor(OP_REG_WRITE, tag=tag, stage=stage, array=array, index=index,
                       imm_lo=value & 0xFFFFFFFF, imm_hi=(value >> 32) & 0xFFFFFFFF)]


def meter_operand(cir, cbs, pir, pbs, color_aware=False):
    return ((cir & 0xFFFFFFFF) | (cbs & 0xFFFFFFFF) << 32 | (pir & 0xFFFFFFFF) << 64
            | (pbs & 0xFFFFFFFF) << 96 | int(bool(color_aware)) << 128)


def meter_cfg(stage, index, cir, cbs, pir, pbs, color_aware=False, tag=0):
    return args(meter_operand(cir, cbs, pir, pbs, color_aware), 2, tag) + [
        Descriptor(OP_METER_CFG, tag=tag, stage=stage, count=2, index=index)]


def meter_read(stage, index, tag=0):
    return [Descriptor(OP_METER_READ, tag=tag, stage=stage, index=index)]


def counter_read(stage, index, clear=False, tag=0):
    return [Descriptor(OP_COUNTER_READ, tag=tag, stage=stage, index=index, clear=int(bool(clear)))]


# responses

@dataclass
class Response:
    status: int
    moves: int = 0
    opcode: int = 0
    tag: int = 0
    data: int = 0

    def status_word(self):
        return ((self.status & 0xF) | (self.moves & 0xF) << 4 | (self.opcode & 0xFF) << 8
                | (self.tag & 0xFF) << 16 | 1 << 31)

    def data_words(self):
        return [(self.data >> (32 * k)) & 0xFFFFFFFF for k in range(4)]

    @property
    def name(self):
        return STATUS_NAMES.get(self.status, str(self.status))


def decode_response(status_word, data_words=(0, 0, 0, 0)):
    if not status_word >> 31 & 1:
        raise ValueError("response not valid")
    data = 0
    for k, w in enumerate(data_words):
        data |= (w & 0xFFFFFFFF) << (32 * k)
    return Response(status=status_word & 0xF, moves=(status_word >> 4) & 0xF,
                    opcode=(status_word >> 8) & 0xFF, tag=(status_word >> 16) & 0xFF, data=data)
