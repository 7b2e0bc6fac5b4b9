from operator import itemgetter

from . import ecc
from . import phv as P
from .crc import hash_pair
from .encoder import ST_BAD_OPCODE, ST_ECC_ERROR, ST_OK
from .exact import ExactTable
from .fields import Layout, get

CTRL_REG_READ = 1
CTRL_REG_WRITE = 2
CTRL_CNT_READ = 3
CTRL_METER_CFG = 4
CTRL_TCAM_WRITE = 5
CTRL_METER_READ = 6

COUNTERS = 1024
METERS = 512
ACTION_WORDS = 256

# cycles from slot_i to slot_o and to the action RAM read
STAGE_CYCLES = 16
ACTION_READ = 7
# A scrub write-back reaches the action RAM in t+9, so reads in t+8 and t+9 still see the
# stored error and report it again.
SCRUB_CORRECTED = 3

OP_BITS = 60
OPS = 32

XBAR_BYTE_BITS = 9

HASH_CFG = Layout(("seed0", 0, 32), ("seed1", 32, 32), ("mask", 64, 64))
POLICY = Layout(("default_data", 0, 32), ("default_action", 32, 8), ("error_data", 40, 32),
                ("error_action", 72, 8), ("tcam_first", 80, 1), ("exact_off", 81, 1),
                ("tcam_off", 82, 1))
TCAM = Layout(("value", 0, 64), ("mask", 64, 64), ("action", 128, 8), ("data", 136, 32),
              ("valid", 168, 1))
OP = Layout(("opcode", 0, 4), ("dst", 4, 8), ("lsb", 12, 5), ("width_m1", 17, 5),
            ("src_kind", 22, 3), ("src", 25, 32))
INDEX_SEL = Layout(("kind", 0, 2), ("cnt", 2, 8), ("shift", 10, 5))
SALU_CTL = Layout(("enable", 0, 1), ("program", 1, 2), ("index", 3, 15), ("opnd0", 18, 8),
                  ("opnd1", 26, 8), ("out_en", 34, 1), ("out_dst", 35, 8))
CNTMTR_CTL = Layout(("cnt_en", 0, 1), ("cnt_index", 1, 15), ("mtr_en", 16, 1),
                    ("mtr_index", 17, 15), ("color_src", 32, 8), ("color_en", 40, 1),
                    ("color_dst", 41, 8))
SALU_PROGRAM = Layout(("cconst0", 0, 32), ("cconst1", 32, 32), ("k0", 64, 32), ("k1", 96, 32),
                      ("func0", 128, 3), ("asel0", 131, 3), ("bsel0", 134, 3), ("func1", 137, 3),
                      ("asel1", 140, 3), ("bsel1", 143, 3), ("upd0", 146, 13), ("upd1", 159, 13),
                      ("upd2", 172, 13), ("upd3", 185, 13))
SALU_UPDATE = Layout(("lo_op", 0, 3), ("lo_src", 3, 2), ("hi_op", 5, 3), ("hi_src", 8, 2),
                     ("out", 10, 3))

HDR_SET_LSB = 1920
HDR_CLEAR_LSB = 1984
SALU_LSB = (2048, 2096)
CNTMTR_LSB = 2144

ALU_NOP, ALU_SET, ALU_ADD, ALU_SUB, ALU_AND, ALU_OR, ALU_XOR, ALU_NOT = range(8)
ALU_SHL, ALU_SHR, ALU_MIN, ALU_MAX = range(8, 12)
SRC_CONTAINER, SRC_ACTION_DATA, SRC_IMMEDIATE, SRC_HASH0, SRC_HASH1 = range(5)
IDX_HASH0, IDX_HASH1, IDX_CONTAINER, IDX_ACTION_DATA = range(4)

GREEN, YELLOW, RED = 0, 1, 2
M32 = 0xFFFFFFFF
NONE_CNT = 0xC0


def action_word(ops=(), hdr_set=0, hdr_clear=0, salu0=0, salu1=0, cntmtr=0):
    """Pack an action word; ops are packed 60-bit operations by slot, or (slot, op) pairs."""
    word = 0
    for s, op in (enumerate(ops) if not ops or isinstance(ops[0], int) else ops):
        word |= op << (OP_BITS * s)
    word |= hdr_set << HDR_SET_LSB | hdr_clear << HDR_CLEAR_LSB
    word |= salu0 << SALU_LSB[0] | salu1 << SALU_LSB[1] | cntmtr << CNTMTR_LSB
    return word


