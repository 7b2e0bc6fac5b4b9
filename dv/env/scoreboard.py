from collections import deque

from cocotb.triggers import FallingEdge
from lgsmodel import encoder as enc
from lgsmodel import phv as P

from . import dissect, regs
from .monitor import FRAME_SLOTS, SLOT_CTRL, SLOT_SCRUB
from .tm import tx_user_fields

USER_FIELDS = ("egress_port", "queue", "drop", "mirror", "mirror_session", "ingress_port",
               "ts_ingress", "perr")


class Scoreboard:
    """Checks the block against the model in the pipeline order seen at the parser output.

    Ingress beats go to the model's port checks as they are accepted. Each packet slot at
    the parser output runs the oldest waiting frame of its port through the model, and each
    control slot runs the model's pending control operation. Egress frames are compared
    with the model lane by lane, in order.
    """

    def __init__(self, harness, model, sources, sinks, monitor, scapy_check=True):
        self.harness = harness
        self.model = model
        self.sinks = sinks
        self.sources = sources
        self.scapy_check = scapy_check
        self.allow_buffer_drops = False
        self.errors = []
        self.expected = [deque() for _ in range(4)]
        self.eop_cycle = {}
        self.latency = []
        self.received = [0] * 4
        self.processed = 0
        self.scapy_skipped = 0
        self.last_stamp = [None] * 4
        self.check_ecc = True
        model.deferred = True
        for source in sources:
            source.on_beat = self._beat
        for sink in sinks:
            sink.on_frame = self._frame
        monitor.on_slot = self._slot

    def error(self, text):
        if len(self.errors) < 50:
            self.errors.append(f"cycle {self.harness.cycle}: {text}")

    # ingress

    def _beat(self, port, beat, cycle):
        for pkt_id in self.model.ingress_beats(port, [beat]):
            self.eop_cycle[pkt_id] = cycle

    # parser output

    def _slot(self, slot):
        if slot.kind in FRAME_SLOTS:
            self._packet_slot(slot)
        elif slot.kind == SLOT_CTRL:
            self._ctrl_slot(slot)
        elif slot.kind == SLOT_SCRUB:
            self.model.scrub_slot(slot.index)
        else:
            self.error(f"slot of unknown kind {slot.kind}")

    def _packet_slot(self, slot):
        waiting = self.model.waiting[slot.port]
        if self.allow_buffer_drops:
            while waiting and len(self.model.packets[waiting[0]].frame) != slot.frame_len:
                self.model.packets.pop(waiting.popleft())
                self.model.buffer_drop(slot.port)
        if not waiting:
            self.error(f"packet slot of port {slot.port} (length {slot.frame_len}) with no good frame")
            return
        pkt = self.model.process(port=slot.port, epoch=slot.epoch, ts_ingress=slot.ts_ingress,
                                 ts_pipe=slot.ts_pipe)
        self.processed += 1
        if len(pkt.frame) != slot.frame_len:
            self.error(f"port {slot.port} packet {pkt.id}: slot length {slot.frame_len}, "
                       f"frame {len(pkt.frame)}")
        if pkt.meta.kind != slot.kind:
            self.error(f"port {slot.port} packet {pkt.id}: slot kind {slot.kind}, model {pkt.meta.kind}")
        self.expected[slot.port].append(pkt)

    def _ctrl_slot(self, slot):
        pending = self.model.pending_ctrl
        if not pending:
            self.error(f"control slot stage {slot.stage} op {slot.op} with no command pending")
            return
        stage, op_code, _, index, _, _ = pending[0][:6]
        if (slot.stage, slot.op, slot.index) != (stage, op_code, index):
            self.error(f"control slot stage {slot.stage} op {slot.op} index {slot.index}, "
                       f"expected stage {stage} op {op_code} index {index}")
        self.model.control_slot(slot.ts_pipe)

    # egress

    def _frame(self, frame):
        lane = frame.lane
        queue = self.expected[lane]
        while queue and not queue[0].egress.sent:
            queue.popleft()
        if not queue:
            self.error(f"lane {lane}: frame of {len(frame.data)} bytes that the model does not send")
            return
        pkt = queue.popleft()
        self.received[lane] += 1
        self._check_order(lane, frame.user["ts_ingress"], pkt.id)
        want = pkt.egress
        if frame.data != want.data:
            self.error(f"lane {lane} packet {pkt.id}: egress bytes differ\n  got  {frame.data.hex()}\n"
                       f"  want {want.data.hex()}")
        got_user = {k: frame.user[k] for k in USER_FIELDS}
        want_user = tx_user_fields(want.tuser.value())
        want_user = {k: want_user[k] for k in USER_FIELDS}
        if got_user != want_user:
            self.error(f"lane {lane} packet {pkt.id}: tuser {got_user}, model {want_user}")
        if pkt.id in self.eop_cycle:
            self.latency.append((pkt.id, lane, frame.sof_cycle - self.eop_cycle[pkt.id]))
        if pkt.hidden_writes:
            self.scapy_skipped += 1
        elif self.scapy_check and pkt.meta.kind == P.SLOT_PKT and pkt.meta.perr == P.PERR_NONE:
            _, problems = dissect.check_frame(frame.data)
            for problem in problems:
                self.error(f"lane {lane} packet {pkt.id}: scapy: {problem}")

    def _check_order(self, lane, stamp, pkt_id):
        """Ingress time stamps rise along a lane, because a port is dispatched in arrival order."""
        last = self.last_stamp[lane]
        if last is not None and not 0 < (stamp - last) % 2**32 < 2**31:
            self.error(f"lane {lane} packet {pkt_id}: ts_ingress {stamp} after {last}, out of port order")
        self.last_stamp[lane] = stamp

    # end of a run

    def outstanding(self):
        waiting = sum(len(q) for q in self.model.waiting)
        unsent = sum(1 for q in self.expected for pkt in q if pkt.egress.sent)
        return waiting, unsent

    async def drain(self, limit=20000, quiet=3000):
        """Wait for every source to finish and every expected frame to come out.

        Gives up after `quiet` cycles without a slot or an egress frame, or after `limit`.
        """
        for source in self.sources:
            await source.wait_idle()
        start = last_change = self.harness.cycle
        progress = None
        while True:
            await FallingEdge(self.harness.dut.clk)
            waiting, unsent = self.outstanding()
            if waiting == 0 and unsent == 0:
                break
            now = (self.processed, sum(self.received))
            if now != progress:
                progress, last_change = now, self.harness.cycle
            if self.harness.cycle - last_change > quiet or self.harness.cycle - start > limit:
                if not self.allow_buffer_drops or unsent:
                    self.error(f"drain: {waiting} frames never reached the parser output, "
                               f"{unsent} expected egress frames missing")
                break
        for queue in self.expected:
            while queue and not queue[0].egress.sent:
                queue.popleft()

    async def settle_buffer_drops(self, lgs):
        """Frames still waiting at the end were dropped for buffer room if the block counted them."""
        for port, waiting in enumerate(self.model.waiting):
            counted = await lgs.read(regs.rx_drop(port, 7))
            missing = counted - self.model.rx_drops[port][7]
            if missing != len(waiting):
                self.error(f"port {port}: {len(waiting)} frames never reached the parser output, "
                           f"RX_DROP[{port}][7] has {missing} more than the frames matched so far")
            while waiting:
                self.model.packets.pop(waiting.popleft())
                self.model.buffer_drop(port)

    async def check_counters(self, lgs):
        """Drop and error counters of the block against the model."""
        rx, perr, tx = await lgs.drop_counters()
        for p in range(regs.NUM_PORTS):
            for r in range(regs.RX_REASONS):
                if rx[(p, r)] != self.model.rx_drops[p][r]:
                    self.error(f"RX_DROP[{p}][{r}] = {rx[(p, r)]}, model {self.model.rx_drops[p][r]}")
            for r in range(regs.TX_REASONS):
                if tx[(p, r)] != self.model.tx_drops[p][r]:
                    self.error(f"TX_DROP[{p}][{r}] = {tx[(p, r)]}, model {self.model.tx_drops[p][r]}")
        for c in range(1, regs.PERR_CODES):
            if perr[c] != self.model.perr_counts[c]:
                self.error(f"PERR[{c}] = {perr[c]}, model {self.model.perr_counts[c]}")
        if perr[0] != 0:
            self.error(f"PERR[0] = {perr[0]}")
        if self.check_ecc:
            counts = (await lgs.read(regs.ECC_SBE), await lgs.read(regs.ECC_DBE))
            if counts != (self.model.ecc.sbe, self.model.ecc.dbe):
                self.error(f"ECC_SBE, ECC_DBE = {counts}, model {(self.model.ecc.sbe, self.model.ecc.dbe)}")
        return rx, perr, tx

    def check_accounting(self):
        """Every processed frame was sent once on its own lane or counted once as a drop."""
        for port in range(regs.NUM_PORTS):
            ids = self.model.egress[port]
            sent = sum(1 for i in ids if self.model.packets[i].egress.sent)
            if self.received[port] != sent:
                self.error(f"lane {port}: {self.received[port]} frames received, model sent {sent}")
            if sent + sum(self.model.tx_drops[port]) != len(ids):
                self.error(f"lane {port}: {len(ids)} frames processed, {sent} sent and "
                           f"{sum(self.model.tx_drops[port])} dropped")

    async def read_back_state(self, lgs, batch=8):
        """Every stateful word, counter and meter that the model saw touched, read between packets.

        The driver checks each response against the model, which executes the read at the
        place of its control slot in the pipeline order.
        """
        descriptors = []
        for number, stage in enumerate(self.model.stages):
            for array in (0, 1):
                for index in sorted(stage.regs[array]):
                    descriptors += enc.reg_read(number, array, index)
            for index in sorted(stage.counters):
                descriptors += enc.counter_read(number, index)
            for index in sorted(stage.meters):
                descriptors += enc.meter_read(number, index)
        for first in range(0, len(descriptors), 64):
            await lgs.run(descriptors[first:first + 64], batch=batch)
        return len(descriptors)

    def check_sinks(self, discards_allowed=0):
        for sink in self.sinks:
            for text in sink.errors:
                self.error(text)
            if len(sink.discarded) > discards_allowed:
                self.error(f"lane {sink.lane}: {len(sink.discarded)} open frames discarded on sof")

    def restart(self):
        """Forget everything in flight after a reset of the block."""
        for source in self.sources:
            source.flush()
        self.model.reset()
        self.model.deferred = True
        for queue in self.expected:
            queue.clear()
        self.eop_cycle.clear()
        self.received = [0] * 4
        self.last_stamp = [None] * 4

    def assert_clean(self):
        assert not self.errors, "\n".join(self.errors)
