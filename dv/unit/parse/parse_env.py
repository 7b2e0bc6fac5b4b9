import random
import re
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import sim
from parse_model import (Config, KIND_LSB, SLOT_CTRL, SLOT_DROP, SLOT_NONE, SLOT_PKT, SLOT_PUNT,
                         SLOT_SCRUB, compare, decode_slot, parse)

NUM_PORTS = 4
BUF_WORDS = 512
WORD_BYTES = 64
CREDITS = 64
CSUM_LATENCY = int(re.search(r"CsumRegionLatency\s*=\s*(\d+)",
                             (sim.RTL / "pkg" / "lgs_pkg.sv").read_text()).group(1))
# a control request reaches slot_o after the order leaf, the store read cycle, the output
# arbiter and the region sums, which start on the arbiter's register
CTRL_LATENCY = 3 + CSUM_LATENCY
FETCH_LATENCY = 2
DESC_W = 23
PORT_W = 2

# lgs_commit_t fields
COMMIT_PARSE_LOAD, COMMIT_LOAD, COMMIT_BANK, COMMIT_SWITCH = 8, 4, 2, 1

# a frame popped in cycle n carries the epoch that epoch_i had in cycle n - 2, because the
# dispatcher registers epoch_i and decides the admission a cycle before the pop
EPOCH_LAG = 2

# cycles after the switch that the command engine waits before its drain can end, with every
# old-epoch frame out, as lgs_ctrl's drain guard
DRAIN_GUARD = 4

# lgs_cfg_wr_t targets
CFG_ENTRY, CFG_POLICY, CFG_GLOBAL, CFG_DEPARSE_HDR_ID = 0, 1, 2, 3


def cfg_beat(target, index, chunk, last, data):
    return ((1 << 127) | (target << 118) | (index << 102) | (chunk << 97) | (int(last) << 96)
            | data)


def ctrl_word(scrub, stage, op, array, clear, index, operand):
    return ((int(scrub) << 282) | (stage << 278) | (op << 274) | (array << 273)
            | (clear << 272) | (index << 256) | operand)


def reset_config():
    return Config([None] * 128, [0] * 256, 0, 0, 0, (16, 16, 16, 16))


class Frame:
    def __init__(self, data, port, ident):
        self.data = bytes(data)
        self.port = port
        self.ident = ident
        self.ptr = None
        self.pop_cycle = None
        self.epoch = None
        self.cfg = None


