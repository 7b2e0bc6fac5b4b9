"""Reference model of the counters and meters of one stage, from the stateful units format document."""

M32 = (1 << 32) - 1
M64 = (1 << 64) - 1
GREEN, YELLOW, RED = 0, 1, 2
FRAC = 16


def _touch(err, index):
    """(sbe, dbe) seen by an access; a corrected word is repaired by the access."""
    e = err.get(index)
    if e == "sbe":
        del err[index]
        return 1, 0
    return 0, int(e == "dbe")


class Counters:
    def __init__(self):
        self.pairs = {}
        self.err = {}

    def get(self, index):
        return self.pairs.get(index, (0, 0))

    def packet(self, index, nbytes):
        sbe, dbe = _touch(self.err, index)
        if not dbe:
            pkts, byts = self.get(index)
            self.pairs[index] = ((pkts + 1) & M64, (byts + nbytes) & M64)
        return (dbe, index) if sbe or dbe else None

    def read(self, index, clear):
        sbe, dbe = _touch(self.err, index)
        pkts, byts = (0, 0) if dbe else self.get(index)
        if clear:
            self.pairs[index] = (0, 0)
            self.err.pop(index, None)
        return pkts | byts << 64, dbe, (dbe, index) if sbe or dbe else None

    def scrub(self, index):
        sbe, dbe = _touch(self.err, index)
        return dbe, (dbe, index) if sbe or dbe else None


class Meter:
    def __init__(self):
        self.cir = self.cbs = self.pir = self.pbs = self.aware = 0
        self.tc = self.tp = self.last = 0

    def configure(self, cir, cbs, pir, pbs, aware, time):
        self.cir, self.cbs, self.pir, self.pbs, self.aware = cir, cbs, pir, pbs, aware
        self.tc = cbs << FRAC
        self.tp = pbs << FRAC
        self.last = time

    def update(self, time, nbytes, color_in):
        e = (time - self.last) % (1 << 32)
        self.tc = min(self.tc + e * self.cir, self.cbs << FRAC)
        self.tp = min(self.tp + e * self.pir, self.pbs << FRAC)
        self.last = time
        b = nbytes << FRAC
        if (self.aware and color_in >= 2) or self.tp < b:
            return RED
        if (self.aware and color_in == 1) or self.tc < b:
            self.tp -= b
            return YELLOW
        self.tp -= b
        self.tc -= b
        return GREEN

    def refill(self, time):
        aware, self.aware = self.aware, 0
        self.update(time, 0, GREEN)
        self.aware = aware

    def state(self):
        """RAM word data: cfg, tc, tp, last from the low bits up."""
        cfg = self.cir | self.cbs << 32 | self.pir << 64 | self.pbs << 96 | self.aware << 128
        return cfg | self.tc << 129 | self.tp << 177 | self.last << 225


class Meters:
    def __init__(self):
        self.meters = {}
        self.err = {}

    def get(self, index):
        return self.meters.setdefault(index, Meter())

    def packet(self, index, time, nbytes, color_in):
        sbe, dbe = _touch(self.err, index)
        color = RED if dbe else self.get(index).update(time, nbytes, color_in)
        return color, (dbe, index) if sbe or dbe else None

    def configure(self, index, wdata, time):
        sbe, dbe = _touch(self.err, index)
        self.err.pop(index, None)
        fields = [(wdata >> (32 * i)) & M32 for i in range(4)]
        self.get(index).configure(*fields, wdata >> 128 & 1, time)
        return 0, dbe, (dbe, index) if sbe or dbe else None

    def read(self, index, time):
        sbe, dbe = _touch(self.err, index)
        levels = 0
        if not dbe:
            m = self.get(index)
            m.refill(time)
            levels = (m.tc >> FRAC) | (m.tp >> FRAC) << 32
        return levels, dbe, (dbe, index) if sbe or dbe else None


def cfg_word(cir, cbs, pir, pbs, aware):
    return cir | cbs << 32 | pir << 64 | pbs << 96 | aware << 128
