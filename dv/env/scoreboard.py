from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge
from lgsmodel import encoder as enc
from lgsmodel import phv as P
from lgsmodel.model import LOAD_AFTER, LOAD_BEFORE, LOAD_CYCLES, LOAD_INSIDE
from lgsmodel.parser import parse

from . import dissect, regs
from .monitor import FRAME_SLOTS, SLOT_CTRL, SLOT_DROP, SLOT_SCRUB
from .tm import tx_user_fields

USER_FIELDS = ("egress_port", "queue", "drop", "mirror", "mirror_session", "ingress_port",
               "ts_ingress", "perr")

# cycles from the handshake of the fourth CMD_DATA write of an OpCommit that finds the engine
# idle to the load pulse at the stages
LOAD_DELAY = 5
# A commit queued behind other descriptors has no stated load cycle, so its bounds come from
# the commit's execution, the first new-epoch admission and the response. Its scrub reads are
# placed with these cycles of doubt on either side, wider by two per stage.
READ_DOUBT = 3


@dataclass
class Item:
    """One slot of the pipeline order, waiting to run through the model."""
    slot: object
    pkt_id: int = None
    unknown: bool = False


class Scoreboard:
    """Checks the block against the model in the pipeline order seen at the parser output.

    Ingress beats go to the model's port checks as they are accepted. Slots at the parser
    output are queued in pipeline order and run through the model from the front of the
    queue: a packet slot runs a waiting frame of its port, a control slot the model's pending
    control operation, a scrub slot the model's scrub reads. Egress frames are compared with
    the model lane by lane, in order, as soon as the model has run their slots.

    With `tag` set (a function of the frame bytes that is unique among the waiting frames of
    a port and survives the block, such as a serial number in the Ethernet padding), a port
    may drop frames for buffer space. A packet slot then waits until its egress frame, found
    by lane and ingress time stamp, names its frame by the tag, and the frames of the port
    ahead of it were dropped at the port. A drop token runs the oldest waiting frame that the
    model also parses into a drop token, because tokens leave no trace at the egress.

    A scrub slot during a commit is placed against the commit's load pulse, which the write
    monitor gives when the commit found the engine idle: each stage's read of the action
    copies falls exactly before, inside or after the load. A queued commit is placed by
    bounds instead (the first packet of the new epoch or the commit's response), and a read
    that the bounds cannot place counts as a possible event. A scrub slot that leaves the
    parser before any commit still waits until its last stage has read the action copies,
    because a commit pushed in the meantime can start its load ahead of the reads of the
    later stages.
    """

    def __init__(self, harness, model, sources, sinks, monitor, writes=None, scapy_check=True):
        self.harness = harness
        self.model = model
        self.sinks = sinks
        self.sources = sources
        self.scapy_check = scapy_check
        self.allow_buffer_drops = False
        self.tag = None
        self.errors = []
        self.expected = [deque() for _ in range(4)]
        self.arrived = [deque() for _ in range(4)]
        self.pending = deque()
        self.unresolved = {}
        self.tags = [{} for _ in range(4)]
        self.load = None
        self.loads = []
        self.placements = []
        self.descriptors = 0
        self.answers = 0
        self.cmd_words = []
        self.cmd_groups = 0
        self.wake_cycle = None
        self.eop_cycle = {}
        self.latency = []
        self.received = [0] * 4
        self.processed = 0
        self.slots_seen = 0
        self.scapy_skipped = 0
        self.last_stamp = [None] * 4
        self.check_ecc = True
        model.deferred = True
        model.timed_loads = True
        commit = model.commit

        def timed_commit():
            epoch = commit()
            self._load_started(epoch)
            return epoch

        model.commit = timed_commit
        execute = model.execute

        def execute_noting_commits(descriptors):
            expects = []
            for descriptor in descriptors:
                load = self.load
                expect = execute([descriptor])[0]
                if expect.response.opcode == enc.OP_COMMIT and expect.response.status == enc.ST_OK:
                    expect.check = self._noting_answer(expect.check)
                elif expect.response.status is None:
                    expect.check = self._settling(expect)
                if self.load is not load:
                    words = descriptor.words() if hasattr(descriptor, "words") else descriptor
                    self.load["words"] = [word & 0xFFFFFFFF for word in words]
                    self.load["ahead"] = self.descriptors
                expect.check = self._counting(expect.check)
                self.descriptors += 1
                expects.append(expect)
            return expects

        model.execute = execute_noting_commits
        for source in sources:
            source.on_beat = self._beat
        for sink in sinks:
            sink.on_frame = self._frame
        monitor.on_slot = self._slot
        if writes is not None:
            writes.on_write = self._write

    def error(self, text):
        if len(self.errors) < 50:
            self.errors.append(f"cycle {self.harness.cycle}: {text}")

    # ingress

    def _beat(self, port, beat, cycle):
        for pkt_id in self.model.ingress_beats(port, [beat]):
            self.eop_cycle[pkt_id] = cycle
            if self.tag is not None:
                tag = self.tag(self.model.packets[pkt_id].frame)
                if tag in self.tags[port]:
                    self.error(f"port {port} packet {pkt_id}: tag {tag.hex()} repeats a waiting frame's")
                self.tags[port][tag] = pkt_id

    # parser output

    def _slot(self, slot):
        self.slots_seen += 1
        if slot.kind not in FRAME_SLOTS + (SLOT_CTRL, SLOT_SCRUB):
            self.error(f"slot of unknown kind {slot.kind}")
            return
        item = Item(slot)
        if slot.kind in FRAME_SLOTS:
            self._watch_load(slot)
            if self.tag is not None and slot.kind != SLOT_DROP:
                self.unresolved[(slot.port, slot.ts_ingress)] = item
        self.pending.append(item)
        self._advance()

    def _ready(self, item, settle=False):
        slot = item.slot
        if slot.kind == SLOT_SCRUB:
            if self.model.load_pending():
                return self._load_known()
            return settle or self.harness.cycle > self._last_read(slot)
        if slot.kind in FRAME_SLOTS and self.tag is not None and slot.kind != SLOT_DROP:
            return item.pkt_id is not None or item.unknown
        return True

    def _advance(self, flush=False, settle=False):
        while self.pending and (flush or self._ready(self.pending[0], settle)):
            item = self.pending.popleft()
            slot = item.slot
            if slot.kind in FRAME_SLOTS:
                self._packet_slot(item)
            elif slot.kind == SLOT_CTRL:
                self._ctrl_slot(slot)
            else:
                self.model.scrub_slot(slot.index, self._load_places(slot), slot.ts_pipe + 1)

        # a scrub slot held for its reads needs a wake-up, because no other event may come
        if self.pending and not flush:
            self._wake_for(self.pending[0])

    def _last_read(self, slot):
        """Cycle of the slot's last action read; a commit executed after it loads later."""
        return self.model.stages[-1].action_read(slot.cycle)

    def _wake_for(self, item):
        """Run the queue again once a scrub slot at its front has passed its last read."""
        if item.slot.kind != SLOT_SCRUB or self.model.load_pending():
            return
        cycle = self._last_read(item.slot) + 1
        if self.wake_cycle is None or self.wake_cycle > cycle:
            self.wake_cycle = cycle
            cocotb.start_soon(self._wake(cycle))

    async def _wake(self, cycle):
        await self.harness.cycles(max(cycle - self.harness.cycle, 1))
        if self.wake_cycle == cycle:
            self.wake_cycle = None
        self._advance()

    def _packet_slot(self, item):
        slot = item.slot
        waiting = self.model.waiting[slot.port]
        if self.tag is not None:
            pkt_id = self._identify(item)
            if pkt_id is None:
                return
            while waiting[0] != pkt_id:
                self._drop_at_port(slot.port, waiting[0])
        elif self.allow_buffer_drops:
            while waiting and len(self.model.packets[waiting[0]].frame) != slot.frame_len:
                self._drop_at_port(slot.port, waiting[0])
        if not waiting:
            self.error(f"packet slot of port {slot.port} (length {slot.frame_len}) with no good frame")
            return
        pkt = self.model.process(port=slot.port, epoch=slot.epoch, ts_ingress=slot.ts_ingress,
                                 ts_pipe=slot.ts_pipe)
        if self.tag is not None:
            self.tags[slot.port].pop(self.tag(pkt.frame), None)
        self.processed += 1
        if len(pkt.frame) != slot.frame_len:
            self.error(f"port {slot.port} packet {pkt.id}: slot length {slot.frame_len}, "
                       f"frame {len(pkt.frame)}")
        if pkt.meta.kind != slot.kind:
            self.error(f"port {slot.port} packet {pkt.id}: slot kind {slot.kind}, model {pkt.meta.kind}")
        self.expected[slot.port].append(pkt)
        self._match(slot.port)

    def _identify(self, item):
        """The waiting frame that a slot carried, by the tag of its egress frame.

        A drop token, or a slot whose egress frame never came or named no waiting frame, takes
        the oldest waiting frame that the model parses into a slot of the same kind.
        """
        slot = item.slot
        waiting = self.model.waiting[slot.port]
        if item.pkt_id is not None:
            if item.pkt_id in waiting:
                return item.pkt_id
            self.error(f"port {slot.port}: egress frame names packet {item.pkt_id}, which is not waiting "
                       "(sent twice or behind a later frame of its port)")
        config = self.model.config.parser(slot.epoch & 1)
        for pkt_id in waiting:
            frame = self.model.packets[pkt_id].frame
            if parse(config, frame, slot.port).kind == slot.kind:
                return pkt_id
        self.error(f"port {slot.port}: slot of kind {slot.kind} matches no waiting frame")
        return None

    def _drop_at_port(self, port, pkt_id):
        """A waiting frame that the port dropped for buffer space."""
        self.model.waiting[port].remove(pkt_id)
        pkt = self.model.packets.pop(pkt_id)
        if self.tag is not None:
            self.tags[port].pop(self.tag(pkt.frame), None)
        self.model.buffer_drop(port)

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

    # commit loads against scrub slots

    def _load_started(self, epoch):
        """The model executed a commit, so its load starts no earlier than now."""
        stacked = self.load is not None and self.load["answered"] is None
        self.load = {"new_bit": epoch & 1, "issued": self.harness.cycle, "answered": None,
                     "first_new": None, "stacked": stacked, "words": None, "ahead": None,
                     "written": None, "pulse": None}
        self.loads.append(self.load)

    def _counting(self, check):
        def counting(actual):
            self.answers += 1
            return check(actual)
        return counting

    def _write(self, write):
        """Descriptor words at CMD_DATA, four to a descriptor; the fourth of a commit times its load."""
        if write.address != regs.CMD_DATA:
            return
        self.cmd_words.append(write.data)
        if len(self.cmd_words) < 4:
            return
        words, self.cmd_words = self.cmd_words, []
        self.cmd_groups += 1
        load = self.load
        if load is None or load["written"] is not None or load["ahead"] is None:
            return
        if self.cmd_groups < load["ahead"] + 1:
            return
        load["written"] = write.cycle

        # Only a commit that finds the engine idle has a stated load cycle. Descriptors that
        # bypassed the model, or any not yet answered, may hold it in the command FIFO.
        if (self.cmd_groups == load["ahead"] + 1 and words == load["words"]
                and self.answers == load["ahead"]):
            load["pulse"] = write.cycle + LOAD_DELAY
        self._advance()

    def _settling(self, expect):
        """A control slot's response can be read while a scrub slot ahead of it still waits
        for its last read, which has then passed, so the queue is run up to the slot."""
        check = expect.check

        def settling(actual):
            if expect.response.status is None:
                self._advance(settle=True)
            return check(actual)
        return settling

    def _noting_answer(self, check):
        """The commit's response is read after its switch, which follows the load."""
        def noting(actual):
            if self.load is not None and self.load["answered"] is None:
                self.load["answered"] = self.harness.cycle
                self._advance()

                # the load is over, so errors planted from now on must find it applied
                if not any(item.slot.kind == SLOT_SCRUB for item in self.pending):
                    self.model.finish_load()
            return check(actual)
        return noting

    def _watch_load(self, slot):
        load = self.load
        if load is None or load["first_new"] is not None:
            return
        if slot.epoch & 1 == load["new_bit"]:
            load["first_new"] = slot.ts_ingress
            self._advance()

    def _load_known(self):
        """The open load has a pulse cycle, or its commit is queued and bounded."""
        load = self.load
        if load is None or load["pulse"] is not None or load["answered"] is not None:
            return True
        if load["written"] is None and load["ahead"] is not None:
            return False
        return load["first_new"] is not None

    def _load_places(self, slot):
        """Where each stage's read of the action copies falls against the open commit load.

        The stages are chained directly, so stage 0 takes the slot in the cycle in which the
        monitor sees it at the parser output.
        """
        load = self.load
        if load is None or not self.model.load_pending():
            return None
        if load["pulse"] is not None:
            reads = [st.action_read(slot.cycle) - load["pulse"] for st in self.model.stages]
            self.placements.append((load["pulse"], slot.index, reads))
            return self.model.scrub_places(slot.cycle, load["pulse"])
        return self._bounded_places(slot, load)

    def _bounded_places(self, slot, load):
        """Places of the reads against a queued commit's load, in block cycles.

        The load pulse comes no earlier than the commit's execution, and its 258 busy cycles
        end before the first admission of the new epoch and before the commit's response is
        read. The last admission of the old epoch bounds nothing, because the parser may admit
        old-epoch frames while the stages load.
        """
        if load["stacked"]:
            self.error(f"scrub slot {slot.index} during a commit pushed behind another unanswered "
                       "one, whose loads the scoreboard cannot place")
        offset = slot.cycle - slot.ts_pipe
        earliest = load["issued"] - offset - 2
        ends = []
        if load["first_new"] is not None:
            ends.append(load["first_new"])
        if load["answered"] is not None:
            ends.append(load["answered"] - offset)
        latest = min(ends) - LOAD_CYCLES if ends else None
        places = []
        for stage, st in enumerate(self.model.stages):
            read = st.action_read(slot.ts_pipe + 1)
            first, last = read - READ_DOUBT, read + READ_DOUBT + 2 * stage
            where = set()
            if latest is None or first <= latest:
                where.add(LOAD_BEFORE)
            if last >= earliest + 1 and (latest is None or first <= latest + LOAD_CYCLES):
                where.add(LOAD_INSIDE)
            if last >= earliest + LOAD_CYCLES + 1:
                where.add(LOAD_AFTER)
            places.append(where)
        return places

    # egress

    def _frame(self, frame):
        lane = frame.lane
        if self.tag is not None:
            item = self.unresolved.pop((lane, frame.user["ts_ingress"]), None)
            if item is None:
                self.error(f"lane {lane}: frame with ts_ingress {frame.user['ts_ingress']} that left "
                           "the parser as no waiting packet slot")
                return
            item.pkt_id = self.tags[lane].get(self.tag(frame.data))
            if item.pkt_id is None:
                item.unknown = True
                self.error(f"lane {lane}: frame with tag {self.tag(frame.data).hex()}, which no waiting "
                           "frame of its port carries")
        self.arrived[lane].append(frame)
        self._advance()
        self._match(lane)

    def _match(self, lane):
        queue = self.expected[lane]
        arrived = self.arrived[lane]
        while arrived:
            while queue and not queue[0].egress.sent:
                queue.popleft()
            if not queue:
                return
            self._compare(lane, queue.popleft(), arrived.popleft())

    def _compare(self, lane, pkt, frame):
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
        Slots still queued then run through the model, and egress frames still unmatched are
        reported.
        """
        for source in self.sources:
            await source.wait_idle()
        start = last_change = self.harness.cycle
        progress = None
        while True:
            await FallingEdge(self.harness.dut.clk)
            waiting, unsent = self.outstanding()
            if waiting == 0 and unsent == 0 and not self.pending:
                break
            now = (self.slots_seen, sum(len(q) for q in self.arrived) + sum(self.received))
            if now != progress:
                progress, last_change = now, self.harness.cycle
            if self.harness.cycle - last_change > quiet or self.harness.cycle - start > limit:
                self._advance(flush=True)
                waiting, unsent = self.outstanding()
                if not self.allow_buffer_drops or unsent:
                    self.error(f"drain: {waiting} frames never reached the parser output, "
                               f"{unsent} expected egress frames missing")
                break
        for lane, arrived in enumerate(self.arrived):
            if arrived:
                self.error(f"lane {lane}: {len(arrived)} frames that the model does not send")
                arrived.clear()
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
                self._drop_at_port(port, waiting[0])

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
            if not self.model.ecc.admits(*counts):
                self.error(f"ECC_SBE, ECC_DBE = {counts}, model {self.model.ecc.range()}")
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
        for queue in self.expected + self.arrived:
            queue.clear()
        self.pending.clear()
        self.unresolved.clear()
        for tags in self.tags:
            tags.clear()
        self.load = None
        self.descriptors = 0
        self.answers = 0
        self.cmd_words = []
        self.cmd_groups = 0
        self.wake_cycle = None
        self.eop_cycle.clear()
        self.received = [0] * 4
        self.last_stamp = [None] * 4

    def assert_clean(self):
        assert not self.errors, "\n".join(self.errors)