class ParseEnv:
    def __init__(self, dut, seed=1, gnt_prob=1.0, credit_delay=(40, 80),
                 desc_depth=32, max_latency=None, copy_cycles=12, credit_on_admit=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.gnt_prob = gnt_prob
        self.credit_delay = credit_delay
        # credits come back this many cycles after the pop instead of after the slot, which
        # models a lane deep enough that credits never limit admission
        self.credit_on_admit = credit_on_admit
        self.desc_depth = desc_depth
        self.cycle = 0
        self.epoch = 0
        self.active_cfg = None
        self.shadow_cfg = None
        self.written_cfg = None
        self.cfg_queue = deque()
        self.commit_state = None
        self.copy_cycles = copy_cycles
        self.copy_left = 0
        self.load_cycle = None
        self.switch_cycle = None
        self.commits = []
        # the deparser's header ids, which the checksum sums follow
        self.hdr_shadow = [0] * 256
        self.hdr_banks = [[0] * 256, [0] * 256]
        # epoch and configuration driven in each of the last cycles, newest last
        self.epoch_log = deque([(0, None)] * (EPOCH_LAG + 1), maxlen=EPOCH_LAG + 1)
        self.ctrl_queue = deque()
        self.ctrl_expect = deque()
        self.pending_frames = [deque() for _ in range(NUM_PORTS)]
        self.desc_fifo = [deque() for _ in range(NUM_PORTS)]
        self.in_flight = [deque() for _ in range(NUM_PORTS)]
        self.buf_head = [0] * NUM_PORTS
        self.buf_used = [0] * NUM_PORTS
        self.buf_free_order = [deque() for _ in range(NUM_PORTS)]
        self.mem = [dict() for _ in range(NUM_PORTS)]
        self.fetch_pipe = [deque([None] * FETCH_LATENCY) for _ in range(NUM_PORTS)]
        self.credits = [CREDITS] * NUM_PORTS
        self.credit_events = []
        self.results = []
        self.ctrl_results = []
        self.errors = []
        self.last_slot_port = None
        self.last_ts_pipe = None
        self.enable = 1
        self.reset_cycles = 0
        self.after_reset = None
        self.next_ident = 0
        self.slot_cycles = []
        self.slot_log = []
        self.pop_log = []
        self.ctrl_accepts = []
        self.ctrl_latency = CTRL_LATENCY

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self._drive_idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.cycle = 0
        cocotb.start_soon(self._run())

    async def setup(self, cfg):
        await self.start()
        self.program(cfg)
        await self.commit()

    def _drive_idle(self):
        dut = self.dut
        dut.enable_i.value = 0
        dut.desc_i.value = 0
        dut.desc_valid_i.value = 0
        dut.fetch_allow_i.value = 0
        dut.fetch_rvalid_i.value = 0
        dut.fetch_rdata_i.value = 0
        dut.credit_return_i.value = 0
        dut.cfg_i.value = 0
        dut.commit_i.value = 0
        dut.epoch_i.value = 0
        dut.ctrl_req_valid_i.value = 0
        dut.ctrl_req_i.value = 0

    def error(self, msg):
        if len(self.errors) < 20:
            self.dut._log.error(msg)
        self.errors.append(msg)

    def add_frame(self, port, data):
        f = Frame(data, port, self.next_ident)
        self.next_ident += 1
        self.pending_frames[port].append(f)
        return f

    def program(self, cfg):
        """Queue configuration beats for every difference from the last written copy."""
        old = self.written_cfg
        for i, e in enumerate(cfg.entries):
            enc = e.chunks() if e is not None else [0, 0, 0]
            if old is not None:
                oe = old.entries[i]
                if (oe.chunks() if oe is not None else [0, 0, 0]) == enc:
                    continue
            for c in range(3):
                self.cfg_queue.append(cfg_beat(CFG_ENTRY, i, c, c == 2, enc[c]))
        for s in range(256):
            if old is None or old.policy[s] != cfg.policy[s]:
                self.cfg_queue.append(cfg_beat(CFG_POLICY, s, 0, True, cfg.policy[s]))
        self.cfg_queue.append(cfg_beat(CFG_GLOBAL, 0, 0, True, cfg.global_word()))
        self.written_cfg = cfg

    def program_hdr_ids(self, hdr_ids):
        """Queue the deparser's header id entries, 16 image bytes to a beat."""
        for index in range(16):
            data = 0
            for i in range(16):
                data |= hdr_ids[16 * index + i] << (6 * i)
            self.cfg_queue.append(cfg_beat(CFG_DEPARSE_HDR_ID, index, 0, True, data))
        self.hdr_shadow = list(hdr_ids)

    async def commit(self, watchdog=20000):
        """Run a commit as the command engine does, up to the end of its drain.

        The stages load, the parser loads its idle bank at parse_load, the epoch switches two
        cycles later, and the commit stays in progress until no old-epoch frame is left.
        """
        while self.cfg_queue:
            await FallingEdge(self.dut.clk_i)
        self.commit_state = "load"
        start = self.cycle
        while self.commit_state != "drain":
            await FallingEdge(self.dut.clk_i)
            if self.cycle - start > watchdog:
                raise AssertionError("watchdog: commit never switched")
        while self.cycle < self.switch_cycle + DRAIN_GUARD or self.old_in_flight():
            await FallingEdge(self.dut.clk_i)
            if self.cycle - start > watchdog:
                raise AssertionError("watchdog: commit never drained")
        self.commit_state = None

    def old_in_flight(self):
        return sum(1 for q in self.in_flight for f in q if f.epoch != self.epoch)

    def send_ctrl(self, scrub, stage, op, array, clear, index, operand):
        self.ctrl_queue.append((scrub, stage, op, array, clear, index, operand))

    def reset(self, cycles):
        """Assert rst_ni for `cycles` cycles from the next falling edge."""
        self.reset_cycles = cycles

    def _clear_state(self):
        """A reset abandons every frame in flight and returns the parser to its reset state."""
        for p in range(NUM_PORTS):
            self.pending_frames[p].clear()
            self.desc_fifo[p].clear()
            self.in_flight[p].clear()
            self.fetch_pipe[p] = deque([None] * FETCH_LATENCY)
        self.buf_used = [0] * NUM_PORTS
        self.credits = [CREDITS] * NUM_PORTS
        self.credit_events = []
        self.epoch = 0
        self.hdr_shadow = [0] * 256
        self.hdr_banks = [[0] * 256, [0] * 256]
        self.active_cfg = reset_config()
        self.epoch_log.extend([(0, self.active_cfg)] * (EPOCH_LAG + 1))
        self.shadow_cfg = None
        self.written_cfg = reset_config()
        self.cfg_queue.clear()
        self.commit_state = None
        self.ctrl_queue.clear()
        self.ctrl_expect.clear()
        self.last_slot_port = None
        self.last_ts_pipe = None

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if self.reset_cycles:
                self.reset_cycles -= 1
                dut.rst_ni.value = 0
                self._drive_idle()
                if self.reset_cycles:
                    continue
                self._clear_state()
                if self.after_reset:
                    self.after_reset()
                dut.rst_ni.value = 1
                self.cycle = 0
            else:
                self.cycle += 1
            self._sample_outputs()
            self._drive_inputs()
            await ReadOnly()
            self._sample_handshakes()

    def _sample_outputs(self):
        dut = self.dut
        if int(dut.commit_busy_o.value):
            self.error(f"cycle {self.cycle}: commit_busy_o asserted")
        slot = int(dut.slot_o.value)
        perr_evt = int(dut.perr_evt_o.value)
        kind = (slot >> KIND_LSB) & 7
        evt_valid = (perr_evt >> 5) & 1
        if kind == SLOT_NONE:
            self.last_slot_port = None
            if evt_valid:
                self.error(f"cycle {self.cycle}: perr event without a slot")
            return
        s = decode_slot(slot)
        self.slot_log.append((self.cycle, kind, s["port"], s["epoch"]))
        if s["ts_pipe"] != self.cycle - 1:
            self.error(f"cycle {self.cycle}: ts_pipe {s['ts_pipe']} expected {self.cycle - 1}")
        if self.last_ts_pipe is not None and s["ts_pipe"] <= self.last_ts_pipe:
            self.error(f"cycle {self.cycle}: ts_pipe does not rise")
        self.last_ts_pipe = s["ts_pipe"]
        if kind in (SLOT_CTRL, SLOT_SCRUB):
            self._check_ctrl(s, kind)
            self.last_slot_port = None
            return
        if kind not in (SLOT_PKT, SLOT_DROP, SLOT_PUNT):
            self.error(f"cycle {self.cycle}: bad slot kind {kind}")
            return
        port = s["port"]
        if self.last_slot_port == port:
            self.error(f"cycle {self.cycle}: port {port} in two consecutive slots")
        self.last_slot_port = port
        self.slot_cycles.append(self.cycle)
        if not self.in_flight[port]:
            self.error(f"cycle {self.cycle}: slot of port {port} that was never admitted")
            return
        f = self.in_flight[port].popleft()
        if s["buf_ptr"] != f.ptr:
            self.error(f"cycle {self.cycle}: port {port} order, buf_ptr {s['buf_ptr']} "
                       f"expected {f.ptr}")
        res = parse(f.cfg, f.data, port, f.pop_cycle, self.hdr_banks[f.epoch])
        diffs = compare(s, res, len(f.data), port)
        if s["epoch"] != f.epoch:
            diffs.append(f"epoch {s['epoch']} expected {f.epoch}")
        if s["ts_ingress"] != f.pop_cycle:
            diffs.append(f"ts_ingress {s['ts_ingress']} expected {f.pop_cycle}")
        if res.perr:
            exp_evt = (1 << 5) | (res.perr << 2) | res.policy
            if perr_evt != exp_evt:
                diffs.append(f"perr_evt {perr_evt:#x} expected {exp_evt:#x}")
        elif evt_valid:
            diffs.append("perr event for a frame without error")
        if diffs:
            self.error(f"cycle {self.cycle}: frame {f.ident} port {port}: " + "; ".join(diffs[:8]))
        self.results.append((f, res, s, self.cycle - f.pop_cycle))
        if self.credit_on_admit is None:
            self.credit_events.append((self.cycle + self.rng.randint(*self.credit_delay), port))
        self.buf_used[port] -= self._blocks(f)

    def _check_ctrl(self, s, kind):
        if not self.ctrl_expect:
            self.error(f"cycle {self.cycle}: unexpected control slot")
            return
        due, req = self.ctrl_expect.popleft()
        scrub, stage, op, array, clear, index, operand = req
        if due is not None and due != self.cycle:
            self.error(f"cycle {self.cycle}: control slot due in cycle {due}")
        exp_kind = SLOT_SCRUB if scrub else SLOT_CTRL
        got = (kind, s["ctrl_stage"], s["ctrl_op"], s["ctrl_array"], s["ctrl_clear"],
               s["ctrl_index"], s["ctrl_status"])
        exp = (exp_kind, stage, op, array, clear, index, 0)
        if got != exp:
            self.error(f"cycle {self.cycle}: control slot {got} expected {exp}")
        w = sum(s["w"][i] << (32 * i) for i in range(8))
        if w != operand:
            self.error(f"cycle {self.cycle}: control operand mismatch")
        rest = [s["w"][i] for i in range(8, 64)] + s["h"] + s["b"]
        if any(rest) or s["hdr_valid"] or s["frame_len"] or s["perr"]:
            self.error(f"cycle {self.cycle}: control slot carries nonzero fields")
        self.ctrl_results.append((self.cycle, req))

    @staticmethod
    def _blocks(f):
        return (len(f.data) + WORD_BYTES - 1) // WORD_BYTES

    def _drive_inputs(self):
        dut = self.dut
        rng = self.rng

        # ingress writes and descriptors
        for p in range(NUM_PORTS):
            while self.pending_frames[p] and len(self.desc_fifo[p]) < self.desc_depth:
                f = self.pending_frames[p][0]
                nb = self._blocks(f)
                if self.buf_used[p] + nb > BUF_WORDS:
                    break
                self.pending_frames[p].popleft()
                f.ptr = self.buf_head[p]
                for i in range(nb):
                    chunk = f.data[i * WORD_BYTES:(i + 1) * WORD_BYTES]
                    junk = bytes(rng.getrandbits(8) for _ in range(WORD_BYTES - len(chunk)))
                    self.mem[p][(f.ptr + i) % BUF_WORDS] = chunk + junk
                self.buf_head[p] = (self.buf_head[p] + nb) % BUF_WORDS
                self.buf_used[p] += nb
                self.desc_fifo[p].append(f)
        desc = 0
        valid = 0
        for p in range(NUM_PORTS):
            if self.desc_fifo[p]:
                f = self.desc_fifo[p][0]
                desc |= ((len(f.data) << 9) | f.ptr) << (DESC_W * p)
                valid |= 1 << p
        dut.desc_i.value = desc
        dut.desc_valid_i.value = valid
        dut.enable_i.value = self.enable

        # allowed banks and read data; a request is taken when its bank is allowed
        req = int(dut.fetch_req_o.value)
        addrs = int(dut.fetch_addr_o.value)
        allow = 0
        rvalid = 0
        rdata = 0
        for p in range(NUM_PORTS):
            done = self.fetch_pipe[p].popleft()
            if done is not None:
                rvalid |= 1 << p
                word = self.mem[p].get(done, bytes(rng.getrandbits(8) for _ in range(64)))
                rdata |= int.from_bytes(word, "little") << (512 * p)
            granted = None
            banks = sum(1 << b for b in range(2) if rng.random() < self.gnt_prob)
            allow |= banks << (2 * p)
            addr = (addrs >> (9 * p)) & (BUF_WORDS - 1)
            if (req >> p) & 1 and (banks >> (addr & 1)) & 1:
                granted = addr
            self.fetch_pipe[p].append(granted)
        dut.fetch_allow_i.value = allow
        dut.fetch_rvalid_i.value = rvalid
        dut.fetch_rdata_i.value = rdata

        # credit returns from the egress model
        ret = 0
        keep = []
        for due, p in self.credit_events:
            if due <= self.cycle and not (ret >> p) & 1:
                ret |= 1 << p
                self.credits[p] += 1
            else:
                keep.append((due, p))
        self.credit_events = keep
        dut.credit_return_i.value = ret

        # configuration and commit
        dut.cfg_i.value = self.cfg_queue.popleft() if self.cfg_queue else 0
        commit = 0
        if self.commit_state == "load":
            # the stages' copy, during which the parser keeps admitting
            commit = COMMIT_LOAD | (COMMIT_BANK if self.epoch == 0 else 0)
            self.hdr_banks[self.epoch ^ 1] = list(self.hdr_shadow)
            self.commit_state = "copy"
            self.copy_left = self.copy_cycles
        elif self.commit_state == "copy" and self.copy_left:
            self.copy_left -= 1
        elif self.commit_state == "copy":
            # the parser loads the bank of the epoch before the current one, which the drain of
            # the previous commit has emptied
            bank = self.epoch ^ 1
            commit = COMMIT_PARSE_LOAD | (COMMIT_BANK if bank else 0)
            self.commit_state = "settle"
            self.load_cycle = self.cycle
            self.shadow_cfg = self.written_cfg
            if self.old_in_flight():
                self.error(f"cycle {self.cycle}: parse_load of bank {bank} with frames of it "
                           "in flight")
        elif self.commit_state == "settle":
            # lgs_ctrl registers the busy input before it switches
            self.commit_state = "switch"
        elif self.commit_state == "switch":
            commit = COMMIT_SWITCH | (COMMIT_BANK if self.epoch == 0 else 0)
            self.commit_state = "drain"
            self.epoch ^= 1
            self.active_cfg = self.shadow_cfg
            self.switch_cycle = self.cycle
            self.commits.append((self.load_cycle, self.cycle))
        dut.commit_i.value = commit
        dut.epoch_i.value = self.epoch
        self.epoch_log.append((self.epoch, self.active_cfg))

        # control requests
        if self.ctrl_queue:
            dut.ctrl_req_valid_i.value = 1
            dut.ctrl_req_i.value = ctrl_word(*self.ctrl_queue[0])
        else:
            dut.ctrl_req_valid_i.value = 0
            dut.ctrl_req_i.value = 0

    def _sample_handshakes(self):
        dut = self.dut
        pops = int(dut.desc_pop_o.value)
        admit = int(dut.admit_valid_o.value)
        if bin(pops).count("1") > 1:
            self.error(f"cycle {self.cycle}: more than one descriptor popped")
        if admit != (pops != 0):
            self.error(f"cycle {self.cycle}: admit_valid_o {admit} with pops {pops:#x}")
        for p in range(NUM_PORTS):
            if not (pops >> p) & 1:
                continue
            if not self.desc_fifo[p]:
                self.error(f"cycle {self.cycle}: pop of empty descriptor FIFO {p}")
                continue
            if not self.enable:
                self.error(f"cycle {self.cycle}: admission while enable_i is low")
            if self.credits[p] <= 0:
                self.error(f"cycle {self.cycle}: port {p} admitted without a credit")
            epoch, cfg = self.epoch_log[0]
            if int(dut.admit_bank_o.value) != epoch:
                self.error(f"cycle {self.cycle}: admit_bank_o differs from epoch_i "
                           f"{EPOCH_LAG} cycles before")
            self.credits[p] -= 1
            self.pop_log.append((self.cycle, p))
            if self.credit_on_admit is not None:
                self.credit_events.append((self.cycle + self.rng.randint(*self.credit_on_admit), p))
            f = self.desc_fifo[p].popleft()
            f.pop_cycle = self.cycle
            f.epoch = epoch
            f.cfg = cfg
            self.in_flight[p].append(f)
        if self.ctrl_queue and int(dut.ctrl_req_ready_o.value):
            self.ctrl_accepts.append(self.cycle)
            due = None if self.ctrl_latency is None else self.cycle + self.ctrl_latency
            self.ctrl_expect.append((due, self.ctrl_queue.popleft()))

    def outstanding(self):
        return (sum(len(q) for q in self.pending_frames) + sum(len(q) for q in self.desc_fifo)
                + sum(len(q) for q in self.in_flight))

    async def drain(self, watchdog):
        start = self.cycle
        while self.outstanding():
            await FallingEdge(self.dut.clk_i)
            if self.cycle - start > watchdog:
                raise AssertionError(f"watchdog: {self.outstanding()} frames stuck after "
                                     f"{watchdog} cycles")
        for _ in range(4):
            await FallingEdge(self.dut.clk_i)

    def check(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
