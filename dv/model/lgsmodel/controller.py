from . import encoder as enc
from .encoder import (ARG_SLOTS, CFG_TARGETS, COUNTERS, METERS, SLOT_BITS, SLOT_MASK,
                      ST_ARG_ERROR, ST_BAD_ARRAY, ST_BAD_INDEX, ST_BAD_OPCODE, ST_BAD_STAGE,
                      ST_BUSY, ST_OK, ST_RESERVED, Response)

W1_INDEX = 0xFFFF
W1_ARRAY = 0xF << 16
W1_CLEAR = 1 << 20
W1_TARGET = 0x1F << 24
ALL = 0xFFFFFFFF

# per opcode: (word0 stage used, word1 fields used, imm_lo used, imm_hi used, arg count)
FIELDS = {
    enc.OP_CFG_WRITE: (True, W1_INDEX | W1_TARGET, 0, 0, None),
    enc.OP_COMMIT: (False, 0, 0, 0, 0),
    enc.OP_EXACT_INSERT: (True, 0, 0xFF, ALL, 2),
    enc.OP_EXACT_DELETE: (True, 0, 0, 0, 2),
    enc.OP_EXACT_SEED: (True, 0, ALL, ALL, 0),
    enc.OP_TCAM_WRITE: (True, W1_INDEX, 0, 0, 2),
    enc.OP_REG_READ: (True, W1_INDEX | W1_ARRAY, 0, 0, 0),
    enc.OP_REG_WRITE: (True, W1_INDEX | W1_ARRAY, ALL, ALL, 0),
    enc.OP_COUNTER_READ: (True, W1_INDEX | W1_CLEAR, 0, 0, 0),
    enc.OP_METER_CFG: (True, W1_INDEX, 0, 0, 2),
    enc.OP_METER_READ: (True, W1_INDEX, 0, 0, 0),
}

CTRL_SLOT_OPS = {enc.OP_TCAM_WRITE, enc.OP_REG_READ, enc.OP_REG_WRITE, enc.OP_COUNTER_READ,
                 enc.OP_METER_CFG, enc.OP_METER_READ}


class Controller:
    """Command engine: argument buffer, descriptor checks and dispatch to a backend."""

    def __init__(self, backend):
        self.backend = backend
        self.reset()

    def reset(self):
        self.slots = [None] * ARG_SLOTS
        self.poisoned = False

    def _arg(self, d, words):
        if d.stage or d.reserved0:
            status = ST_RESERVED
        elif d.count >= ARG_SLOTS:
            status = ST_BAD_INDEX
        else:
            self.slots[d.count] = words[1] | words[2] << 32 | words[3] << 64
            return Response(ST_OK, opcode=d.opcode, tag=d.tag)
        self.poisoned = True
        return Response(status, opcode=d.opcode, tag=d.tag)

    def _index_limit(self, d):
        b = self.backend
        return {
            enc.OP_TCAM_WRITE: b.tcam_entries,
            enc.OP_REG_READ: b.salu_depth,
            enc.OP_REG_WRITE: b.salu_depth,
            enc.OP_COUNTER_READ: COUNTERS,
            enc.OP_METER_CFG: METERS,
            enc.OP_METER_READ: METERS,
        }.get(d.opcode)

    def _check(self, d, words):
        if d.opcode not in FIELDS:
            return ST_BAD_OPCODE, None
        per_stage, w1_used, lo_used, hi_used, count = FIELDS[d.opcode]
        target = None
        if d.opcode == enc.OP_CFG_WRITE:
            target = CFG_TARGETS.get(d.target)
            per_stage = target[0] if target else True
            count = target[2] if target else None

        if (d.reserved0 or (words[1] & ~w1_used & ALL) or (words[2] & ~lo_used & ALL)
                or (words[3] & ~hi_used & ALL) or (d.stage and not per_stage)):
            return ST_RESERVED, None
        if per_stage and d.stage >= self.backend.num_stages:
            return ST_BAD_STAGE, None
        if d.opcode in (enc.OP_REG_READ, enc.OP_REG_WRITE) and d.array > 1:
            return ST_BAD_ARRAY, None
        if d.opcode == enc.OP_CFG_WRITE and target is None:
            return ST_BAD_ARRAY, None

        limit = target[1] if target else self._index_limit(d)
        if limit is not None and d.index >= limit:
            return ST_BAD_INDEX, None
        if self.poisoned or d.count != count:
            return ST_ARG_ERROR, None
        if any(self.slots[s] is None for s in range(d.count)):
            return ST_ARG_ERROR, None
        if any(self.slots[s] is not None for s in range(d.count, ARG_SLOTS)):
            return ST_ARG_ERROR, None
        if d.opcode == enc.OP_COMMIT and self.backend.commit_in_progress():
            return ST_BUSY, None

        data = 0
        for s in range(d.count):
            data |= (self.slots[s] & SLOT_MASK) << (SLOT_BITS * s)
        return ST_OK, data

    def execute(self, descriptor):
        """Run one descriptor (Descriptor or four words) and return the expected Response."""
        if hasattr(descriptor, "words"):
            words = descriptor.words()
        else:
            words = [w & ALL for w in descriptor]
        d = enc.decode(words)
        if d.opcode == enc.OP_ARG:
            return self._arg(d, words)

        status, data = self._check(d, words)
        self.reset()
        if status != ST_OK:
            return Response(status, opcode=d.opcode, tag=d.tag)

        b = self.backend
        moves = 0
        result = 0
        if d.opcode == enc.OP_CFG_WRITE:
            b.cfg_write(d.target, d.stage, d.index, data)
        elif d.opcode == enc.OP_COMMIT:
            result = b.commit()
        elif d.opcode == enc.OP_EXACT_INSERT:
            status, moves = b.exact_insert(d.stage, data & ((1 << 128) - 1), d.imm_lo & 0xFF, d.imm_hi)
        elif d.opcode == enc.OP_EXACT_DELETE:
            status = b.exact_delete(d.stage, data & ((1 << 128) - 1))
        elif d.opcode == enc.OP_EXACT_SEED:
            status = b.exact_seed(d.stage, d.imm_lo, d.imm_hi)
        else:
            operand = data
            if d.opcode == enc.OP_REG_WRITE:
                operand = d.imm_lo | d.imm_hi << 32
            status, result = b.ctrl_slot(d.opcode, d.stage, d.array, d.index, d.clear, operand)

        if status != ST_OK:
            moves, result = 0, 0
        return Response(status, moves=moves, opcode=d.opcode, tag=d.tag, data=result)

    def run(self, descriptors):
        return [self.execute(d) for d in descriptors]