def op(opcode, dst, lsb=0, width=None, src_kind=SRC_IMMEDIATE, src=0, shift=0):
    if width is None:
        width = P.WIDTH.get(P.cnt_split(dst)[0], 32)
    if src_kind in (SRC_CONTAINER, SRC_ACTION_DATA, SRC_HASH0, SRC_HASH1):
        src = (src & 0xFF) | (shift << 8)
    return OP.pack(opcode=opcode, dst=dst, lsb=lsb, width_m1=width - 1, src_kind=src_kind, src=src)


def index_sel(kind, cnt=0, shift=0):
    return INDEX_SEL.pack(kind=kind, cnt=cnt, shift=shift)


def salu_ctl(program, index, opnd0=NONE_CNT, opnd1=NONE_CNT, out_dst=None):
    return SALU_CTL.pack(enable=1, program=program, index=index, opnd0=opnd0, opnd1=opnd1,
                         out_en=int(out_dst is not None),
                         out_dst=NONE_CNT if out_dst is None else out_dst)


def cntmtr_ctl(cnt_index=None, mtr_index=None, color_src=NONE_CNT, color_dst=None):
    return CNTMTR_CTL.pack(cnt_en=int(cnt_index is not None), cnt_index=cnt_index or 0,
                           mtr_en=int(mtr_index is not None), mtr_index=mtr_index or 0,
                           color_src=color_src, color_en=int(color_dst is not None),
                           color_dst=NONE_CNT if color_dst is None else color_dst)


def salu_update(lo_op=0, lo_src=0, hi_op=0, hi_src=0, out=0):
    return SALU_UPDATE.pack(lo_op=lo_op, lo_src=lo_src, hi_op=hi_op, hi_src=hi_src, out=out)


def salu_program(updates=(0, 0, 0, 0), **fields):
    values = {"upd%d" % u: v for u, v in enumerate(updates)}
    values.update(fields)
    return SALU_PROGRAM.pack(**values)


class ActionWord:
    def __init__(self, word):
        self.ops = [OP.unpack(get(word, OP_BITS * s, OP_BITS)) for s in range(OPS)]
        self.hdr_set = get(word, HDR_SET_LSB, 64)
        self.hdr_clear = get(word, HDR_CLEAR_LSB, 64)
        self.salu = [SALU_CTL.unpack(get(word, lsb, 48)) for lsb in SALU_LSB]
        for ctl in self.salu:
            ctl["index"] = INDEX_SEL.unpack(ctl["index"])
        self.cntmtr = CNTMTR_CTL.unpack(get(word, CNTMTR_LSB, 64))
        self.cntmtr["cnt_index"] = INDEX_SEL.unpack(self.cntmtr["cnt_index"])
        self.cntmtr["mtr_index"] = INDEX_SEL.unpack(self.cntmtr["mtr_index"])


class StageConfig:
    """One bank of a stage: key selection, hashes, policy, action words, salu programs."""

    def __init__(self, entries):
        select = []
        for j in range(8):
            e = entries.get(("xbar", j), 0)
            select += [get(e, XBAR_BYTE_BITS * i, XBAR_BYTE_BITS) for i in range(8)]
        self.select = select
        self.picker = itemgetter(*select)
        self.hash = HASH_CFG.unpack(entries.get(("hash", 0), 0))
        self.policy = POLICY.unpack(entries.get(("policy", 0), 0))
        self._words = {i: entries.get(("action", i), 0) for i in range(ACTION_WORDS)}
        self._decoded = {}
        self.programs = [SALU_PROGRAM.unpack(entries.get(("salu", i), 0)) for i in range(8)]
        for p in self.programs:
            for u in range(4):
                p["upd%d" % u] = SALU_UPDATE.unpack(p["upd%d" % u])

    def word(self, index):
        if index not in self._decoded:
            self._decoded[index] = ActionWord(self._words.get(index, 0))
        return self._decoded[index]


def _read(phv, cid):
    cls, _ = P.cnt_split(cid)
    return 0 if cls == 3 else phv.get(cid)


def _write_field(phv, cid, lsb, width, value):
    cls, _ = P.cnt_split(cid)
    if cls == 3:
        return
    top = min(lsb + width, P.WIDTH[cls])
    if top > lsb:
        phv.set_bits(cid, lsb, top - lsb, value)


def _write_whole(phv, cid, value):
    if P.cnt_split(cid)[0] != 3:
        phv.set(cid, value)


