"""Reference model of one stateful ALU array, from the stateful units format document."""

M32 = (1 << 32) - 1

CMP_NEVER, CMP_ALWAYS, CMP_EQ, CMP_NE, CMP_LTU, CMP_GEU, CMP_LTS, CMP_GES = range(8)
UPD_KEEP, UPD_SET, UPD_ADD, UPD_SUB, UPD_MIN, UPD_MAX, UPD_OR, UPD_AND = range(8)
OUT_OLD_LO, OUT_OLD_HI, OUT_NEW_LO, OUT_NEW_HI, OUT_K0, OUT_K1, OUT_CMP, OUT_ZERO = range(8)

# entry bit positions
CCONST_LSB = (0, 32)
K_LSB = (64, 96)
CMP_LSB = (128, 137)
UPD_LSB = (146, 159, 172, 185)
ENTRY_BITS = 198
CHUNK_BITS = 96
CHUNKS = 3


class Update:
    def __init__(self, lo_op=0, lo_src=0, hi_op=0, hi_src=0, out=0):
        self.lo_op, self.lo_src, self.hi_op, self.hi_src, self.out = lo_op, lo_src, hi_op, hi_src, out

    def pack(self):
        return self.lo_op | self.lo_src << 3 | self.hi_op << 5 | self.hi_src << 8 | self.out << 10

    @classmethod
    def random(cls, rng):
        return cls(rng.randrange(8), rng.randrange(4), rng.randrange(8), rng.randrange(4), rng.randrange(8))


class Compare:
    def __init__(self, func=0, asel=0, bsel=0, const=0):
        self.func, self.asel, self.bsel, self.const = func, asel, bsel, const

    @classmethod
    def random(cls, rng):
        const = rng.choice([0, 1, 0x7FFFFFFF, 0x80000000, M32, rng.getrandbits(32), rng.getrandbits(4)])
        return cls(rng.randrange(8), rng.randrange(8), rng.randrange(8), const)


class Program:
    def __init__(self, cmp=(None, None), k=(0, 0), upd=(None,) * 4):
        self.cmp = [c or Compare() for c in cmp]
        self.k = list(k)
        self.upd = [u or Update() for u in upd]

    @classmethod
    def random(cls, rng):
        k = [rng.choice([1, rng.getrandbits(32), M32, rng.getrandbits(8)]) for _ in range(2)]
        return cls([Compare.random(rng) for _ in range(2)], k, [Update.random(rng) for _ in range(4)])

    @classmethod
    def unpack(cls, word):
        def field(lsb, width):
            return (word >> lsb) & ((1 << width) - 1)

        cmps = []
        for i in range(2):
            ctl = field(CMP_LSB[i], 9)
            cmps.append(Compare(ctl & 7, ctl >> 3 & 7, ctl >> 6 & 7, field(CCONST_LSB[i], 32)))
        upds = []
        for u in range(4):
            f = field(UPD_LSB[u], 13)
            upds.append(Update(f & 7, f >> 3 & 3, f >> 5 & 7, f >> 8 & 3, f >> 10 & 7))
        return cls(cmps, [field(K_LSB[0], 32), field(K_LSB[1], 32)], upds)

    def pack(self):
        word = 0
        for i in range(2):
            c = self.cmp[i]
            word |= c.const << CCONST_LSB[i]
            word |= (c.func | c.asel << 3 | c.bsel << 6) << CMP_LSB[i]
            word |= self.k[i] << K_LSB[i]
        for u in range(4):
            word |= self.upd[u].pack() << UPD_LSB[u]
        assert word < 1 << ENTRY_BITS
        return word

    def chunks(self):
        word = self.pack()
        return [(word >> (CHUNK_BITS * c)) & ((1 << CHUNK_BITS) - 1) for c in range(CHUNKS)]


def signed(x):
    return x - (1 << 32) if x >> 31 else x


