from dataclasses import dataclass

M32 = 0xFFFFFFFF

# lgs_ecc_unit_e
EXACT = "exact"
ACTION = "action"
SALU0 = "salu0"
SALU1 = "salu1"
COUNTER = "counter"
METER = "meter"
UNIT_CODE = {EXACT: 0, ACTION: 1, SALU0: 2, SALU1: 3, COUNTER: 4, METER: 5}
SOURCE_ORDER = (EXACT, ACTION, SALU0, SALU1, COUNTER, METER)

SBE = "sbe"
DBE = "dbe"
# a single-bit error that a read whose place against a queued commit load is open may have
# corrected
SBE_MAYBE = "sbe?"


def exact_index(way, slot):
    return way << 12 | slot


def action_index(copy, word):
    return copy << 8 | word


@dataclass
class Event:
    stage: int
    unit: str
    index: int
    dbe: bool
    maybe: bool = False


class EccCounts:
    """ECC_SBE, ECC_DBE and ECC_DBE_LOC as the model expects them.

    Every event is counted, however many fall in one cycle. The location register follows
    the last uncorrectable event in pipeline order, stage order and source order, which
    matches the block when uncorrectable events are not closer together than a stage.
    """

    def __init__(self):
        self.sbe = 0
        self.dbe = 0
        self.sbe_maybe = 0
        self.dbe_maybe = 0
        self.dbe_loc = 0
        self.events = []

    def record(self, events):
        for event in events:
            self.events.append(event)
            if event.maybe:
                if event.dbe:
                    self.dbe_maybe += 1
                else:
                    self.sbe_maybe += 1
            elif event.dbe:
                self.dbe = min(self.dbe + 1, M32)
                self.dbe_loc = (1 << 31 | (event.stage & 0xF) << 24 | UNIT_CODE[event.unit] << 16
                                | (event.index & 0xFFFF))
            else:
                self.sbe = min(self.sbe + 1, M32)

    def clear_sbe(self):
        self.sbe = 0
        self.sbe_maybe = 0

    def clear_dbe(self):
        self.dbe = 0
        self.dbe_maybe = 0

    def range(self):
        """(ECC_SBE low, high), (ECC_DBE low, high): the high ends add the events that may have happened."""
        return ((self.sbe, min(self.sbe + self.sbe_maybe, M32)),
                (self.dbe, min(self.dbe + self.dbe_maybe, M32)))

    def admits(self, sbe, dbe):
        (sbe_low, sbe_high), (dbe_low, dbe_high) = self.range()
        return sbe_low <= sbe <= sbe_high and dbe_low <= dbe <= dbe_high


class Faults:
    """Planted bit errors of one stage, keyed by (unit, index) as ECC_DBE_LOC names them."""

    def __init__(self):
        self.kind = {}
        self.events = []
        # first cycle that reads each corrected word whose write-back is still on its way
        self.writing = {}

    def plant(self, unit, index, kind):
        self.kind[(unit, index)] = kind

    def repair(self, unit, index):
        self.kind.pop((unit, index), None)
        self.writing.pop((unit, index), None)

    def read(self, stage, unit, index, correct=False, maybe=False, cycle=None, corrected=None):
        """A read of one word: report its error, and with correct a single-bit one is rewritten.

        With maybe the read may not have happened, so its event is only possible and a
        single-bit error it would correct becomes one that may be left. A correction made
        with `corrected` is seen only by reads in that cycle or later that give their cycle.
        """
        kind = self.kind.get((unit, index))
        if kind is None:
            if cycle is not None and cycle < self.writing.get((unit, index), cycle):
                self.events.append(Event(stage, unit, index, False))
                return SBE
            return None
        self.events.append(Event(stage, unit, index, kind == DBE, maybe or kind == SBE_MAYBE))
        if correct and kind == SBE and maybe:
            self.kind[(unit, index)] = SBE_MAYBE
        elif correct and kind in (SBE, SBE_MAYBE) and not maybe:
            del self.kind[(unit, index)]
            if corrected is not None and kind == SBE:
                self.writing[(unit, index)] = corrected
        return SBE if kind == SBE_MAYBE else kind

    def take_events(self):
        events, self.events = self.events, []
        events.sort(key=lambda e: SOURCE_ORDER.index(e.unit))
        return events
