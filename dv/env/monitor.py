from dataclasses import dataclass

import cocotb
from cocotb.triggers import Edge, FallingEdge, ReadOnly

SLOT_NONE = 0
SLOT_PKT = 1
SLOT_DROP = 2
SLOT_PUNT = 3
SLOT_CTRL = 4
SLOT_SCRUB = 5
FRAME_SLOTS = (SLOT_PKT, SLOT_DROP, SLOT_PUNT)


@dataclass
class Slot:
    cycle: int
    kind: int
    port: int
    epoch: int
    frame_len: int
    ts_pipe: int
    ts_ingress: int
    stage: int
    op: int
    index: int


class SlotMonitor:
    """Pipeline order at the parser output, one record per occupied slot."""

    def __init__(self, dut, harness):
        self.dut = dut
        self.harness = harness
        self.slots = []
        self.on_slot = None
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                await Edge(dut.rst_n)
                continue
            kind = int(dut.mon_kind.value)
            if kind == SLOT_NONE:
                await Edge(dut.mon_kind)
                continue
            slot = Slot(self.harness.cycle, kind, int(dut.mon_port.value), int(dut.mon_epoch.value),
                        int(dut.mon_frame_len.value), int(dut.mon_ts_pipe.value),
                        int(dut.mon_ts_ingress.value),
                        int(dut.mon_ctrl_stage.value), int(dut.mon_ctrl_op.value),
                        int(dut.mon_ctrl_index.value))
            self.slots.append(slot)
            if self.on_slot is not None:
                self.on_slot(slot)