def alu(opcode, a, b, bf, width):
    m = (1 << width) - 1
    n = bf & 63
    r = {
        ALU_SET: lambda: b,
        ALU_ADD: lambda: a + b,
        ALU_SUB: lambda: a - b,
        ALU_AND: lambda: a & b,
        ALU_OR: lambda: a | b,
        ALU_XOR: lambda: a ^ b,
        ALU_NOT: lambda: ~b,
        ALU_SHL: lambda: 0 if n >= 32 else a << n,
        ALU_SHR: lambda: a >> n,
        ALU_MIN: lambda: min(a, b),
        ALU_MAX: lambda: max(a, b),
    }.get(opcode)
    return None if r is None else r() & m


def apply_ops(word, phv_in, data, hash0, hash1):
    """Operations of one word; the highest slot that writes a container decides its value."""
    winners = {}
    for o in word.ops:
        if o["opcode"] == ALU_NOP or o["opcode"] > ALU_MAX or P.cnt_split(o["dst"])[0] == 3:
            continue
        winners[o["dst"]] = o

    out = phv_in.copy()
    for dst, o in winners.items():
        w = o["width_m1"] + 1
        m = (1 << w) - 1
        src = o["src"]
        shift = (src >> 8) & 31
        kind = o["src_kind"]
        if kind == SRC_CONTAINER:
            bf = _read(phv_in, src & 0xFF) >> shift
        elif kind == SRC_ACTION_DATA:
            bf = data >> shift
        elif kind == SRC_IMMEDIATE:
            bf = src & M32
        elif kind == SRC_HASH0:
            bf = hash0 >> shift
        elif kind == SRC_HASH1:
            bf = hash1 >> shift
        else:
            bf = 0
        bf &= M32
        a = (_read(phv_in, dst) >> o["lsb"]) & m
        r = alu(o["opcode"], a, bf & m, bf, w)
        _write_field(out, dst, o["lsb"], w, r)
    return out


def _signed(x):
    return x - (1 << 32) if x & 0x80000000 else x


def salu_execute(program, old, opnd):
    lo, hi = old & M32, old >> 32
    p = program

    def operand(sel, const):
        return [lo, hi, opnd[0], opnd[1]][sel] if sel < 4 else const

    def compare(func, a, b):
        return [0, 1, int(a == b), int(a != b), int(a < b), int(a >= b),
                int(_signed(a) < _signed(b)), int(_signed(a) >= _signed(b))][func]

    c0 = compare(p["func0"], operand(p["asel0"], p["cconst0"]), operand(p["bsel0"], p["cconst0"]))
    c1 = compare(p["func1"], operand(p["asel1"], p["cconst1"]), operand(p["bsel1"], p["cconst1"]))
    u = p["upd%d" % (2 * c1 + c0)]
    sources = [opnd[0], opnd[1], p["k0"], p["k1"]]

    def half(opcode, old_half, s):
        return [old_half, s, old_half + s, old_half - s, min(old_half, s), max(old_half, s),
                old_half | s, old_half & s][opcode] & M32

    new_lo = half(u["lo_op"], lo, sources[u["lo_src"]])
    new_hi = half(u["hi_op"], hi, sources[u["hi_src"]])
    out = [lo, hi, new_lo, new_hi, p["k0"], p["k1"], 2 * c1 + c0, 0][u["out"]]
    return (new_hi << 32) | new_lo, out


class Meter:
    def __init__(self):
        self.cir = self.cbs = self.pir = self.pbs = 0
        self.aware = 0
        self.tc = self.tp = 0
        self.last = 0

    def configure(self, operand, time):
        self.cir = operand & M32
        self.cbs = (operand >> 32) & M32
        self.pir = (operand >> 64) & M32
        self.pbs = (operand >> 96) & M32
        self.aware = (operand >> 128) & 1
        self.tc = self.cbs << 16
        self.tp = self.pbs << 16
        self.last = time & M32

    def update(self, time, nbytes, color_in=GREEN, blind=False):
        e = (time - self.last) % 2**32
        self.tc = min(self.tc + e * self.cir, self.cbs << 16)
        self.tp = min(self.tp + e * self.pir, self.pbs << 16)
        self.last = time & M32
        b = nbytes << 16
        aware = self.aware and not blind
        if (aware and color_in >= 2) or self.tp < b:
            return RED
        if (aware and color_in == 1) or self.tc < b:
            self.tp -= b
            return YELLOW
        self.tp -= b
        self.tc -= b
        return GREEN

    def read(self, time):
        self.update(time, 0, blind=True)
        return (self.tc >> 16) | (self.tp >> 16) << 32


