"""Cycle-level driver, lookup checker and backdoor for the lgs_exact testbench."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Timer

from exact_model import (
    CODE_W,
    ENTRY_W,
    MAX_MOVES,
    NUM_WAYS,
    ST_DUP,
    ST_ECC_ERROR,
    ST_MISSING,
    ST_OK,
    STASH_ENTRIES,
    ExactModel,
    unpack_entry,
)

CLK_NS = 2
STAGE = 5
EVT_W = 21
EVT_PORTS = 2 * NUM_WAYS
# a repair write is reported this many cycles after it
REPAIR_EVENT_DEPTH = 3
INSERT_BOUND = 64
RSP_WATCHDOG = 200
LATENCY = 4
ENG_IDLE = 1
ENG_WRITE = 10
QUIET_WATCHDOG = 4000

# after: the result once the insert in progress on the same key has taken effect
Pending = collections.namedtuple("Pending", "cycle key hit action data dbe check after")


class Request:
    def __init__(self, op, key, action, data):
        self.op = op
        self.key = key
        self.action = action
        self.data = data
        self.present = None
        self.accepted = None
        self.stash_busy = False
        self.done = Event()
        self.status = None
        self.moves = None
        self.latency = None


class ExactBench:
    def __init__(self, dut, depth, seed):
        self.dut = dut
        self.depth = depth
        self.rng = random.Random(seed)
        self.model = ExactModel(depth)
        self.cycle = 0
        self.running = False
        self.errors = []
        self.lookups_on = True
        self.directed = None
        self.focus = []
        self.focus_rate = 0.8
        # follow the stash contents with the focus list
        self.focus_stash = False
        self.stash_seen = set()
        self.presented = collections.Counter()
        self.lookups = collections.deque()
        self.lookup_count = 0
        self.hot_lookups = 0
        self.cur = None
        self.queue = collections.deque()
        self.scrub = None
        self.scrub_every = 0
        self.scrub_next = None
        self.deferred = 0
        self.repaired = 0
        self.watch_writes = False
        self.engine_writes = {}
        self.events = []
        self.repair_events = []
        self.idx_bits = (self.depth - 1).bit_length()
        self.hot = []
        self.recent = collections.deque(maxlen=4)
        self.max_latency = 0
        self.latencies = collections.Counter()
        self.moves = collections.Counter()
        # slot -> "sbe" | "dbe", and key -> slot or "stash", while errors are injected
        self.corrupt = {}
        self.placement = {}
        self.mems = [dut.g_way[w].u_ram.mem_q for w in range(NUM_WAYS)]

    # clock, reset, main loop

    async def start(self):
        self.dut.clk_i.value = 0
        self.dut.rst_ni.value = 0
        self._idle_inputs()
        await Timer(1, unit="ns")
        Clock(self.dut.clk_i, CLK_NS, unit="ns").start()
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
        cocotb.start_soon(self._loop())
        await self.release_reset()

    async def release_reset(self):
        self.dut.rst_ni.value = 1
        cycles = 0
        while True:
            await FallingEdge(self.dut.clk_i)
            cycles += 1
            if int(self.dut.init_done_o.value):
                break
            if int(self.dut.tbl_req_ready_o.value):
                self.errors.append("ready before init_done")
            if cycles > self.depth + 16:
                raise AssertionError("sweep did not finish")
        self.sweep_cycles = cycles
        self.running = True
        return cycles

    async def reset(self, cycles=3):
        """Assert reset in the middle of whatever is running."""
        self.running = False
        self._idle_inputs()
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.model.reset()
        self.lookups.clear()
        self.hot = []
        self.recent.clear()
        if self.cur is not None:
            self.cur.status = None
            self.cur.done.set()
        self.cur = None
        self.scrub = None
        self.scrub_next = None
        return await self.release_reset()

    def _idle_inputs(self):
        d = self.dut
        d.stage_i.value = STAGE
        d.lkp_valid_i.value = 0
        d.lkp_key_i.value = 0
        d.lkp_crc_a_i.value = 0
        d.lkp_crc_b_i.value = 0
        d.tbl_req_valid_i.value = 0
        d.tbl_req_i.value = 0
        d.scrub_valid_i.value = 0
        d.scrub_index_i.value = 0

    async def _loop(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            if not self.running:
                continue
            self.cycle += 1
            self._outputs()
            self._drive_table()
            scrubbing = self._drive_scrub()
            self._drive_lookup(scrubbing)

    async def cycles(self, n):
        for _ in range(n):
            await FallingEdge(self.dut.clk_i)

    def check(self):
        assert not self.errors, "; ".join(self.errors[:10])

    # outputs of the current cycle

    def _outputs(self):
        d = self.dut
        rsp = int(d.tbl_rsp_o.value)
        if (rsp >> 8) & 1:
            self._response((rsp >> 4) & 0xF, rsp & 0xF)

        if int(d.res_valid_o.value):
            if not self.lookups:
                self.errors.append(f"cycle {self.cycle}: result without lookup")
            else:
                exp = self.lookups.popleft()
                self._compare(exp)
        elif self.lookups and self.lookups[0].cycle <= self.cycle - LATENCY:
            self.errors.append(f"cycle {self.cycle}: missing result")
            self.lookups.popleft()

        # one event per port, lookup and scrub reads on 0 to 3, engine reads on 4 to 7
        evts = int(d.ecc_evt_o.value)
        for port in range(EVT_PORTS):
            evt = (evts >> (EVT_W * port)) & ((1 << EVT_W) - 1)
            if (evt >> 20) & 1:
                self.events.append(
                    (self.cycle, (evt >> 19) & 1, (evt >> 16) & 7, evt & 0xFFFF, port))
                if port % NUM_WAYS != (evt >> 12) & 3:
                    self.errors.append(f"cycle {self.cycle}: event of way {(evt >> 12) & 3} on port {port}")

        # corrections that met the engine on port b, and their repairs
        defer = int(d.u_fix.defer.value)
        if defer:
            self.deferred += bin(defer).count("1")
        repair = int(d.u_fix.rep_write.value)
        if repair:
            self.repaired += bin(repair).count("1")
        reported = int(d.u_fix.rep_evt_q.value) >> (NUM_WAYS * (REPAIR_EVENT_DEPTH - 1))
        if reported:
            slots = int(d.u_fix.rep_evt_slot_q.value) >> (NUM_WAYS * self.idx_bits * (REPAIR_EVENT_DEPTH - 1))
            for w in range(NUM_WAYS):
                if (reported >> w) & 1:
                    self.repair_events.append((w, (slots >> (self.idx_bits * w)) & (self.depth - 1)))
        if self.watch_writes:
            writes = int(d.eng_req.value) & int(d.eng_we.value)
            if writes:
                addr = int(d.eng_addr.value)
                bits = (self.depth - 1).bit_length()
                for w in range(NUM_WAYS):
                    if (writes >> w) & 1:
                        slot = (addr >> (bits * w)) & (self.depth - 1)
                        self.engine_writes.setdefault((w, slot), self.cycle)

        self._track_moves()

    def _response(self, status, moves):
        req = self.cur
        if req is None or req.accepted is None:
            self.errors.append(f"cycle {self.cycle}: response without request")
            return
        allowed = self.model.allowed(req.op, req.key)
        if self.corrupt:
            allowed = allowed | {ST_ECC_ERROR}
        if status not in allowed:
            self.errors.append(
                f"cycle {self.cycle}: op {req.op} key {req.key:#x} status {status}, expected {allowed}")
        if moves > MAX_MOVES or (moves and (req.op != 0 or status != 0)):
            self.errors.append(f"cycle {self.cycle}: moves {moves} with op {req.op} status {status}")
        latency = self.cycle - req.present
        if req.op == 0 and latency > INSERT_BOUND:
            self.errors.append(f"cycle {self.cycle}: insert took {latency} cycles")
        if req.op == 0:
            self.max_latency = max(self.max_latency, latency)
            self.latencies[latency] += 1
            if status == 0:
                self.moves[moves] += 1
        service = self.cycle - req.accepted
        if not self._service_ok(req.op, status, moves, service, req.stash_busy):
            self.errors.append(
                f"cycle {self.cycle}: op {req.op} status {status} moves {moves} took {service} cycles")
        self.model.apply(req.op, req.key, req.action, req.data, status)
        req.status = status
        req.moves = moves
        req.latency = latency
        self.cur = None
        req.done.set()

    @staticmethod
    def _service_ok(op, status, moves, service, stash_busy):
        """Response times after acceptance, from the latency table of the format document.

        An insert that finds keys in the stash may search for one of them before it answers,
        and then takes at most as long as an insert with the most moves.
        """
        if op not in (0, 1):
            return service == 1
        if status in (ST_DUP, ST_MISSING):
            return service == 6
        if op == 1:
            return service in (6, 7)
        if status == ST_ECC_ERROR:
            return service == 6 or service <= 41
        if status == ST_OK and stash_busy:
            return (7 if moves == 0 else 4 + 6 * moves) <= service <= 4 + 6 * MAX_MOVES
        if status == ST_OK and moves:
            return service == 4 + 6 * moves
        if status == ST_OK:
            return service == 7 or 8 <= service <= 43
        return service <= 43

    def _compare(self, exp):
        d = self.dut
        if exp.cycle != self.cycle - LATENCY:
            self.errors.append(f"cycle {self.cycle}: result of cycle {exp.cycle}")
        if not exp.check:
            return
        got = (int(d.res_hit_o.value), int(d.res_dbe_o.value))
        if exp.after is not None and got == (exp.after[0], exp.after[3]):
            exp = exp._replace(hit=exp.after[0], action=exp.after[1], data=exp.after[2])
        if got != (exp.hit, exp.dbe):
            self.errors.append(
                f"cycle {exp.cycle}: lookup {exp.key:#x} hit/dbe {got}, expected {(exp.hit, exp.dbe)}")
            return
        if exp.hit:
            got = (int(d.res_action_o.value), int(d.res_data_o.value))
            if got != (exp.action, exp.data):
                self.errors.append(f"cycle {exp.cycle}: lookup {exp.key:#x} action/data {got}")

    def _track_moves(self):
        """Keys of the path being written, so that lookups hit them at the moment they move."""
        eng = self.dut.u_engine
        if int(eng.state_q.value) != ENG_WRITE:
            self.hot = []
            return
        if not self.hot:
            moves = int(eng.u_path.moves_q.value)
            entries = int(eng.u_path.path_entry_q.value)
            mask = (1 << ENTRY_W) - 1
            self.hot = [unpack_entry((entries >> (ENTRY_W * i)) & mask)["key"] for i in range(moves)]
        we = int(self.dut.b_we.value)
        wdata = int(self.dut.b_wdata.value)
        for w in range(NUM_WAYS):
            if (we >> w) & 1:
                entry = unpack_entry((wdata >> (CODE_W * w)) & ((1 << CODE_W) - 1))
                if entry["valid"]:
                    self.recent.append(entry["key"])

    # inputs of the current cycle

    def _drive_table(self):
        d = self.dut
        if self.cur is None and self.queue:
            self.cur = self.queue.popleft()
        req = self.cur
        if req is None or req.accepted is not None:
            d.tbl_req_valid_i.value = 0
            if req is not None and self.cycle - req.present > RSP_WATCHDOG:
                self.errors.append(f"cycle {self.cycle}: no response")
                req.done.set()
                self.cur = None
            return
        if req.present is None:
            req.present = self.cycle
        payload = (req.op << 168) | (req.key << 40) | (req.action << 32) | req.data
        d.tbl_req_i.value = payload
        d.tbl_req_valid_i.value = 1
        if int(d.tbl_req_ready_o.value):
            req.accepted = self.cycle
            req.stash_busy = int(self.dut.u_engine.u_stash.valid_q.value) != 0

    def _drive_scrub(self):
        """A scrub slot takes the cycle of a lookup, as in the stage."""
        d = self.dut
        if self.scrub is None and self.scrub_next is not None:
            self.scrub = self.scrub_next
            self.scrub_next = (self.scrub_next + 1) & 0x3FFF
        if self.scrub is None and self.scrub_every and self.cycle % self.scrub_every == 0:
            self.scrub = self.rng.getrandbits(16)
        if self.scrub is not None:
            d.scrub_valid_i.value = 1
            d.scrub_index_i.value = self.scrub
            self.scrub = None
            return True
        d.scrub_valid_i.value = 0
        return False

    def _pick_key(self):
        r = self.rng.random()
        keys = self.model.keys
        if self.hot and r < 0.5:
            self.hot_lookups += 1
            return self.rng.choice(self.hot)
        if self.focus_stash and self.cycle % 8 == 0:
            self.focus = [e["key"] for e in self.stash()]
            self.stash_seen.update(self.focus)
        focus = [k for k in self.focus if k in keys]
        if focus and r < self.focus_rate:
            return self.rng.choice(focus)
        if self.recent and r < 0.6:
            return self.rng.choice(list(self.recent))
        if self.cur is not None and r < 0.7:
            return self.cur.key
        if keys and r < 0.9:
            return self.rng.choice(self.key_list())
        return self.rng.getrandbits(128)

    def key_list(self):
        if getattr(self, "_key_cache_version", -1) != self.model.version:
            self._key_cache = list(self.model.keys)
            self._key_cache_version = self.model.version
        return self._key_cache

    def expected(self, key):
        hit, action, data = self.model.lookup(key)
        if not self.corrupt:
            return hit, action, data, 0
        where = self.placement.get(key)
        if hit and where is not None and self.corrupt.get(where) != "dbe":
            return hit, action, data, 0
        cands = list(enumerate(self.model.slots(key)))
        if any(self.corrupt.get(c) == "dbe" for c in cands):
            return 0, 0, 0, 1
        return hit, action, data, 0

    def _drive_lookup(self, scrubbing):
        d = self.dut
        if scrubbing:
            d.lkp_valid_i.value = 0
            return
        if self.directed is not None:
            self.present_lookup(self.directed)
            self.directed = None
            return
        if not self.lookups_on:
            d.lkp_valid_i.value = 0
            return
        key = self._pick_key()
        self.present_lookup(key)

    def present_lookup(self, key, check=True):
        d = self.dut
        crc_a, crc_b = self.model.crc_pair(key)
        d.lkp_valid_i.value = 1
        d.lkp_key_i.value = key
        d.lkp_crc_a_i.value = crc_a
        d.lkp_crc_b_i.value = crc_b
        hit, action, data, dbe = self.expected(key)
        self.lookups.append(Pending(self.cycle, key, hit, action, data, dbe, check, self._after(key)))
        self.lookup_count += 1
        self.presented[key] += 1

    def _after(self, key):
        """An insert with a drain chained to it installs its key before it answers."""
        req = self.cur
        if req is None or req.accepted is None or req.key != key or self.corrupt:
            return None
        if req.op == 0 and req.stash_busy and key not in self.model.keys:
            return 1, req.action, req.data, 0
        return None

    async def lookup_once(self, key):
        """One lookup with the random stream stopped; returns (hit, dbe, action, data, events)."""
        was_on = self.lookups_on
        self.lookups_on = False
        await self.drain()
        first_event = len(self.events)
        self.directed = key
        for _ in range(LATENCY + 3):
            await FallingEdge(self.dut.clk_i)
        self.lookups_on = was_on
        return self.events[first_event:]

    async def drain(self):
        for _ in range(LATENCY + 2):
            await FallingEdge(self.dut.clk_i)

    # table operations

    async def op(self, op, key, action=0, data=0):
        req = Request(op, key, action, data)
        self.queue.append(req)
        await req.done.wait()
        return req

    async def insert(self, key, action, data):
        return await self.op(0, key, action, data)

    async def delete(self, key):
        return await self.op(1, key)

    async def seed(self, seed_a, seed_b):
        return await self.op(2, (seed_b << 32) | seed_a)

    async def scrub_step(self, index):
        self.scrub = index
        await self.cycles(12)

    # backdoor

    def mem_read(self, way, slot):
        return int(self.mems[way][slot].value)

    def mem_write(self, way, slot, word):
        self.mems[way][slot].value = word

    async def flip(self, way, slot, bits):
        word = self.mem_read(way, slot)
        for b in bits:
            word ^= 1 << b
        self.mem_write(way, slot, word)
        await self.settle()

    async def settle(self):
        """Backdoor writes take effect at the next evaluation."""
        await Timer(1, unit="ps")

    def stash(self):
        stash = self.dut.u_engine.u_stash
        valid = int(stash.valid_q.value)
        raw = int(stash.entry_q.value)
        mask = (1 << ENTRY_W) - 1
        out = []
        for s in range(STASH_ENTRIES):
            if (valid >> s) & 1:
                out.append(unpack_entry((raw >> (ENTRY_W * s)) & mask))
        return out

    def snapshot(self):
        mems = [[self.mem_read(w, i) for i in range(self.depth)] for w in range(NUM_WAYS)]
        stash = sorted((e["key"], e["action"], e["data"]) for e in self.stash())
        return mems, stash

    def placement_map(self):
        """Where every valid entry sits: key -> (way, slot) or "stash"."""
        where = {}
        dups = []
        for w in range(NUM_WAYS):
            for i in range(self.depth):
                e = unpack_entry(self.mem_read(w, i))
                if e["valid"]:
                    if e["key"] in where:
                        dups.append(e["key"])
                    where[e["key"]] = (w, i)
        for e in self.stash():
            if e["key"] in where:
                dups.append(e["key"])
            where[e["key"]] = "stash"
        return where, dups

    def drain_pending(self):
        eng = self.dut.u_engine
        return int(eng.u_drain.try_q.value) & int(eng.u_stash.valid_q.value)

    def fix_busy(self):
        fix = self.dut.u_fix
        return any(int(sig.value) for sig in (fix.pend_q, fix.scan_q, fix.rd_q, fix.cap_q, fix.wr_q, fix.rep_evt_q))

    async def repaired_all(self):
        """Wait until every scrub correction that met the engine has been made."""
        for _ in range(QUIET_WATCHDOG):
            if not self.fix_busy():
                return
            await FallingEdge(self.dut.clk_i)
        raise AssertionError("scrub corrections still pending after the watchdog")

    async def quiet(self):
        """Wait until the engine is idle with no stash drain left to try."""
        eng = self.dut.u_engine
        for _ in range(QUIET_WATCHDOG):
            busy = self.cur is not None or self.queue
            idle = int(eng.state_q.value) == ENG_IDLE and not int(eng.u_drain.clear_o.value)
            if not busy and idle and not self.drain_pending():
                return
            await FallingEdge(self.dut.clk_i)
        raise AssertionError("engine busy or a stash drain pending after the watchdog")

    async def check_structure(self):
        """Every installed key is stored once, in one of its own slots or the stash."""
        await self.quiet()
        where, dups = self.placement_map()
        problems = [f"key {k:#x} stored twice" for k in dups]
        keys = self.model.keys
        for key, (action, data) in keys.items():
            loc = where.get(key)
            if loc is None:
                problems.append(f"key {key:#x} not stored")
            elif loc != "stash":
                way, slot = loc
                if self.model.slots(key)[way] != slot:
                    problems.append(f"key {key:#x} in way {way} slot {slot}, not its own")
                e = unpack_entry(self.mem_read(way, slot))
                if (e["action"], e["data"]) != (action, data):
                    problems.append(f"key {key:#x} contents differ")
        for key in where:
            if key not in keys:
                problems.append(f"stray key {key:#x}")
        assert not problems, "; ".join(problems[:10])
        return where
