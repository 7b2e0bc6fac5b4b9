from collections import deque
from dataclasses import dataclass, field

from . import ecc
from . import encoder as enc
from . import phv as P
from .calls import Firmware
from .ecc import EccCounts
from .controller import CTRL_SLOT_OPS, Controller
from .deparser import DeparserConfig, Egress, deparse
from .ingress import PortIngress, frame_to_beats
from .parser import GLOBAL_RESET, ParserConfig, parse
from . import stage as S
from .deparser import NUM_TX_DROP
from .ingress import NUM_RX_DROP, RX_BUF_FULL
from .stage import Stage, StageConfig

EPOCH_MASK = 0xFFFF

# where a scrub read falls against a commit load
LOAD_BEFORE = "before"
LOAD_INSIDE = "inside"
LOAD_AFTER = "after"
NUM_PORTS = 4

# busy cycles of a commit load, from the cycle after its pulse
LOAD_CYCLES = 258

CTRL_OPS = {
    enc.OP_TCAM_WRITE: S.CTRL_TCAM_WRITE,
    enc.OP_REG_READ: S.CTRL_REG_READ,
    enc.OP_REG_WRITE: S.CTRL_REG_WRITE,
    enc.OP_COUNTER_READ: S.CTRL_CNT_READ,
    enc.OP_METER_CFG: S.CTRL_METER_CFG,
    enc.OP_METER_READ: S.CTRL_METER_READ,
}

STAGE_KEYS = {
    enc.CFG_XBAR_SELECT: "xbar",
    enc.CFG_HASH_CFG: "hash",
    enc.CFG_STAGE_POLICY: "policy",
    enc.CFG_ACTION_WORD: "action",
    enc.CFG_SALU_PROGRAM: "salu",
}


@dataclass
class Expect:
    """Expected response of one descriptor; `allowed` lists statuses the timing can also give.

    With `allowed_when` set, the statuses in `allowed` are accepted only while it returns
    true, because what allows them may still happen between the call and the response.
    """
    response: enc.Response
    allowed: set = None
    moves_max: int = 0
    undo: object = None
    allowed_when: object = None

    def check(self, actual):
        want = self.response
        if actual.opcode != want.opcode or actual.tag != want.tag:
            return False
        if want.status is None:
            return False
        if actual.status == want.status and self.moves_max and want.status == enc.ST_OK:
            return actual.moves <= self.moves_max and actual.data == want.data
        if actual.status == want.status:
            return actual.moves == want.moves and actual.data == want.data
        if self.allowed and actual.status in self.allowed:
            if self.allowed_when is not None and not self.allowed_when():
                return False
            return actual.moves == 0 and actual.data == 0
        return False

    def accept(self, actual):
        """Bring the model in line with an allowed alternative outcome."""
        if actual.status != self.response.status and self.undo is not None:
            self.undo()
            self.undo = None


@dataclass
class Call:
    descriptors: list
    expects: list

    @property
    def expect(self):
        return self.expects[-1]

    @property
    def response(self):
        return self.expects[-1].response

    @property
    def status(self):
        return self.expects[-1].response.status

    @property
    def data(self):
        return self.expects[-1].response.data


@dataclass
class Drain:
    """Packets of the epoch that a commit replaced, processed after the commit."""
    old_bit: int
    packets: int = 0


@dataclass
class Packet:
    id: int
    port: int
    frame: bytes
    epoch: int = None
    ts_ingress: int = 0
    ts_pipe: int = 0
    egress: Egress = None
    phv: P.Phv = None
    meta: P.Meta = None
    hidden_writes: bool = False
    trace: list = field(default_factory=list)


class Config:
    """Shadow copy and two banks of every epoch-banked target."""

    def __init__(self):
        self.shadow = {}
        self.banks = [{}, {}]
        self._views = [{}, {}]
        self.shadow[(enc.CFG_PARSE_GLOBAL, 0, 0)] = GLOBAL_RESET
        self.banks = [dict(self.shadow), dict(self.shadow)]

    def write(self, target, stage, index, entry):
        self.shadow[(target, stage, index)] = entry

    def load(self, bank):
        previous = (self.banks[bank], self._views[bank])
        self.banks[bank] = dict(self.shadow)
        self._views[bank] = {}
        return previous

    def restore(self, bank, previous):
        self.banks[bank], self._views[bank] = previous

    def _entries(self, bank, target, stage=0):
        return {i: e for (t, s, i), e in self.banks[bank].items() if t == target and s == stage}

    def parser(self, bank):
        views = self._views[bank]
        if "parser" not in views:
            views["parser"] = ParserConfig(self._entries(bank, enc.CFG_PARSE_ENTRY),
                                           self._entries(bank, enc.CFG_PARSE_POLICY),
                                           self._entries(bank, enc.CFG_PARSE_GLOBAL).get(0, 0))
        return views["parser"]

    def deparser(self, bank):
        views = self._views[bank]
        if "deparser" not in views:
            entries = self._entries(bank, enc.CFG_DEPARSE_HDR_ID)
            entries["global"] = self._entries(bank, enc.CFG_DEPARSE_GLOBAL).get(0, 0)
            views["deparser"] = DeparserConfig(entries)
        return views["deparser"]

    def stage(self, bank, number):
        views = self._views[bank]
        if ("stage", number) not in views:
            entries = {}
            for (t, s, i), e in self.banks[bank].items():
                if s == number and t in STAGE_KEYS:
                    entries[(STAGE_KEYS[t], i)] = e
            views[("stage", number)] = StageConfig(entries)
        return views[("stage", number)]