class Stage:
    def __init__(self, number, exact_depth, tcam_entries, salu_depth):
        self.number = number
        self.salu_depth = salu_depth
        self.tcam_entries = tcam_entries
        self.exact = ExactTable(exact_depth)
        self.tcam = [TCAM.unpack(0) for _ in range(tcam_entries)]
        self.tcam_valid = []
        self.regs = [dict(), dict()]
        self.counters = {}
        self.meters = {}
        self.dbe = {"salu0": set(), "salu1": set(), "counter": set(), "meter": set()}
        self.faults = ecc.Faults()
        self.trace = None

    # lookups

    def key(self, cfg, phv):
        return bytes(cfg.picker(phv.flat()))

    def tcam_lookup(self, key64):
        for i, e in self.tcam_valid:
            if (key64 & e["mask"]) == (e["value"] & e["mask"]):
                return i, e
        return None, None

    def resolve(self, cfg, key):
        pol = cfg.policy
        exact_key = int.from_bytes(key[:16], "little")
        hit = None if pol["exact_off"] else self.exact.lookup(exact_key)
        t_index, t_entry = (None, None) if pol["tcam_off"] else self.tcam_lookup(
            int.from_bytes(key[16:24], "big"))
        if hit and t_entry and pol["tcam_first"]:
            return t_entry["action"], t_entry["data"], "tcam", t_index
        if hit:
            return hit[0], hit[1], "exact", None
        if t_entry:
            return t_entry["action"], t_entry["data"], "tcam", t_index
        return pol["default_action"], pol["default_data"], "default", None

    def _index(self, sel, phv, data, hash0, hash1, depth):
        source = [hash0, hash1, _read(phv, sel["cnt"]), data][sel["kind"]]
        return (source >> sel["shift"]) & (depth - 1)

    # packet

    def process(self, cfg, phv, meta):
        key = self.key(cfg, phv)
        hash0, hash1 = hash_pair(key, cfg.hash["mask"], cfg.hash["seed0"], cfg.hash["seed1"])
        action, data, source, tcam_index = self.resolve(cfg, key)
        self._exact_lookup_event(key[:16])
        copy = 1 + (meta.epoch & 1)
        read = self.action_read(meta.ts_pipe + 1) if meta.ts_pipe is not None else None
        if self.faults.read(self.number, ecc.ACTION, ecc.action_index(copy, action), cycle=read) == ecc.DBE:
            word = cfg.word(cfg.policy["error_action"])
        else:
            word = cfg.word(action)
        out = apply_ops(word, phv, data, hash0, hash1)
        meta.hdr_valid = (meta.hdr_valid & ~word.hdr_clear | word.hdr_set) & (2**64 - 1)

        results = []
        for a, ctl in enumerate(word.salu):
            if not ctl["enable"]:
                continue
            index = self._index(ctl["index"], phv, data, hash0, hash1, self.salu_depth)
            opnd = [data if P.cnt_split(c)[0] == 3 else phv.get(c) for c in (ctl["opnd0"], ctl["opnd1"])]
            program = cfg.programs[4 * a + ctl["program"]]
            self.faults.read(self.number, "salu%d" % a, index, correct=True)
            if index in self.dbe["salu%d" % a]:
                value = 0
            else:
                new, value = salu_execute(program, self.regs[a].get(index, 0), opnd)
                self.regs[a][index] = new
            if ctl["out_en"]:
                results.append((ctl["out_dst"], value))

        cm = word.cntmtr
        if cm["cnt_en"]:
            index = self._index(cm["cnt_index"], phv, data, hash0, hash1, COUNTERS)
            self.faults.read(self.number, ecc.COUNTER, index, correct=True)
            if index not in self.dbe["counter"]:
                packets, nbytes = self.counters.get(index, (0, 0))
                self.counters[index] = ((packets + 1) % 2**64, (nbytes + meta.frame_len) % 2**64)
        if cm["mtr_en"]:
            index = self._index(cm["mtr_index"], phv, data, hash0, hash1, METERS)
            color_in = GREEN if P.cnt_split(cm["color_src"])[0] == 3 else phv.get(cm["color_src"]) & 3
            self.faults.read(self.number, ecc.METER, index, correct=True)
            if index in self.dbe["meter"]:
                color = RED
            else:
                color = self.meters.setdefault(index, Meter()).update(meta.ts_pipe, meta.frame_len, color_in)
            if cm["color_en"]:
                results.append((cm["color_dst"], color))

        for cid, value in results:
            _write_whole(out, cid, value)
        if self.trace is not None:
            self.trace.append(dict(stage=self.number, action=action, data=data, source=source,
                                   tcam_index=tcam_index, hash0=hash0, hash1=hash1, key=key))
        return out

    # control slots

    def control(self, op_code, array, index, clear, operand, time):
        if op_code == CTRL_TCAM_WRITE:
            self.tcam[index % self.tcam_entries] = TCAM.unpack(operand & ((1 << 169) - 1))
            self.tcam_valid = [(i, e) for i, e in enumerate(self.tcam) if e["valid"]]
            return ST_OK, 0
        if op_code in (CTRL_REG_READ, CTRL_REG_WRITE):
            regs, bad = self.regs[array], self.dbe["salu%d" % array]
            index %= self.salu_depth
            self.faults.read(self.number, "salu%d" % array, index, correct=True)
            status = ST_ECC_ERROR if index in bad else ST_OK
            old = regs.get(index, 0) if status == ST_OK else 0
            if op_code == CTRL_REG_WRITE:
                regs[index] = operand & (2**64 - 1)
                bad.discard(index)
                self.faults.repair("salu%d" % array, index)
            return status, old
        if op_code == CTRL_CNT_READ:
            index %= COUNTERS
            self.faults.read(self.number, ecc.COUNTER, index, correct=True)
            bad = self.dbe["counter"]
            status = ST_ECC_ERROR if index in bad else ST_OK
            packets, nbytes = self.counters.get(index, (0, 0)) if status == ST_OK else (0, 0)
            if clear:
                self.counters[index] = (0, 0)
                bad.discard(index)
                self.faults.repair(ecc.COUNTER, index)
            return status, packets | nbytes << 64
        if op_code == CTRL_METER_CFG:
            index %= METERS
            self.faults.read(self.number, ecc.METER, index, correct=True)
            status = ST_ECC_ERROR if index in self.dbe["meter"] else ST_OK
            self.meters.setdefault(index, Meter()).configure(operand, time)
            self.dbe["meter"].discard(index)
            self.faults.repair(ecc.METER, index)
            return status, 0
        if op_code == CTRL_METER_READ:
            index %= METERS
            self.faults.read(self.number, ecc.METER, index, correct=True)
            if index in self.dbe["meter"]:
                return ST_ECC_ERROR, 0
            return ST_OK, self.meters.setdefault(index, Meter()).read(time)
        return ST_BAD_OPCODE, 0

    def inject_dbe(self, unit, index):
        """Mark a stateful, counter or meter word uncorrectable ('salu0', 'salu1', 'counter', 'meter')."""
        self.dbe[unit].add(index)

    def _exact_lookup_event(self, key):
        """One event for every damaged candidate, in way order; nothing is rewritten."""
        for way, slot in enumerate(self.exact.slots(key)):
            self.faults.read(self.number, ecc.EXACT, ecc.exact_index(way, slot))

    def plant(self, unit, index, kind):
        """A planted bit error, counted on every read; index as in ECC_DBE_LOC."""
        self.faults.plant(unit, index, kind)
        if kind == ecc.DBE and unit in self.dbe:
            self.dbe[unit].add(index)

    def action_read(self, cycle):
        """Cycle of the action RAM read of a slot that leaves the parser in `cycle`."""
        return cycle + STAGE_CYCLES * self.number + ACTION_READ

    def scrub(self, index, skip=(), maybe=(), cycle=None):
        """One scrub slot: every ECC-protected RAM read at the index modulo its depth.

        The action copies in skip are not read, and those in maybe may or may not be read,
        because a commit load is running around the slot. With the cycle in which the slot
        left the parser, a packet that reads a corrected action word before the write-back
        has reached the RAM still reports its error.
        """
        read = self.action_read(cycle) if cycle is not None else None
        for way in range(4):
            self.faults.read(self.number, ecc.EXACT, ecc.exact_index(way, index % self.exact.depth),
                             correct=True)
        for copy in range(3):
            if copy not in skip:
                self.faults.read(self.number, ecc.ACTION, ecc.action_index(copy, index % ACTION_WORDS),
                                 correct=True, maybe=copy in maybe, cycle=read,
                                 corrected=None if read is None else read + SCRUB_CORRECTED)
        for unit, depth in ((ecc.SALU0, self.salu_depth), (ecc.SALU1, self.salu_depth),
                            (ecc.COUNTER, COUNTERS), (ecc.METER, METERS)):
            self.faults.read(self.number, unit, index % depth, correct=True)
