import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Edge, FallingEdge, ReadOnly
from cocotbext.axi import AxiStreamBus
from lgsmodel.ingress import BEAT_BYTES

TX_FIELDS = (
    ("sof", 0, 1),
    ("egress_port", 1, 8),
    ("queue", 9, 4),
    ("drop", 13, 1),
    ("mirror", 14, 1),
    ("mirror_session", 15, 8),
    ("ingress_port", 23, 2),
    ("ts_ingress", 25, 32),
    ("perr", 57, 3),
    ("reserved", 60, 3),
)


def tx_user_fields(value):
    return {name: (value >> lsb) & ((1 << width) - 1) for name, lsb, width in TX_FIELDS}


@dataclass
class EgressFrame:
    lane: int
    data: bytes
    user: dict
    sof_cycle: int
    eop_cycle: int
    beats: int = 0
    stalls: list = field(default_factory=list)


class TmSink:
    """Traffic-manager end of one egress lane with random backpressure.

    A beat with sof opens a frame and throws away a frame still open, as the traffic
    manager must after a reset of the block.
    """

    def __init__(self, dut, lane, harness, seed=0):
        self.lane = lane
        self.harness = harness
        self.bus = AxiStreamBus.from_prefix(dut, f"m{lane}_axis")
        self.clock = dut.clk
        self.rng = random.Random(seed)
        self.ready_probability = 1.0
        self.frames = []
        self.discarded = []
        self.errors = []
        self.on_frame = None
        self.open = None
        self.beats = 0
        self.bus.tready.value = 0
        cocotb.start_soon(self._run())

    def backpressure(self, ready_probability):
        self.ready_probability = ready_probability

    async def _run(self):
        while True:
            await FallingEdge(self.clock)
            ready = self.rng.random() < self.ready_probability
            self.bus.tready.value = int(ready)
            await ReadOnly()
            if not int(self.bus.tvalid.value):
                # nothing can be taken before tvalid rises after a clock edge
                await Edge(self.bus.tvalid)
                continue
            if not ready:
                continue
            self.beats += 1
            self._take(int(self.bus.tdata.value), int(self.bus.tkeep.value),
                       int(self.bus.tlast.value), int(self.bus.tuser.value))

    def _take(self, data, keep, last, user):
        cycle = self.harness.cycle
        fields = tx_user_fields(user)
        if fields["sof"]:
            if self.open is not None:
                self.discarded.append(self.open)
            self.open = EgressFrame(self.lane, b"", fields, cycle, None)
        elif self.open is None:
            self.errors.append(f"lane {self.lane} cycle {cycle}: beat without sof outside a frame")
            return
        raw = data.to_bytes(BEAT_BYTES, "little")
        width = keep.bit_length() if last else BEAT_BYTES
        self.open.data += raw[:width]
        self.open.beats += 1
        if last:
            frame = self.open
            frame.eop_cycle = cycle
            self.open = None
            self.frames.append(frame)
            if self.on_frame is not None:
                self.on_frame(frame)
