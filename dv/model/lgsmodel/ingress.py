from dataclasses import dataclass

MIN_FRAME = 60
MTU = 9216
BEAT_BYTES = 32
FULL_KEEP = (1 << BEAT_BYTES) - 1

RX_RUNT = 0
RX_OVERSIZE = 1
RX_FCS = 2
RX_KEEP = 3
RX_KEEP_LAST = 4
RX_NO_SOP = 5
RX_NO_EOP = 6
RX_BUF_FULL = 7

RX_REASONS = ["runt", "oversize", "fcs", "keep", "keep_last", "no_sop", "no_eop", "buf_full"]
NUM_RX_DROP = len(RX_REASONS)


@dataclass
class Beat:
    data: bytes
    keep: int = FULL_KEEP
    last: bool = False
    sop: bool = False
    err: bool = False


def frame_to_beats(frame, err=False):
    beats = []
    for off in range(0, max(len(frame), 1), BEAT_BYTES):
        chunk = bytes(frame[off:off + BEAT_BYTES])
        last = off + BEAT_BYTES >= len(frame)
        beats.append(Beat(data=chunk.ljust(BEAT_BYTES, b"\x00"),
                          keep=(1 << len(chunk)) - 1,
                          last=last, sop=(off == 0), err=err and last))
    return beats


def keep_contiguous(keep):
    return keep != 0 and (keep & (keep + 1)) == 0


class PortIngress:
    """Frame checks of one ingress port; feed() returns ('frame', bytes) or ('drop', reason) events."""

    def __init__(self):
        self.open = False
        self.skipping = False
        self.data = bytearray()
        self.error = None

    def _close(self, events):
        if self.error is not None:
            events.append(("drop", self.error))
        elif len(self.data) < MIN_FRAME:
            events.append(("drop", RX_RUNT))
        elif len(self.data) > MTU:
            events.append(("drop", RX_OVERSIZE))
        else:
            events.append(("frame", bytes(self.data)))
        self.open = False
        self.data = bytearray()
        self.error = None

    def feed(self, beat):
        events = []
        if beat.sop:
            if self.open:
                events.append(("drop", RX_NO_EOP))
                self.data = bytearray()
                self.error = None
            self.skipping = False
            self.open = True
        elif not self.open:
            # one count per lost fragment, which ends at its tlast beat
            if not self.skipping:
                events.append(("drop", RX_NO_SOP))
                self.skipping = True
            if beat.last:
                self.skipping = False
            return events

        if beat.last:
            if self.error is None and not keep_contiguous(beat.keep):
                self.error = RX_KEEP_LAST
            if self.error is None and beat.err:
                self.error = RX_FCS
            if self.error is None:
                self.data += beat.data[:beat.keep.bit_length()]
            self._close(events)
            return events

        if self.error is None and beat.keep != FULL_KEEP:
            self.error = RX_KEEP
        if self.error is None:
            self.data += beat.data[:BEAT_BYTES]
        return events

    def feed_all(self, beats):
        events = []
        for beat in beats:
            events += self.feed(beat)
        return events