def hidden_writes(deparser_cfg, parsed, final, meta):
    """An action changed an image byte that is not emitted but that a checksum still counts.

    The L4 region sums and the IPv4 header checksum leave out the bytes that are not sent,
    while the IHL byte and the address sum of an L4 checksum are read whether or not they are.
    """
    counted = set()
    for record in meta.csum:
        if record.ip_kind == 1:
            counted.add(record.ip_off)
        if record.l4_kind and record.ip_kind:
            first, size = (12, 8) if record.ip_kind == 1 else (8, 32)
            counted.update(range(record.ip_off + first, record.ip_off + first + size))
    return any(parsed[k] != final[k] and not meta.hdr_valid >> deparser_cfg.hdr_id[k] & 1
               for k in counted if k < P.IMAGE_BYTES)


def load_place(read, pulse):
    """Where an action-copy read in cycle `read` falls against a load pulse in cycle `pulse`.

    The stage is busy from the cycle after the pulse, so a read in the pulse cycle still
    sees the shadow and both banks.
    """
    if read <= pulse:
        return LOAD_BEFORE
    if read <= pulse + LOAD_CYCLES:
        return LOAD_INSIDE
    return LOAD_AFTER


class Model:
    """Transaction-level model of the whole block."""

    def __init__(self, num_stages=8, exact_depth=1024, tcam_entries=128, salu_depth=4096):
        self.num_stages = num_stages
        # with timed loads a commit leaves its bank load open until finish_load, so that
        # scrub slots around the load can be placed before, inside or after it
        self.timed_loads = False
        self.exact_depth = exact_depth
        self.tcam_entries = tcam_entries
        self.salu_depth = salu_depth
        self.reset()

    def reset(self):
        self.config = Config()
        self.stages = [Stage(s, self.exact_depth, self.tcam_entries, self.salu_depth)
                       for s in range(self.num_stages)]
        self.epoch = 0
        self.controller = Controller(self)
        self.ports = [PortIngress() for _ in range(NUM_PORTS)]
        self.rx_drops = [[0] * NUM_RX_DROP for _ in range(NUM_PORTS)]
        self.perr_counts = [0] * (P.PERR_MISS + 1)
        self.tx_drops = [[0] * NUM_TX_DROP for _ in range(NUM_PORTS)]
        self.waiting = [deque() for _ in range(NUM_PORTS)]
        self.packets = {}
        self.egress = [[] for _ in range(NUM_PORTS)]
        self.next_id = 0
        self.deferred = False
        self.pending_ctrl = deque()
        self.drains = []
        self.trace = False
        self.now = 0
        self.ecc = EccCounts()
        self.loading = [None] * self.num_stages
        self.applied = [False] * self.num_stages
        self.fw = Firmware(self.call)

    # controller backend

    def commit_in_progress(self):
        return False

    def cfg_write(self, target, stage, index, entry):
        per_stage = enc.CFG_TARGETS[target][0]
        self.config.write(target, stage if per_stage else 0, index, entry)

    def commit(self):
        self.finish_load()
        self.drains = self.drains[-1:] + [Drain(self.epoch & 1)]
        self.epoch = (self.epoch + 1) & EPOCH_MASK
        self._replaced = self.config.load(self.epoch & 1)
        self.loading = [1 + (self.epoch & 1)] * self.num_stages
        self.applied = [False] * self.num_stages
        if not self.timed_loads:
            self.finish_load()
        return self.epoch

    def finish_load(self, stages=None):
        """The commit load of each stage in stages (all if None) has ended."""
        for number in range(self.num_stages) if stages is None else stages:
            self.apply_load(number)
            self.loading[number] = None

    def apply_load(self, number):
        """The action words of the open load reach the bank copy of one stage.

        The load corrects a single-bit error of a shadow word and keeps an uncorrectable one
        uncorrectable in the bank. The load stays open, so that a later scrub read can still
        fall inside it.
        """
        bank = self.loading[number]
        if bank is None or self.applied[number]:
            return
        self.applied[number] = True
        kinds = self.stages[number].faults.kind
        for word in range(S.ACTION_WORDS):
            kind = kinds.get((ecc.ACTION, ecc.action_index(0, word)))
            if kind == ecc.DBE:
                kinds[(ecc.ACTION, ecc.action_index(bank, word))] = kind
            else:
                kinds.pop((ecc.ACTION, ecc.action_index(bank, word)), None)

    def load_pending(self):
        return any(bank is not None for bank in self.loading)

    def exact_insert(self, stage, key, action, data):
        status, self._insert_allowed, self._insert_moves = self.stages[stage].exact.insert(key, action, data)
        self._insert_key = (stage, key)
        return status, 0

    def exact_delete(self, stage, key):
        return self.stages[stage].exact.delete(key)

    def exact_seed(self, stage, seed_a, seed_b):
        return self.stages[stage].exact.seed(seed_a, seed_b)

    def ctrl_slot(self, opcode, stage, array, index, clear, operand):
        op_code = CTRL_OPS[opcode]
        if self.deferred:
            self.pending_ctrl.append((stage, op_code, array, index, clear, operand))
            return None, 0
        result = self.stages[stage].control(op_code, array, index, clear, operand, self.now)
        self.ecc.record(self.stages[stage].faults.take_events())
        return result

    # firmware calls

    def execute(self, descriptors):
        """Run descriptors and return one Expect per descriptor."""
        out = []
        for d in descriptors:
            self._insert_allowed = None
            self._insert_moves = 0
            words = d.words() if hasattr(d, "words") else list(d)
            before, drain = self.epoch, self.drains[-1] if self.drains else None
            rsp = self.controller.execute(words)
            expect = Expect(rsp)
            if rsp.opcode == enc.OP_EXACT_INSERT and self._insert_allowed is not None and rsp.status == enc.ST_OK:
                expect.allowed = self._insert_allowed - {enc.ST_OK}
                expect.moves_max = self._insert_moves
                stage, key = self._insert_key
                expect.undo = lambda st=stage, k=key: self.stages[st].exact.undo_insert(k)
            # The block may still be draining the previous commit only if packets of the
            # epoch that it replaced came out of the parser after it. Those can follow
            # this call when descriptors are pushed back to back, so they are counted
            # until the response is checked.
            if rsp.opcode == enc.OP_COMMIT and rsp.status == enc.ST_OK and drain is not None:
                expect.allowed = {enc.ST_BUSY}
                expect.allowed_when = lambda d=drain: d.packets > 0
                expect.undo = lambda b=before, old=self._replaced: self._undo_commit(b, old)
            if self.deferred and rsp.opcode in CTRL_SLOT_OPS and rsp.status is None:
                self.pending_ctrl[-1] = self.pending_ctrl[-1] + (expect,)
            out.append(expect)
        return out

    def _undo_commit(self, before, replaced):
        self.config.restore((before + 1) & 1, replaced)
        self.epoch = before
        self.drains.pop()
        self.loading = [None] * self.num_stages

    def call(self, descriptors):
        """Run the descriptors of one firmware call and return a Call."""
        return Call(list(descriptors), self.execute(descriptors))

    # packets

    def ingress_beats(self, port, beats):
        """Feed AXI4-Stream beats of one port; good frames are queued and their ids returned."""
        ids = []
        for kind, value in self.ports[port].feed_all(beats):
            if kind == "drop":
                self.rx_drops[port][value] += 1
            else:
                ids.append(self.submit(port, value))
        return ids

    def ingress_frame(self, port, frame, err=False):
        return self.ingress_beats(port, frame_to_beats(frame, err))

    def submit(self, port, frame):
        pkt = Packet(self.next_id, port, bytes(frame))
        self.next_id += 1
        self.packets[pkt.id] = pkt
        self.waiting[port].append(pkt.id)
        return pkt.id

    def buffer_drop(self, port):
        self.rx_drops[port][RX_BUF_FULL] += 1

    def process(self, pkt_id=None, port=None, epoch=None, ts_ingress=None, ts_pipe=None):
        """Run one packet through parser, stages and deparser now, in pipeline order."""
        if pkt_id is None:
            pkt_id = self.waiting[port][0]
        pkt = self.packets[pkt_id]
        queue = self.waiting[pkt.port]
        if not queue or queue[0] != pkt_id:
            raise ValueError("packet %d is not the oldest waiting packet of port %d" % (pkt_id, pkt.port))
        queue.popleft()
        pkt.epoch = (self.epoch if epoch is None else epoch) & 1
        if pkt.epoch == self.epoch & 1:
            self.finish_load()
        if ts_ingress is not None:
            pkt.ts_ingress = ts_ingress
        if ts_pipe is not None:
            pkt.ts_pipe = ts_pipe
        for drain in self.drains:
            drain.packets += pkt.epoch == drain.old_bit

        bank = pkt.epoch
        deparser_cfg = self.config.deparser(bank)
        result = parse(self.config.parser(bank), pkt.frame, pkt.port, pkt.ts_ingress, pkt.epoch,
                       hdr_id=deparser_cfg.hdr_id)
        meta, phv = result.meta, result.phv
        meta.ts_pipe = pkt.ts_pipe
        if result.perr != P.PERR_NONE:
            self.perr_counts[result.perr] += 1
        if meta.kind == P.SLOT_PKT:
            for st in self.stages:
                if self.trace:
                    st.trace = pkt.trace
                phv = st.process(self.config.stage(bank, st.number), phv, meta)
                st.trace = None
                self.ecc.record(st.faults.take_events())
        pkt.phv, pkt.meta = phv, meta
        pkt.egress = deparse(deparser_cfg, meta.kind, phv, meta, pkt.frame)
        pkt.hidden_writes = hidden_writes(deparser_cfg, result.phv.image(), phv.image(), meta)
        if not pkt.egress.sent:
            self.tx_drops[pkt.port][pkt.egress.drop] += 1
        self.egress[pkt.port].append(pkt.id)
        return pkt

    def packet(self, port, frame, **kwargs):
        """Submit and process one good frame at once."""
        return self.process(self.submit(port, frame), **kwargs)

    def control_slot(self, ts_pipe=0):
        """Execute the oldest deferred control slot in its pipeline position."""
        stage, op_code, array, index, clear, operand, expect = self.pending_ctrl.popleft()
        status, data = self.stages[stage].control(op_code, array, index, clear, operand, ts_pipe)
        self.ecc.record(self.stages[stage].faults.take_events())
        expect.response.status = status
        expect.response.data = data if status == enc.ST_OK else 0
        return expect

    def scrub_places(self, cycle, pulse):
        """Where each stage's action read falls against a load pulse, for a scrub slot that
        stage 0 takes in `cycle`; the stages are chained directly."""
        return [load_place(st.action_read(cycle), pulse) for st in self.stages]

    def scrub_slot(self, index, load=None, cycle=None):
        """A scrub slot at its place in the pipeline order, leaving the parser in `cycle`.

        load gives, for each stage, where its read of the action copies falls against the
        open commit load: LOAD_BEFORE, LOAD_INSIDE, LOAD_AFTER (see scrub_places), or a set
        of two of them when the load cycle is not known. Without it the load is taken as
        finished. While a load runs, neither the shadow nor the bank being loaded is read.
        """
        for st in self.stages:
            bank = self.loading[st.number]
            where = LOAD_AFTER if load is None or bank is None else load[st.number]
            where = {where} if isinstance(where, str) else set(where)
            # a read that may still fall inside leaves the load open for the slots behind it
            if where == {LOAD_AFTER}:
                self.finish_load([st.number])
            elif LOAD_AFTER in where:
                self.apply_load(st.number)
            if where == {LOAD_INSIDE}:
                st.scrub(index, skip=(0, bank), cycle=cycle)
            elif LOAD_INSIDE in where:
                st.scrub(index, maybe=(0, bank), cycle=cycle)
            else:
                st.scrub(index, cycle=cycle)
            self.ecc.record(st.faults.take_events())

    def run(self, order):
        """Process a whole pipeline order: packet ids, dicts with id and time stamps, or 'ctrl'."""
        results = []
        for item in order:
            if item == "ctrl":
                results.append(self.control_slot())
            elif isinstance(item, dict):
                item = dict(item)
                if item.pop("kind", None) == "ctrl":
                    results.append(self.control_slot(item.get("ts_pipe", 0)))
                else:
                    results.append(self.process(**item))
            else:
                results.append(self.process(item))
        return results

    def expected_egress(self, port):
        """Egress of one lane in order: sent frames and drops."""
        return [self.packets[i].egress for i in self.egress[port]]

    def reg(self, stage, array, index):
        return self.stages[stage].regs[array].get(index, 0)

    def counter(self, stage, index):
        return self.stages[stage].counters.get(index, (0, 0))