def compare(func, a, b):
    if func == CMP_NEVER:
        return 0
    if func == CMP_ALWAYS:
        return 1
    if func == CMP_EQ:
        return int(a == b)
    if func == CMP_NE:
        return int(a != b)
    if func == CMP_LTU:
        return int(a < b)
    if func == CMP_GEU:
        return int(a >= b)
    if func == CMP_LTS:
        return int(signed(a) < signed(b))
    return int(signed(a) >= signed(b))


def update(op, old, src):
    if op == UPD_KEEP:
        return old
    if op == UPD_SET:
        return src
    if op == UPD_ADD:
        return (old + src) & M32
    if op == UPD_SUB:
        return (old - src) & M32
    if op == UPD_MIN:
        return min(old, src)
    if op == UPD_MAX:
        return max(old, src)
    if op == UPD_OR:
        return old | src
    return old & src


def execute(prog, old, opnd):
    """One packet: returns (new value, output value, update number)."""
    lo, hi = old & M32, old >> 32

    def operand(sel, const):
        return (lo, hi, opnd[0], opnd[1])[sel] if sel < 4 else const

    bits = [compare(c.func, operand(c.asel, c.const), operand(c.bsel, c.const)) for c in prog.cmp]
    u = 2 * bits[1] + bits[0]
    upd = prog.upd[u]
    srcs = (opnd[0], opnd[1], prog.k[0], prog.k[1])
    new_lo = update(upd.lo_op, lo, srcs[upd.lo_src])
    new_hi = update(upd.hi_op, hi, srcs[upd.hi_src])
    out = (lo, hi, new_lo, new_hi, prog.k[0], prog.k[1], u, 0)[upd.out]
    return new_hi << 32 | new_lo, out, u


class SaluModel:
    """Registers, error state per index, shadow and two banks of programs."""

    def __init__(self, depth):
        self.depth = depth
        self.regs = {}
        self.err = {}
        self.shadow = [0] * 4
        self.banks = [[Program() for _ in range(4)] for _ in range(2)]

    def value(self, index):
        return self.regs.get(index, 0)

    def cfg_chunk(self, prog, chunk, data):
        mask = ((1 << CHUNK_BITS) - 1) << (CHUNK_BITS * chunk)
        word = (self.shadow[prog] & ~mask) | data << (CHUNK_BITS * chunk)
        self.shadow[prog] = word & ((1 << ENTRY_BITS) - 1)

    def snapshot(self):
        return [Program.unpack(w) for w in self.shadow]

    def _touch(self, index):
        """Error seen by an access, as (sbe, dbe); a corrected word is repaired by the access."""
        e = self.err.get(index)
        if e == "sbe":
            del self.err[index]
            return 1, 0
        return 0, int(e == "dbe")

    def packet(self, epoch, prog, index, opnd):
        sbe, dbe = self._touch(index)
        if dbe:
            return {"out": 0, "evt": (1, index)}
        new, out, _ = execute(self.banks[epoch][prog], self.value(index), opnd)
        self.regs[index] = new
        return {"out": out, "evt": (0, index) if sbe else None}

    def control(self, op, index, wdata=0):
        sbe, dbe = self._touch(index)
        old = 0 if dbe else self.value(index)
        if op == "write":
            self.regs[index] = wdata
            self.err.pop(index, None)
        evt = (1, index) if dbe else (0, index) if sbe else None
        return {"rdata": old, "status": "ecc" if dbe else "ok", "evt": evt}


def random_opnd(rng, prog):
    """Operands that often meet the comparison constants or their neighbours."""
    picks = [c.const for c in prog.cmp] + list(prog.k)
    out = []
    for _ in range(2):
        r = rng.random()
        if r < 0.4:
            out.append((rng.choice(picks) + rng.choice([-1, 0, 0, 1])) & M32)
        elif r < 0.55:
            out.append(rng.choice([0, 1, 0x7FFFFFFF, 0x80000000, M32]))
        else:
            out.append(rng.getrandbits(32))
    return out

