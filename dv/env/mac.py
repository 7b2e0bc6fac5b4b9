import random
from collections import deque

import cocotb
from cocotb.triggers import Event, FallingEdge, ReadOnly
from cocotbext.axi import AxiStreamBus
from lgsmodel.ingress import BEAT_BYTES, FULL_KEEP, MIN_FRAME, MTU, Beat, frame_to_beats


class MacSource:
    """Ingress MAC model of one port, beat by beat, with an idle gap after each frame.

    The gap is counted in cycles after the tlast beat, so traffic can be paced exactly
    at line rate. Beats may break the stream rules on purpose.
    """

    def __init__(self, dut, port, harness):
        self.port = port
        self.harness = harness
        self.bus = AxiStreamBus.from_prefix(dut, f"s{port}_axis")
        self.clock = dut.clk
        self.queue = deque()
        self.current = None
        self.gap = 0
        self.accepted = []
        self.eop_cycles = []
        self.sop_cycles = []
        self.stalls = 0
        self.on_beat = None
        self._taken = False
        self.idle_event = Event()
        self.idle_event.set()
        self.work_event = Event()
        self._drive_idle()
        cocotb.start_soon(self._run())

    def send(self, beats, gap=0):
        self.queue.append((deque(beats), gap))
        self.idle_event.clear()
        self.work_event.set()

    def idle(self):
        return not self.queue and self.current is None and self.gap == 0

    async def wait_idle(self):
        while not self.idle():
            self.idle_event.clear()
            await self.idle_event.wait()

    def flush(self):
        """Abandon the frame being sent and everything queued."""
        self.queue.clear()
        self.current = None
        self.gap = 0
        self._taken = False
        self._drive_idle()

    def _drive_idle(self):
        self.bus.tvalid.value = 0
        self.bus.tlast.value = 0

    def _drive(self, beat):
        self.bus.tdata.value = int.from_bytes(beat.data.ljust(BEAT_BYTES, b"\x00"), "little")
        self.bus.tkeep.value = beat.keep
        self.bus.tlast.value = int(beat.last)
        self.bus.tuser.value = int(beat.sop) | int(beat.err) << 1
        self.bus.tvalid.value = 1

    async def _run(self):
        presented = None
        while True:
            await FallingEdge(self.clock)
            if presented is not None and self._taken and self.current is not None:
                self.current[0].popleft()
                if not self.current[0]:
                    self.gap = self.current[1]
                    self.current = None
            presented = None
            if self.current is None and self.gap == 0 and self.queue:
                self.current = self.queue.popleft()
            if self.gap > 0:
                self.gap -= 1
                self._drive_idle()
            elif self.current is not None:
                presented = self.current[0][0]
                self._drive(presented)
            else:
                self._drive_idle()
                self.idle_event.set()
                self.work_event.clear()
                await self.work_event.wait()
                continue
            await ReadOnly()
            self._taken = presented is not None and bool(int(self.bus.tready.value))
            if presented is not None and not self._taken:
                self.stalls += 1
            if self._taken:
                if presented.sop:
                    self.sop_cycles.append(self.harness.cycle)
                self.accepted.append((self.harness.cycle, presented))
                if presented.last:
                    self.eop_cycles.append(self.harness.cycle)
                if self.on_beat is not None:
                    self.on_beat(self.port, presented, self.harness.cycle)


# frame shapes, good and bad

def good(frame):
    return frame_to_beats(frame)


def runt(rng, length=None):
    length = length if length is not None else rng.randrange(14, MIN_FRAME)
    return frame_to_beats(rng.randbytes(length))


def oversize(rng, length=MTU + 1):
    return frame_to_beats(rng.randbytes(length))


def bad_fcs(frame):
    return frame_to_beats(frame, err=True)


def keep_hole(frame, rng):
    """A byte enable cleared in a beat before tlast."""
    beats = frame_to_beats(frame)
    assert len(beats) > 1
    victim = beats[rng.randrange(len(beats) - 1)]
    victim.keep = FULL_KEEP & ~(1 << rng.randrange(BEAT_BYTES))
    return beats


def keep_gap_last(frame, rng):
    """The tlast beat with byte enables not contiguous from byte 0."""
    beats = frame_to_beats(frame)
    last = beats[-1]
    width = last.keep.bit_length()
    if width < 2:
        last.keep = 0b10
    else:
        last.keep &= ~(1 << rng.randrange(width - 1))
    return beats


def keep_zero_last(frame):
    """Whole beats of a frame, then a tlast beat with tkeep all zero."""
    whole = frame[:len(frame) - len(frame) % BEAT_BYTES] or frame.ljust(BEAT_BYTES, b"\x00")
    beats = frame_to_beats(whole)
    beats[-1].last = False
    beats.append(Beat(data=bytes(BEAT_BYTES), keep=0, last=True))
    return beats


def no_sop(frame):
    beats = frame_to_beats(frame)
    beats[0].sop = False
    return beats


def sop_inside(frame):
    """The first beats of a frame cut off before tlast, then the whole frame again with sop."""
    head = [b for b in frame_to_beats(frame) if not b.last]
    if not head:
        head = [Beat(data=frame[:BEAT_BYTES].ljust(BEAT_BYTES, b"\x00"), sop=True)]
    return head + frame_to_beats(frame)


MALFORMED_KINDS = ("runt", "fcs", "keep_hole", "keep_gap_last", "keep_zero_last", "no_sop",
                   "sop_inside")


def malformed(kind, frame, rng):
    """A bad frame of the given kind built around a good frame."""
    if kind == "runt":
        return runt(rng)
    if kind == "oversize":
        return oversize(rng)
    if kind == "fcs":
        return bad_fcs(frame)
    if kind == "keep_hole":
        return keep_hole(frame, rng)
    if kind == "keep_gap_last":
        return keep_gap_last(frame, rng)
    if kind == "keep_zero_last":
        return keep_zero_last(frame)
    if kind == "no_sop":
        return no_sop(frame)
    if kind == "sop_inside":
        return sop_inside(frame)
    raise ValueError(kind)


def rng_for(seed):
    return random.Random(seed)
