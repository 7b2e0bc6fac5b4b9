import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer, with_timeout

import deparse_model as model

PORTS = 4
IMAGE_BYTES = 256
BEAT_BYTES = 32
WORD_BYTES = 64
BUF_WORDS = 512
BUF_ADDR_W = 9
TX_USER_W = 63
DROP_EVT_W = 5
CTRL_RSP_W = 133
MTU = 9216
PERIOD_NS = 2

SLOT_NONE, SLOT_PKT, SLOT_DROP, SLOT_PUNT, SLOT_CTRL, SLOT_SCRUB = range(6)
TX_DROP_PARSE, TX_DROP_ACTION = 0, 1
CFG_HDR_ID, CFG_GLOBAL = 3, 4

LEVEL_FIELDS = [("ip_kind", 2), ("ip_off", 8), ("l4_kind", 2), ("l4_off", 8), ("l4_sum", 16)]
# the inner checksum level sits above the outer one
META_FIELDS = [
    ("kind", 3), ("epoch", 1), ("port", 2), ("hdr_valid", 64), ("perr", 3),
    ("payload_off", 9), ("frame_len", 14), ("buf_ptr", 9), ("ts_ingress", 32),
    ("ts_pipe", 32),
    *[(f"{name}{level}", width) for level in (1, 0) for name, width in LEVEL_FIELDS],
    ("stage", 4), ("op", 4), ("array", 1), ("clear", 1), ("index", 16), ("status", 4),
]
PHV_BITS = 64 * 8 + 64 * 16 + 64 * 32


def lane_credits():
    """Frames in flight per lane for the number of stages the testbench was built with."""
    return 128 if int(cocotb.plusargs.get("num_stages", 8)) > 8 else 64


def pack(fields, values):
    out = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        out = (out << width) | value
    return out


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def user_fields(user):
    return {
        "sof": field(user, 0, 1), "egress_port": field(user, 1, 8), "queue": field(user, 9, 4),
        "drop": field(user, 13, 1), "mirror": field(user, 14, 1),
        "mirror_session": field(user, 15, 8), "ingress_port": field(user, 23, 2),
        "ts_ingress": field(user, 25, 32), "perr": field(user, 57, 3),
        "reserved": field(user, 60, 3),
    }


class Item:
    """One slot and what must come out of it."""

    def __init__(self, kind, lane=0, epoch=0):
        self.kind = kind
        self.lane = lane
        self.epoch = epoch
        self.image = bytes(IMAGE_BYTES)
        self.hdr_valid = 0
        self.containers_b = {}
        self.words = {}
        self.csum = [model.no_level(), model.no_level()]
        self.frame = b""
        self.payload_off = 0
        self.perr = 0
        self.ts = 0
        self.ctrl = {}
        self.expected = None
        self.expected_user = None
        self.discard_reason = None
        self.buf_ptr = 0
        self.sent_cycle = None
        self.first_beat_cycle = None

    def phv(self):
        value = 0
        for index, byte in self.containers_b.items():
            value |= byte << (8 * index)
        for j in range(64):
            word = int.from_bytes(self.image[4 * j:4 * j + 4], "big")
            word = self.words.get(j, word)
            value |= word << (64 * 8 + 64 * 16 + 32 * j)
        return value

    def slot(self):
        meta = {
            "kind": self.kind, "epoch": self.epoch, "port": self.lane,
            "hdr_valid": self.hdr_valid, "perr": self.perr, "payload_off": self.payload_off,
            "frame_len": len(self.frame), "buf_ptr": self.buf_ptr, "ts_ingress": self.ts,
            "ts_pipe": self.ts + 7,
        }
        for level, values in enumerate(self.csum):
            meta.update({f"{name}{level}": value for name, value in values.items()})
        meta.update(self.ctrl)
        return (pack(META_FIELDS, meta) << PHV_BITS) | self.phv()

    def blocks(self):
        return max(1, -(-len(self.frame) // WORD_BYTES))


class Config:
    def __init__(self, hdr_ids, cpu_port=0, cpu_queue=0):
        self.hdr_ids = list(hdr_ids)
        self.cpu_port = cpu_port
        self.cpu_queue = cpu_queue


def finish_item(item, cfg):
    """Fills in the expected result from the model."""
    b = item.containers_b
    if item.kind == SLOT_PKT:
        drop = b.get(4, 0) & 1
        mirror = (b.get(4, 0) >> 1) & 1
        item.expected_user = {
            "egress_port": b.get(2, 0), "queue": b.get(3, 0) & 0xF, "drop": drop,
            "mirror": mirror, "mirror_session": b.get(5, 0), "ingress_port": item.lane,
            "ts_ingress": item.ts, "perr": item.perr, "reserved": 0,
        }
        if drop and not mirror:
            item.discard_reason = TX_DROP_ACTION
        else:
            out = model.rebuild(item.image, cfg.hdr_ids, item.hdr_valid, item.csum, item.frame,
                                item.payload_off)
            if out:
                item.expected = out
            else:
                item.discard_reason = TX_DROP_ACTION
    elif item.kind == SLOT_PUNT:
        item.expected = item.frame
        item.expected_user = {
            "egress_port": cfg.cpu_port, "queue": cfg.cpu_queue, "drop": 0, "mirror": 0,
            "mirror_session": 0, "ingress_port": item.lane, "ts_ingress": item.ts,
            "perr": item.perr, "reserved": 0,
        }
    elif item.kind == SLOT_DROP:
        item.discard_reason = TX_DROP_PARSE
    return item


class Bench:
    def __init__(self, dut, seed, refuse=0.3, ready=(0.7, 0.7, 0.7, 0.7), idle=0.2,
                 bounded=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.refuse = refuse
        self.bounded = bounded
        self.pay_prev = [None] * PORTS
        self.bank_written = [[None, None] for _ in range(PORTS)]
        self.ready = list(ready)
        self.idle = idle
        self.cycle = 0
        self.configs = [Config([0] * IMAGE_BYTES), Config([0] * IMAGE_BYTES)]
        self.mem = [bytearray(BUF_WORDS * WORD_BYTES) for _ in range(PORTS)]
        self.alloc_ptr = [0] * PORTS
        self.alloc_used = [0] * PORTS
        self.allocated = [[] for _ in range(PORTS)]
        self.credits_max = lane_credits()
        self.credits = [self.credits_max] * PORTS
        self.pending = []
        self.last_lane = None
        self.send_order = [[] for _ in range(PORTS)]
        self.tx_expect = [[] for _ in range(PORTS)]
        self.drop_expect = [[] for _ in range(PORTS)]
        self.free_expect = [[] for _ in range(PORTS)]
        self.ctrl_expect = []
        self.retire_expect = [0, 0]
        self.retired = [0, 0]
        self.returns = [[] for _ in range(PORTS)]
        self.open_frame = [None] * PORTS
        self.prev_stall = [None] * PORTS
        self.bubbles = 0
        self.errors = []
        self.done_frames = 0
        self.latencies = []
        self.hold_lane = None
        self.sent = []
        # a case that steers the traffic itself sets these: a watch of every cycle, a rule that
        # replaces the random tready of a lane, and a gate that says when a slot may be sent
        self.observer = None
        self.ready_rule = None
        self.slot_gate = None

    # setup

    async def start(self):
        dut = self.dut
        for sig in (dut.slot_i, dut.cfg_i, dut.commit_i, dut.pay_allow_i, dut.pay_rvalid_i,
                    dut.pay_rdata_i, dut.tx_tready_i):
            sig.value = 0
        dut.rst_ni.value = 0
        await Timer(1, "ns")
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)

    async def configure(self, bank, cfg):
        dut = self.dut
        self.configs[bank] = cfg
        await FallingEdge(dut.clk_i)
        for index in range(16):
            data = 0
            for i in range(16):
                data |= cfg.hdr_ids[16 * index + i] << (6 * i)
            dut.cfg_i.value = self.cfg_word(CFG_HDR_ID, index, data)
            await FallingEdge(dut.clk_i)
            dut.cfg_i.value = 0
            if self.rng.random() < 0.5:
                await FallingEdge(dut.clk_i)
        dut.cfg_i.value = self.cfg_word(CFG_GLOBAL, 0, cfg.cpu_port | (cfg.cpu_queue << 8))
        await FallingEdge(dut.clk_i)
        dut.cfg_i.value = 0
        await FallingEdge(dut.clk_i)
        dut.commit_i.value = 0b100 | (bank << 1)
        await FallingEdge(dut.clk_i)
        dut.commit_i.value = 0
        assert int(dut.commit_busy_o.value) == 1, "busy not raised the cycle after load"
        await FallingEdge(dut.clk_i)
        assert int(dut.commit_busy_o.value) == 0, "busy still high after a flop copy"

    @staticmethod
    def cfg_word(target, index, data):
        fields = [("valid", 1), ("stage", 4), ("target", 5), ("index", 16), ("chunk", 5),
                  ("last", 1), ("data", 96)]
        return pack(fields, {"valid": 1, "target": target, "index": index, "chunk": 0,
                             "last": 1, "data": data})

    # traffic

    def add(self, item):
        if item.kind in (SLOT_PKT, SLOT_DROP, SLOT_PUNT):
            finish_item(item, self.configs[item.epoch])
        self.pending.append(item)

    def place(self, item):
        lane = item.lane
        words = item.blocks()
        if self.alloc_used[lane] + words > BUF_WORDS:
            return False
        item.buf_ptr = self.alloc_ptr[lane]
        data = item.frame + bytes(words * WORD_BYTES - len(item.frame))
        for w in range(words):
            addr = (item.buf_ptr + w) % BUF_WORDS
            self.mem[lane][addr * WORD_BYTES:(addr + 1) * WORD_BYTES] = \
                data[w * WORD_BYTES:(w + 1) * WORD_BYTES]
        self.alloc_ptr[lane] = (self.alloc_ptr[lane] + words) % BUF_WORDS
        self.alloc_used[lane] += words
        self.allocated[lane].append((item.buf_ptr, words))
        return True

    def pick(self):
        if self.slot_gate is not None:
            if not self.slot_gate():
                self.last_lane = None
                return None
        elif self.rng.random() < self.idle:
            return None
        for index, item in enumerate(self.pending[:8]):
            if item.kind in (SLOT_PKT, SLOT_DROP, SLOT_PUNT):
                if item.lane == self.last_lane or self.credits[item.lane] == 0:
                    continue
                if any(p.lane == item.lane and p.kind in (SLOT_PKT, SLOT_DROP, SLOT_PUNT)
                       for p in self.pending[:index]):
                    continue
                if not self.place(item):
                    continue
                self.credits[item.lane] -= 1
                self.last_lane = item.lane
            else:
                if any(p.kind in (SLOT_CTRL, SLOT_SCRUB, SLOT_NONE) for p in self.pending[:index]):
                    continue
                self.last_lane = None
            return self.pending.pop(index)
        self.last_lane = None
        return None

    def issue(self, item):
        item.sent_cycle = self.cycle
        self.sent.append(item)
        if item.kind in (SLOT_PKT, SLOT_DROP, SLOT_PUNT):
            self.retire_expect[item.epoch] += 1
            self.free_expect[item.lane].append(item)
            if item.expected is not None:
                self.tx_expect[item.lane].append(item)
            else:
                self.drop_expect[item.lane].append(item)
        elif item.kind == SLOT_CTRL:
            status = item.ctrl.get("status", 0)
            data = sum(item.words.get(8 + i, 0) << (32 * i) for i in range(4))
            self.ctrl_expect.append((status, data))
        return item.slot()

    # one cycle, sampled and driven at the falling edge

    def step(self):
        dut = self.dut
        rng = self.rng
        self.cycle += 1
        pay_req = int(dut.pay_req_o.value)
        pay_addr = int(dut.pay_addr_o.value)
        tvalid = int(dut.tx_tvalid_o.value)
        tdata = int(dut.tx_tdata_o.value)
        tkeep = int(dut.tx_tkeep_o.value)
        tlast = int(dut.tx_tlast_o.value)
        tuser = int(dut.tx_tuser_o.value)
        free_valid = int(dut.free_valid_o.value)
        free_blocks = int(dut.free_blocks_o.value)
        credit = int(dut.credit_return_o.value)
        drops = int(dut.drop_evt_o.value)
        rsp = int(dut.ctrl_rsp_o.value)
        if self.observer is not None:
            self.observer()

        if int(dut.retire_valid_o.value):
            self.retired[int(dut.retire_bank_o.value)] += 1
        if rsp >> (CTRL_RSP_W - 1):
            if not self.ctrl_expect:
                self.errors.append("unexpected control response")
            else:
                status, data = self.ctrl_expect.pop(0)
                got = (field(rsp, 128, 4), field(rsp, 0, 128))
                if got != (status, data):
                    self.errors.append(f"control response {got}, expected {(status, data)}")

        allow = 0
        rvalid = 0
        rdata = 0
        ready = 0
        for lane in range(PORTS):
            # port buffer read port
            due = [r for r in self.returns[lane] if r[0] == self.cycle]
            self.returns[lane] = [r for r in self.returns[lane] if r[0] > self.cycle]
            if due:
                rvalid |= 1 << lane
                rdata |= due[0][1] << (512 * lane)
            # each bank is allowed on its own, and a request into an allowed bank is taken
            banks = sum(1 << b for b in range(2) if rng.random() >= self.refuse)
            addr = field(pay_addr, BUF_ADDR_W * lane, BUF_ADDR_W)
            requested = (pay_req >> lane) & 1
            if self.bounded and requested:
                banks = self.bounded_allow(lane, addr, banks)
            allow |= banks << (2 * lane)
            taken = requested and (banks >> (addr & 1)) & 1
            self.pay_prev[lane] = (addr, taken) if requested else None
            if taken:
                if not self.readable(lane, addr):
                    self.errors.append(f"lane {lane} reads word {addr} outside its frames")
                word = int.from_bytes(self.mem[lane][addr * WORD_BYTES:(addr + 1) * WORD_BYTES],
                                      "little")
                self.returns[lane].append((self.cycle + 2, word))

            # traffic manager
            valid = (tvalid >> lane) & 1
            beat = (field(tdata, 256 * lane, 256), field(tkeep, 32 * lane, 32),
                    (tlast >> lane) & 1, field(tuser, TX_USER_W * lane, TX_USER_W))
            stall = self.prev_stall[lane]
            if stall is not None:
                if not valid:
                    self.errors.append(f"lane {lane} dropped tvalid while stalled")
                elif beat != stall:
                    self.errors.append(f"lane {lane} changed a stalled beat")
            if self.open_frame[lane] is not None and not valid:
                self.bubbles += 1
            take = rng.random() < self.ready[lane] and lane != self.hold_lane
            if self.ready_rule is not None:
                take = self.ready_rule(lane, take)
            if take:
                ready |= 1 << lane
            if valid and take:
                self.accept(lane, beat)
            self.prev_stall[lane] = beat if valid and not take else None

            # frame completion
            if (free_valid >> lane) & 1:
                blocks = field(free_blocks, 10 * lane, 10)
                self.complete(lane, blocks)
            if ((free_valid ^ credit) >> lane) & 1:
                self.errors.append(f"lane {lane} credit and free apart")
            if (credit >> lane) & 1:
                self.credits[lane] += 1
            evt = field(drops, DROP_EVT_W * lane, DROP_EVT_W)
            if evt >> 4:
                self.drop_event(lane, field(evt, 2, 2), field(evt, 0, 2))

        dut.pay_allow_i.value = allow
        dut.pay_rvalid_i.value = rvalid
        dut.pay_rdata_i.value = rdata
        dut.tx_tready_i.value = ready
        item = self.pick()
        dut.slot_i.value = self.issue(item) if item is not None else 0

    def bounded_allow(self, lane, addr, banks):
        """Refusals that the port buffer can make: a request into the bank that follows from the
        previous cycle's request is refused only as if by a write, which never hits one bank in
        two cycles in a row, and any other request can be refused."""
        bank = addr & 1
        prev = self.pay_prev[lane]
        expected = prev is not None and (prev[0] + prev[1]) % 2 == bank
        if (banks >> bank) & 1:
            return banks
        if expected and self.bank_written[lane][bank] == self.cycle - 1:
            return banks | (1 << bank)
        if expected:
            self.bank_written[lane][bank] = self.cycle
        return banks

    def readable(self, lane, addr):
        for ptr, words in self.allocated[lane]:
            offset = (addr - ptr) % BUF_WORDS
            if offset < words or offset == BUF_WORDS - 1:
                return True
        return False

    def accept(self, lane, beat):
        data, keep, last, user = beat
        fields = user_fields(user)
        frame = self.open_frame[lane]
        if frame is None:
            if not fields["sof"]:
                self.errors.append(f"lane {lane} first beat without sof")
            if not self.tx_expect[lane]:
                self.errors.append(f"lane {lane} sent an unexpected frame")
                return
            item = self.tx_expect[lane][0]
            item.first_beat_cycle = self.cycle
            frame = {"item": item, "data": b"", "user": user & ~1}
            self.open_frame[lane] = frame
        else:
            if fields["sof"]:
                self.errors.append(f"lane {lane} sof inside a frame")
            if user & ~1 != frame["user"]:
                self.errors.append(f"lane {lane} tuser changed inside a frame")
        if not last and keep != (1 << BEAT_BYTES) - 1:
            self.errors.append(f"lane {lane} partial tkeep before tlast")
        if last and (keep == 0 or keep & (keep + 1)):
            self.errors.append(f"lane {lane} bad tkeep {keep:#x} on tlast")
        count = bin(keep).count("1")
        frame["data"] += data.to_bytes(BEAT_BYTES, "little")[:count]
        if last:
            item = self.tx_expect[lane].pop(0)
            self.open_frame[lane] = None
            got_user = user_fields(frame["user"])
            got_user.pop("sof")
            if frame["data"] != item.expected:
                pairs = zip(frame["data"], item.expected)
                first = next((i for i, (a, b) in enumerate(pairs) if a != b), None)
                self.errors.append(
                    f"lane {lane} frame differs: got {len(frame['data'])} bytes, expected "
                    f"{len(item.expected)}, first difference at {first}")
            if got_user != item.expected_user:
                self.errors.append(f"lane {lane} tuser {got_user}, expected {item.expected_user}")
            item.received = frame["data"]
            self.latencies.append(item.first_beat_cycle - item.sent_cycle)
            self.done_frames += 1

    def complete(self, lane, blocks):
        if not self.free_expect[lane]:
            self.errors.append(f"lane {lane} free without a frame")
            return
        item = self.free_expect[lane].pop(0)
        if blocks != item.blocks():
            self.errors.append(f"lane {lane} freed {blocks} words, expected {item.blocks()}")
        ptr, words = self.allocated[lane].pop(0)
        assert ptr == item.buf_ptr
        self.alloc_used[lane] -= words
        # poison freed words so that a late read shows up as corrupt data
        for w in range(words):
            addr = (ptr + w) % BUF_WORDS
            self.mem[lane][addr * WORD_BYTES:(addr + 1) * WORD_BYTES] = \
                bytes(self.rng.getrandbits(8) for _ in range(WORD_BYTES))

    def drop_event(self, lane, port, reason):
        if port != lane:
            self.errors.append(f"lane {lane} drop event names port {port}")
        if not self.drop_expect[lane]:
            self.errors.append(f"lane {lane} unexpected drop event")
            return
        item = self.drop_expect[lane].pop(0)
        if reason != item.discard_reason:
            self.errors.append(f"lane {lane} drop reason {reason}, expected {item.discard_reason}")

    async def reset(self, cycles=3):
        """Resets in mid-traffic; frames already issued are abandoned."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        for sig in (dut.slot_i, dut.cfg_i, dut.commit_i, dut.pay_allow_i, dut.pay_rvalid_i,
                    dut.tx_tready_i):
            sig.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            for sig in (dut.tx_tvalid_o, dut.pay_req_o, dut.free_valid_o, dut.credit_return_o,
                        dut.retire_valid_o, dut.commit_busy_o):
                assert int(sig.value) == 0, f"{sig._name} active in reset"
            assert int(dut.ctrl_rsp_o.value) >> (CTRL_RSP_W - 1) == 0, "response in reset"
        dut.rst_ni.value = 1
        self.configs = [Config([0] * IMAGE_BYTES), Config([0] * IMAGE_BYTES)]
        self.alloc_ptr = [0] * PORTS
        self.alloc_used = [0] * PORTS
        self.allocated = [[] for _ in range(PORTS)]
        self.credits = [self.credits_max] * PORTS
        self.last_lane = None
        self.tx_expect = [[] for _ in range(PORTS)]
        self.drop_expect = [[] for _ in range(PORTS)]
        self.free_expect = [[] for _ in range(PORTS)]
        self.ctrl_expect = []
        self.retire_expect = [0, 0]
        self.retired = [0, 0]
        self.returns = [[] for _ in range(PORTS)]
        self.open_frame = [None] * PORTS
        self.prev_stall = [None] * PORTS

    def idle_state(self):
        return (not self.pending and all(not q for q in self.tx_expect)
                and all(not q for q in self.free_expect) and all(not q for q in self.drop_expect)
                and not self.ctrl_expect)

    async def run(self, limit=200000):
        dut = self.dut

        async def body():
            while not self.idle_state():
                await FallingEdge(dut.clk_i)
                self.step()
                assert len(self.errors) == 0, self.errors[:5]
            for _ in range(50):
                await FallingEdge(dut.clk_i)
                self.step()
            assert not self.errors, self.errors[:5]
            assert self.retired == self.retire_expect, \
                f"retired {self.retired}, expected {self.retire_expect}"
            assert self.credits == [self.credits_max] * PORTS, f"credits {self.credits}"
            dut._log.info("%d frames sent, %d cycles, latency %s..%s, %d bubbles", self.done_frames,
                          self.cycle, min(self.latencies, default=None),
                          max(self.latencies, default=None), self.bubbles)

        await with_timeout(body(), limit * PERIOD_NS, "ns")


# stimulus helpers

def random_item(rng, lane, cfg_epoch=0, payload=(0, 600), hdr_bits=None):
    item = Item(SLOT_PKT, lane, cfg_epoch)
    item.image = bytes(rng.getrandbits(8) for _ in range(IMAGE_BYTES))
    item.hdr_valid = hdr_bits if hdr_bits is not None else rng.getrandbits(64)
    item.payload_off = rng.randrange(0, 257)
    plen = rng.randrange(*payload)
    item.frame = bytes(rng.getrandbits(8) for _ in range(max(60, item.payload_off + plen)))
    item.containers_b = {2: rng.getrandbits(8), 3: rng.getrandbits(4), 4: 0,
                         5: rng.getrandbits(8)}
    item.ts = rng.getrandbits(32)
    item.perr = rng.randrange(7)
    return item


async def setup(dut, seed, **kwargs):
    bench = Bench(dut, seed, **kwargs)
    await bench.start()
    return bench


@cocotb.test()
async def compaction_random(dut):
    bench = await setup(dut, 21)
    rng = bench.rng
    cfg = Config([rng.randrange(64) for _ in range(IMAGE_BYTES)])
    await bench.configure(0, cfg)
    patterns = [0, (1 << 64) - 1, 1, 1 << 63]
    for n in range(160):
        bits = patterns[n] if n < len(patterns) else None
        if bits is None and rng.random() < 0.3:
            bits = rng.getrandbits(64) & rng.getrandbits(64)
        bench.add(random_item(rng, rng.randrange(PORTS), hdr_bits=bits))
    await bench.run()
    assert bench.done_frames == 160
    assert bench.bubbles == 0, f"{bench.bubbles} idle cycles inside frames"


# structured header layout: image offset, length and header id of each slot
ETH, VLAN0, VLAN1, IPV4, IPV4_OPT, IPV6, TCP, TCP_OPT, UDP, TRAILER = (
    (0, 14, 0), (14, 4, 1), (18, 4, 6), (22, 20, 2), (42, 40, 10), (82, 40, 3), (122, 20, 4),
    (142, 40, 20), (182, 8, 5), (190, 66, 7))


def layout_config(cpu_port=0x41, cpu_queue=5):
    ids = [63] * IMAGE_BYTES
    for start, length, hid in (ETH, VLAN0, VLAN1, IPV4, IPV6, TCP, UDP, TRAILER):
        for k in range(start, start + length):
            ids[k] = hid
    for start, _, hid in (IPV4_OPT, TCP_OPT):
        for k in range(40):
            ids[start + k] = hid + k // 4
    return Config(ids, cpu_port, cpu_queue)


def parse_frame(frame, lane, rng):
    """Fills the image the way the parse graph of the layout would."""
    item = Item(SLOT_PKT, lane)
    image = bytearray(rng.getrandbits(8) for _ in range(IMAGE_BYTES))
    valid = 0

    def put(slot, offset, length, hid=None):
        nonlocal valid
        image[slot[0]:slot[0] + length] = frame[offset:offset + length]
        if hid is None:
            valid |= 1 << slot[2]
        return offset + length

    pos = put(ETH, 0, 14)
    ethertype = int.from_bytes(frame[12:14], "big")
    for tag in (VLAN0, VLAN1):
        if ethertype != 0x8100:
            break
        ethertype = int.from_bytes(frame[pos + 2:pos + 4], "big")
        pos = put(tag, pos, 4)
    csum = model.no_level()
    proto = None
    if ethertype == 0x0800:
        ihl = frame[pos] & 0xF
        put(IPV4, pos, 20)
        for chunk in range((ihl - 5)):
            image[IPV4_OPT[0] + 4 * chunk:IPV4_OPT[0] + 4 * chunk + 4] = \
                frame[pos + 20 + 4 * chunk:pos + 24 + 4 * chunk]
            valid |= 1 << (IPV4_OPT[2] + chunk)
        proto = frame[pos + 9]
        pos += 4 * ihl
        csum.update(ip_kind=model.IP_V4, ip_off=IPV4[0])
    elif ethertype == 0x86DD:
        proto = frame[pos + 6]
        pos = put(IPV6, pos, 40)
        csum.update(ip_kind=model.IP_V6, ip_off=IPV6[0])
    if proto == 6:
        doff = frame[pos + 12] >> 4
        put(TCP, pos, 20)
        for chunk in range(doff - 5):
            image[TCP_OPT[0] + 4 * chunk:TCP_OPT[0] + 4 * chunk + 4] = \
                frame[pos + 20 + 4 * chunk:pos + 24 + 4 * chunk]
            valid |= 1 << (TCP_OPT[2] + chunk)
        pos += 4 * doff
        csum.update(l4_kind=model.L4_TCP, l4_off=TCP[0])
    elif proto == 17:
        pos = put(UDP, pos, 8)
        csum.update(l4_kind=model.L4_UDP, l4_off=UDP[0])
    csum["l4_sum"] = model.level_sum(image, csum,
                                     model.sent_bytes(layout_config().hdr_ids, valid))
    item.image = bytes(image)
    item.hdr_valid = valid
    item.csum = [csum, model.no_level()]
    item.frame = frame
    item.payload_off = pos
    item.containers_b = {2: rng.getrandbits(8), 3: rng.getrandbits(4), 4: 0,
                         5: rng.getrandbits(8)}
    item.ts = rng.getrandbits(32)
    return item


def rewrite(item, rng, addrs=True, ports=True, ttl=True, push_vlan=False, pop_vlan=False):
    image = bytearray(item.image)
    level = item.csum[0]
    ip_off = level["ip_off"]
    if level["ip_kind"] == model.IP_V4:
        if addrs:
            image[ip_off + 12:ip_off + 20] = bytes(rng.getrandbits(8) for _ in range(8))
        if ttl:
            image[ip_off + 8] = (image[ip_off + 8] - 1) & 0xFF
    elif level["ip_kind"] == model.IP_V6:
        if addrs:
            image[ip_off + 8:ip_off + 40] = bytes(rng.getrandbits(8) for _ in range(32))
        if ttl:
            image[ip_off + 7] = (image[ip_off + 7] - 1) & 0xFF
    if ports and level["l4_kind"]:
        l4 = level["l4_off"]
        image[l4:l4 + 4] = bytes(rng.getrandbits(8) for _ in range(4))
    vlan0 = 1 << VLAN0[2]
    if push_vlan and not item.hdr_valid & vlan0:
        image[VLAN0[0]:VLAN0[0] + 2] = rng.getrandbits(12).to_bytes(2, "big")
        image[VLAN0[0] + 2:VLAN0[0] + 4] = image[12:14]
        image[12:14] = b"\x81\x00"
        item.hdr_valid |= vlan0
    elif pop_vlan and item.hdr_valid & vlan0 and not item.hdr_valid & (1 << VLAN1[2]):
        image[12:14] = image[VLAN0[0] + 2:VLAN0[0] + 4]
        item.hdr_valid &= ~vlan0
    item.image = bytes(image)
    return item


def scapy_frame(rng, kind, payload_len, vlans=0, ip_options=False, tcp_options=False,
                udp_zero=False):
    from scapy.layers.inet import IP, TCP as ScapyTCP, UDP as ScapyUDP
    from scapy.layers.inet6 import IPv6
    from scapy.layers.l2 import Dot1Q, Ether
    from scapy.packet import Raw

    pkt = Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")
    for _ in range(vlans):
        pkt = pkt / Dot1Q(vlan=rng.randrange(4096))
    if kind.startswith("v6"):
        pkt = pkt / IPv6(src=f"2001:db8::{rng.randrange(1, 65535):x}",
                         dst=f"2001:db8:1::{rng.randrange(1, 65535):x}", hlim=rng.randrange(2, 255))
    else:
        opts = b""
        if ip_options:
            opts = bytes([1] * (4 * rng.randrange(1, 11)))
        pkt = pkt / IP(src=f"10.{rng.randrange(256)}.{rng.randrange(256)}.{rng.randrange(256)}",
                       dst=f"192.168.{rng.randrange(256)}.{rng.randrange(256)}",
                       ttl=rng.randrange(2, 255), options=opts, id=rng.randrange(65536))
    payload = bytes(rng.getrandbits(8) for _ in range(payload_len))
    if kind.endswith("tcp"):
        opts = [("NOP", None)] * (4 * rng.randrange(1, 11)) if tcp_options else []
        pkt = pkt / ScapyTCP(sport=rng.randrange(65536), dport=rng.randrange(65536),
                             seq=rng.getrandbits(32), options=opts) / Raw(payload)
    else:
        pkt = pkt / ScapyUDP(sport=rng.randrange(65536), dport=rng.randrange(65536)) / Raw(payload)
        if udp_zero:
            pkt[ScapyUDP].chksum = 0
    frame = bytes(pkt)
    if len(frame) < 60:
        frame += bytes(60 - len(frame))
    return frame


def scapy_check(data):
    """Recomputes the checksums of an egress frame with scapy."""
    from scapy.layers.inet import IP, TCP as ScapyTCP, UDP as ScapyUDP
    from scapy.layers.inet6 import IPv6
    from scapy.layers.l2 import Ether

    pkt = Ether(data)
    problems = []
    if IP in pkt:
        fresh = pkt.copy()
        del fresh[IP].chksum
        fresh = Ether(bytes(fresh))
        if fresh[IP].chksum != pkt[IP].chksum:
            problems.append(f"ip checksum {pkt[IP].chksum:#x}, scapy {fresh[IP].chksum:#x}")
    for layer in (ScapyTCP, ScapyUDP):
        if layer in pkt and (IP in pkt or IPv6 in pkt):
            if layer is ScapyUDP and pkt[layer].chksum == 0:
                continue
            fresh = pkt.copy()
            del fresh[layer].chksum
            fresh = Ether(bytes(fresh))
            if fresh[layer].chksum != pkt[layer].chksum:
                problems.append(f"{layer.__name__} checksum {pkt[layer].chksum:#x}, "
                                f"scapy {fresh[layer].chksum:#x}")
    return problems


@cocotb.test()
async def checksums_scapy(dut):
    bench = await setup(dut, 22)
    rng = bench.rng
    await bench.configure(0, layout_config())
    items = []
    kinds = ["v4tcp", "v4udp", "v6tcp", "v6udp"]
    for n in range(120):
        kind = kinds[n % 4]
        frame = scapy_frame(rng, kind, rng.randrange(0, 300), vlans=rng.choice([0, 0, 1, 2]),
                            ip_options=rng.random() < 0.3, tcp_options=rng.random() < 0.3)
        item = parse_frame(frame, rng.randrange(PORTS), rng)
        rewrite(item, rng, addrs=rng.random() < 0.7, ports=rng.random() < 0.7,
                ttl=rng.random() < 0.7, push_vlan=rng.random() < 0.2, pop_vlan=rng.random() < 0.2)
        bench.add(item)
        items.append(item)
    await bench.run()
    problems = []
    for item in items:
        problems += scapy_check(item.received)
    assert not problems, problems[:5]


@cocotb.test()
async def udp_checksum_rules(dut):
    from scapy.layers.inet import UDP as ScapyUDP
    from scapy.layers.l2 import Ether

    bench = await setup(dut, 23)
    rng = bench.rng
    await bench.configure(0, layout_config())
    cases = []

    # a zero checksum stays zero after an address and port rewrite
    for kind in ("v4udp", "v6udp"):
        frame = scapy_frame(rng, kind, 40, udp_zero=True)
        item = rewrite(parse_frame(frame, 0, rng), rng)
        cases.append(("zero", item))

    # a packet that carries 0xFFFF and is not changed keeps it
    for lane in range(2):
        while True:
            frame = bytearray(scapy_frame(rng, "v4udp", 40))
            csum_at = 14 + 20 + 6
            frame[csum_at:csum_at + 2] = b"\x00\x00"
            frame[-2:] = b"\x00\x00"
            fresh = Ether(bytes(frame))
            del fresh[ScapyUDP].chksum
            frame[-2:] = Ether(bytes(fresh))[ScapyUDP].chksum.to_bytes(2, "big")
            frame[csum_at:csum_at + 2] = b"\xff\xff"
            fresh = Ether(bytes(frame))
            del fresh[ScapyUDP].chksum
            if Ether(bytes(fresh))[ScapyUDP].chksum == 0xFFFF:
                break
        cases.append(("ffff", parse_frame(bytes(frame), lane + 1, rng)))

    # a rewrite whose result is 0x0000 goes out as 0xFFFF
    for lane in range(2):
        while True:
            frame = scapy_frame(rng, "v4udp", 40)
            item = parse_frame(frame, 3 - lane, rng)
            udp_len = int.from_bytes(frame[38:40], "big")
            pseudo = frame[26:34] + b"\x00\x11" + udp_len.to_bytes(2, "big")
            udp = bytearray(frame[34:34 + udp_len])
            udp[0:2] = b"\x00\x00"
            udp[6:8] = b"\x00\x00"
            data = pseudo + bytes(udp) + b"\x00"
            rest = model.ones_sum([int.from_bytes(data[i:i + 2], "big")
                                   for i in range(0, len(pseudo) + udp_len, 2)])
            port = (~rest) & 0xFFFF
            if port not in (0, 0xFFFF):
                break
        image = bytearray(item.image)
        l4_off = item.csum[0]["l4_off"]
        image[l4_off:l4_off + 2] = port.to_bytes(2, "big")
        item.image = bytes(image)
        cases.append(("zero-result", item))

    for _, item in cases:
        bench.add(item)
    await bench.run()
    for name, item in cases:
        got = Ether(item.received)[ScapyUDP].chksum
        want = 0 if name == "zero" else 0xFFFF
        assert got == want, f"{name}: udp checksum {got:#x}, expected {want:#x}"
        assert not scapy_check(item.received), scapy_check(item.received)


@cocotb.test()
async def checksum_odd_offsets(dut):
    bench = await setup(dut, 24)
    rng = bench.rng
    cfg = Config([rng.randrange(64) for _ in range(IMAGE_BYTES)])
    await bench.configure(0, cfg)
    for _ in range(200):
        item = random_item(rng, rng.randrange(PORTS), payload=(0, 80))
        item.csum = [{"ip_kind": rng.randrange(3), "ip_off": rng.randrange(256),
                      "l4_kind": rng.randrange(3), "l4_off": rng.randrange(256),
                      "l4_sum": rng.getrandbits(16)} for _ in range(2)]
        if rng.random() < 0.5:
            item.hdr_valid = (1 << 64) - 1
        bench.add(item)
    await bench.run()
    assert bench.done_frames == 200


# a layout with room for either IP version and either L4 header, and metadata words at the end
# under a header id that is never valid
U_ETH, U_IPV4, U_IPV6, U_TCP, U_UDP, U_META = (
    (4, 14, 0), (38, 20, 2), (58, 40, 3), (98, 20, 4), (118, 8, 5), (236, 20, 9))


def unsent_config():
    ids = [63] * IMAGE_BYTES
    for start, length, hid in (U_ETH, U_IPV4, U_IPV6, U_TCP, U_UDP, U_META):
        for k in range(start, start + length):
            ids[k] = hid
    return Config(ids)


def plain_sum(data):
    """One's-complement sum of big-endian words, written apart from the model."""
    if len(data) % 2:
        data = data + b"\x00"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
        total = (total & 0xFFFF) + (total >> 16)
    return total


def unsent_item(frame, lane, rng):
    """The parser's image of a frame without options: only extracted bytes are nonzero, and
    l4_sum is the plain sum of the addresses and of the L4 header without its checksum."""
    item = Item(SLOT_PKT, lane)
    image = bytearray(IMAGE_BYTES)
    ethertype = int.from_bytes(frame[12:14], "big")
    v6 = ethertype == 0x86DD
    ip = U_IPV6 if v6 else U_IPV4
    proto = frame[14 + 6] if v6 else frame[14 + 9]
    l4 = U_TCP if proto == 6 else U_UDP
    pos = 0
    for slot in (U_ETH, ip, l4):
        image[slot[0]:slot[0] + slot[1]] = frame[pos:pos + slot[1]]
        item.hdr_valid |= 1 << slot[2]
        pos += slot[1]
    addr = frame[22:54] if v6 else frame[26:34]
    header = bytearray(frame[pos - l4[1]:pos])
    field = 16 if l4 is U_TCP else 6
    header[field:field + 2] = b"\x00\x00"
    item.csum = [{"ip_kind": model.IP_V6 if v6 else model.IP_V4, "ip_off": ip[0],
                  "l4_kind": model.L4_TCP if l4 is U_TCP else model.L4_UDP, "l4_off": l4[0],
                  "l4_sum": plain_sum(addr + bytes(header))}, model.no_level()]
    item.image = bytes(image)
    item.frame = frame
    item.payload_off = pos
    item.containers_b = {2: rng.getrandbits(8), 3: rng.getrandbits(4), 4: 0,
                         5: rng.getrandbits(8)}
    item.ts = rng.getrandbits(32)
    return item, ip, l4


@cocotb.test()
async def unsent_bytes_keep_checksums(dut):
    """Metadata words after the L4 header and writes to headers the frame does not have
    change no checksum, because no sent byte changes."""
    bench = await setup(dut, 37)
    rng = bench.rng
    await bench.configure(0, unsent_config())
    kinds = ["v4tcp", "v4udp", "v6tcp", "v6udp"]
    cases = []
    for n in range(48):
        frame = scapy_frame(rng, kinds[n % 4], rng.randrange(0, 200))
        assert not scapy_check(frame), scapy_check(frame)
        item, ip, l4 = unsent_item(frame, rng.randrange(PORTS), rng)
        image = bytearray(item.image)
        # nonzero immediates in W59 to W63, as the default actions of the stages write them
        for word in range(59, 64):
            image[4 * word:4 * word + 4] = rng.randrange(1, 1 << 32).to_bytes(4, "big")
        # the header of the other L4 protocol and of the other IP version
        for slot in (U_UDP if l4 is U_TCP else U_TCP, U_IPV4 if ip is U_IPV6 else U_IPV6):
            image[slot[0]:slot[0] + slot[1]] = bytes(rng.randrange(1, 256)
                                                     for _ in range(slot[1]))
        item.image = bytes(image)
        bench.add(item)
        cases.append((item, frame))
    await bench.run()
    bad = [item.received.hex() for item, frame in cases if item.received != frame]
    problems = [p for item, _ in cases for p in scapy_check(item.received)]
    assert not bad and not problems, (f"{len(bad)} of {len(cases)} frames changed",
                                      problems[:4])


@cocotb.test()
async def unsent_bytes_ipv4_header(dut):
    """An IPv4 header checksum counts only the header bytes that are sent, here with the
    options popped and overwritten after the parse."""
    bench = await setup(dut, 38)
    rng = bench.rng
    ids = [63] * IMAGE_BYTES
    for start, length, hid in ((4, 14, 0), (38, 20, 2), (58, 4, 10), (98, 20, 4)):
        for k in range(start, start + length):
            ids[k] = hid
    await bench.configure(0, Config(ids))
    cases = []
    for n in range(24):
        # one option word, so that the header span reaches image bytes 58 to 61
        while True:
            frame = bytearray(scapy_frame(rng, "v4tcp", rng.randrange(0, 100), ip_options=True))
            if frame[14] & 0xF == 6:
                break
        item = Item(SLOT_PKT, rng.randrange(PORTS))
        image = bytearray(IMAGE_BYTES)
        image[4:18] = frame[0:14]
        image[38:58] = frame[14:34]
        image[58:62] = bytes(rng.randrange(1, 256) for _ in range(4))
        image[98:118] = frame[38:58]
        item.image = bytes(image)
        item.hdr_valid = (1 << 0) | (1 << 2) | (1 << 4)
        tcp = bytearray(frame[38:58])
        tcp[16:18] = b"\x00\x00"
        item.csum = [{"ip_kind": model.IP_V4, "ip_off": 38, "l4_kind": model.L4_TCP,
                      "l4_off": 98, "l4_sum": plain_sum(bytes(frame[26:34]) + bytes(tcp))},
                     model.no_level()]
        item.frame = bytes(frame)
        item.payload_off = 58
        item.containers_b = {2: rng.getrandbits(8), 3: 0, 4: 0, 5: 0}
        bench.add(item)
        cases.append((item, frame))
    await bench.run()
    for item, frame in cases:
        out = item.received
        header = bytearray(out[14:34])
        header[10:12] = b"\x00\x00"
        want = (~plain_sum(bytes(header))) & 0xFFFF
        got = int.from_bytes(out[24:26], "big")
        assert got == want, f"ipv4 checksum {got:#x}, sum of the sent header {want:#x}"
        assert out[34:54] == frame[38:58], "tcp header changed"


@cocotb.test()
async def growth_and_payload_lengths(dut):
    bench = await setup(dut, 25)
    rng = bench.rng
    cfg = Config([rng.randrange(8) for _ in range(IMAGE_BYTES)])
    await bench.configure(0, cfg)
    lengths = [0, 1, 2, 31, 32, 33, 63, 64, 65, 95, 96, 97, 255, 256, 1000, 1500, 4095,
               MTU - 256, MTU - 60]
    count = 0
    for plen in lengths:
        for bits in ((1 << 64) - 1, 0, rng.getrandbits(8) | 1):
            item = random_item(rng, rng.randrange(PORTS), hdr_bits=bits)
            item.payload_off = rng.randrange(60, 257) if plen < MTU - 256 else \
                rng.randrange(0, MTU - plen + 1)
            item.frame = bytes(rng.getrandbits(8) for _ in range(item.payload_off + plen))
            bench.add(item)
            count += 1
    await bench.run(limit=400000)
    assert bench.done_frames == count - sum(1 for item in bench.sent if item.expected is None)
    assert any(item.expected and len(item.expected) >= MTU for item in bench.sent)
    assert bench.bubbles == 0, f"{bench.bubbles} idle cycles inside frames"


@cocotb.test()
async def drop_mirror_punt(dut):
    bench = await setup(dut, 26)
    rng = bench.rng
    await bench.configure(0, layout_config(cpu_port=0x7E, cpu_queue=9))
    items = []
    for n in range(120):
        lane = rng.randrange(PORTS)
        frame = scapy_frame(rng, rng.choice(["v4tcp", "v4udp", "v6udp"]), rng.randrange(0, 200))
        item = parse_frame(frame, lane, rng)
        choice = n % 6
        if choice == 1:
            item.kind = SLOT_DROP
        elif choice == 2:
            item.containers_b[4] = 1
        elif choice == 3:
            item.containers_b[4] = 3
        elif choice == 4:
            item.kind = SLOT_PUNT
            item.image = bytes(rng.getrandbits(8) for _ in range(IMAGE_BYTES))
        elif choice == 5:
            item.hdr_valid = 0
            item.payload_off = len(item.frame)
        bench.add(item)
        items.append((choice, item))
    await bench.run()
    for choice, item in items:
        if choice in (1, 2, 5):
            assert item.expected is None
        if choice == 3:
            assert item.expected_user["drop"] == 1 and item.expected_user["mirror"] == 1
        if choice == 4:
            assert item.received == item.frame
    drops = sum(1 for c, _ in items if c in (1, 2, 5))
    assert bench.done_frames == len(items) - drops


@cocotb.test()
async def control_slots(dut):
    bench = await setup(dut, 27)
    rng = bench.rng
    await bench.configure(0, layout_config())
    for n in range(150):
        if n % 3 == 0:
            item = Item(rng.choice([SLOT_CTRL, SLOT_CTRL, SLOT_SCRUB]), rng.randrange(PORTS))
            item.ctrl = {"stage": rng.randrange(12), "op": rng.randrange(1, 8),
                         "index": rng.getrandbits(16), "status": rng.randrange(13)}
            item.words = {j: rng.getrandbits(32) for j in range(64)}
            item.hdr_valid = rng.getrandbits(64)
            bench.add(item)
        else:
            frame = scapy_frame(rng, "v4tcp", rng.randrange(0, 100))
            bench.add(rewrite(parse_frame(frame, rng.randrange(PORTS), rng), rng))
    await bench.run()
    assert bench.done_frames == 100


@cocotb.test()
async def lane_backpressure(dut):
    bench = await setup(dut, 28, refuse=0.3, ready=(0.15, 0.5, 0.9, 1.0), idle=0.0)
    rng = bench.rng
    await bench.configure(0, layout_config())
    bench.hold_lane = 2
    for n in range(400):
        frame = scapy_frame(rng, rng.choice(["v4tcp", "v6udp"]), rng.randrange(0, 500))
        bench.add(rewrite(parse_frame(frame, n % PORTS, rng), rng))

    async def release():
        await ClockCycles(dut.clk_i, 3000)
        held = len(bench.tx_expect[2])
        others = bench.done_frames
        assert held > 0 and others > 100, f"lane 2 holds {held}, others sent {others}"
        bench.hold_lane = None

    cocotb.start_soon(release())
    await bench.run(limit=400000)
    assert bench.done_frames == 400


@cocotb.test()
async def epoch_banks(dut):
    bench = await setup(dut, 29)
    rng = bench.rng
    await bench.configure(0, Config([rng.randrange(64) for _ in range(IMAGE_BYTES)], 3, 1))
    await bench.configure(1, Config([rng.randrange(64) for _ in range(IMAGE_BYTES)], 9, 2))
    for n in range(120):
        epoch = rng.randrange(2)
        item = random_item(rng, rng.randrange(PORTS), cfg_epoch=epoch)
        if n % 5 == 0:
            item.kind = SLOT_PUNT
        bench.add(item)
    await bench.run()
    assert bench.retired[0] > 20 and bench.retired[1] > 20


@cocotb.test()
async def latency(dut):
    bench = await setup(dut, 30, refuse=0.0, ready=(1.0,) * 4, idle=0.0)
    rng = bench.rng
    await bench.configure(0, layout_config())
    rows = dut.u_dut.u_pack_high
    to_row = []
    row_to_beat = []
    for n in range(12):
        frame = scapy_frame(rng, rng.choice(["v4tcp", "v6udp"]), rng.randrange(0, 500))
        item = rewrite(parse_frame(frame, n % PORTS, rng), rng)
        bench.add(item)
        marks = {}

        async def watch():
            while True:
                await FallingEdge(dut.clk_i)
                if int(rows.row_valid_o.value) and "write" not in marks:
                    marks["write"] = bench.cycle

        task = cocotb.start_soon(watch())
        await bench.run()
        task.cancel()
        to_row.append(marks["write"] - item.sent_cycle)
        row_to_beat.append(item.first_beat_cycle - marks["write"])
        await ClockCycles(dut.clk_i, 10)
    dut._log.info("slot to row write %s, row write to first beat %s, slot to first beat %s",
                  sorted(set(to_row)), sorted(set(row_to_beat)), sorted(set(bench.latencies)))
    # an idle lane starts the row and sends its first beat in the cycle the row is written
    assert max(to_row) <= 12, f"slot to row write {max(to_row)} cycles"
    assert max(row_to_beat) <= 1, f"row write to first beat {max(row_to_beat)} cycles"


class StartProbe:
    """Steers one lane so that each row arrives a chosen number of cycles from the last beat of
    the frame before, and records when every frame of the lane starts and ends.

    The lane's last but one beat of a frame is held with tready low until the cycle chosen for
    the last beat, which is planned from the slot to row latency measured on the first frame."""

    def __init__(self, bench, lane, cases, ready):
        self.bench = bench
        self.dut = bench.dut
        self.lane = lane
        self.cases = list(cases)
        self.ready = ready
        self.frames = []
        self.rows = []
        self.first_sends = []
        self.last_sends = []
        self.retires = []
        self.out_valid = {}
        self.out_ready = {}
        self.prev_valid = 0
        self.prev_ready = 0
        self.beat = None
        self.hold = False
        self.release = None
        self.issue_at = set()
        self.current = None
        self.latency = None
        bench.observer = self.observe
        bench.ready_rule = self.ready_rule
        bench.slot_gate = lambda: bench.cycle in self.issue_at

    def item(self, discard):
        rng = self.bench.rng
        frame = scapy_frame(rng, rng.choice(["v4tcp", "v6udp", "v4udp"]), rng.randrange(0, 200),
                            vlans=rng.choice([0, 1]))
        item = rewrite(parse_frame(frame, self.lane, rng), rng, push_vlan=rng.random() < 0.4)
        if discard:
            item.containers_b[4] = 1
        return item

    def queue(self, item, cycle):
        self.bench.add(item)
        self.frames.append(item)
        self.issue_at.add(cycle)
        if item.expected is not None:
            self.current = item

    def first(self):
        self.queue(self.item(False), self.bench.cycle + 1)

    def plan(self, cycle):
        """Sends the slots of the next case, and picks the cycle of the held frame's last beat
        from the row that arrives first."""
        if not self.cases:
            self.hold = False
            self.current = None
            return
        offset, discard, gap = self.cases.pop(0)
        start = cycle + 1
        if discard:
            self.queue(self.item(True), start)
            self.queue(self.item(False), start + gap)
        else:
            self.queue(self.item(False), start)
        self.release = start + self.latency - offset
        assert self.release > cycle

    def observe(self):
        dut = self.dut
        lane = self.lane
        cycle = self.bench.cycle
        valid = (int(dut.tx_tvalid_o.value) >> lane) & 1
        last = (int(dut.tx_tlast_o.value) >> lane) & 1
        sof = field(int(dut.tx_tuser_o.value), TX_USER_W * lane, 1)
        drop = field(int(dut.drop_evt_o.value), DROP_EVT_W * lane + 4, 1)
        rows = dut.u_dut.u_pack_high
        if int(rows.row_valid_o.value) and int(rows.row_lane_o.value) == lane:
            self.rows.append(cycle)
            if self.latency is None:
                self.latency = cycle - self.frames[0].sent_cycle
        if drop:
            self.retires.append(cycle - 1)
        self.out_valid[cycle] = valid
        fresh = valid and (not self.prev_valid or self.prev_ready)
        self.prev_valid = valid
        if not fresh:
            return
        self.beat = 0 if sof else self.beat + 1
        if sof:
            self.first_sends.append(cycle - 1)
        if last:
            self.last_sends.append(cycle - 1)
        sent = [f for f in self.frames if f.expected is not None]
        item = sent[len(self.first_sends) - 1]
        beats = -(-len(item.expected) // BEAT_BYTES)
        if item is self.current and self.beat == beats - 2:
            self.hold = True
            self.plan(cycle)

    def ready_rule(self, lane, take):
        if lane != self.lane:
            return take
        cycle = self.bench.cycle
        if self.hold:
            take = cycle == self.release
            self.hold = not take
        else:
            take = self.bench.rng.random() < self.ready
        self.out_ready[cycle] = int(take)
        self.prev_ready = int(take)
        return take

    def check(self):
        """Compares the start of every frame with the start rule, and returns the mismatches and
        the number of frames by the offset of their row from the end of the frame before."""
        sent = [f for f in self.frames if f.expected is not None]
        assert len(self.rows) == len(self.frames)
        assert len(self.first_sends) == len(self.last_sends) == len(sent)
        assert len(self.retires) == len(self.frames) - len(sent)
        firsts, lasts, retires = iter(self.first_sends), iter(self.last_sends), iter(self.retires)
        errors = []
        seen = {}
        end = None
        after_discard = False
        for index, (item, row) in enumerate(zip(self.frames, self.rows)):
            end_before = end
            lower = row if end is None else max(end + 1, row)
            offset = None if end is None else row - end
            if item.expected is None:
                want = lower
                got = next(retires)
                end = got
                kind = "discard"
            else:
                want = lower
                while self.out_valid[want] and not self.out_ready[want]:
                    want += 1
                got = next(firsts)
                end = next(lasts)
                kind = "after discard" if after_discard else "frame"
                blocked = want != lower
                key = (kind, "idle" if offset is None or offset > 0 else max(offset, -3), blocked)
                seen[key] = seen.get(key, 0) + 1
            if got != want:
                errors.append(f"{kind} {index}: row {row}, frame before ends {end_before}, "
                              f"start {got}, expected {want}")
            after_discard = item.expected is None
        return errors, seen


@cocotb.test()
async def lane_start_rule(dut):
    """A lane starts a frame in the cycle after the last beat of the frame before, or in the cycle
    its row arrives if that is later, whenever its output register is free, with rows in the last
    beat of the frame before, one to three cycles ahead of it and behind an idle lane, a discard
    frame in between in half of the cases, and tready low at random outside the held beats."""
    bench = await setup(dut, 39, refuse=0.0, ready=(1.0,) * 4, idle=0.0)
    rng = bench.rng
    await bench.configure(0, layout_config())
    # the slot of the frame after a discard follows the discard's slot by gap cycles
    cases = [(offset, discard, gap) for offset in (0, -1, -2, -3, 1, 3)
             for discard, gap in [(False, 2)] * 4 + [(True, gap) for gap in (2, 3, 4, 5)] * 2]
    rng.shuffle(cases)
    probe = StartProbe(bench, 0, cases, ready=0.6)
    probe.first()
    await bench.run()
    errors, seen = probe.check()
    dut._log.info("frames by kind, row offset and output held: %s", sorted(seen.items(), key=str))
    assert not errors, f"{len(errors)} of {len(probe.frames)} frames off the rule: {errors[:6]}"
    for kind in ("frame", "after discard"):
        for offset in ("idle", 0, -1, -2):
            assert seen.get((kind, offset, False), 0) + seen.get((kind, offset, True), 0) >= 2, \
                (kind, offset, seen)
    for offset in (0, -1, -2):
        assert seen.get(("frame", offset, True), 0) >= 1, (offset, seen)


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = await setup(dut, 31)
    rng = bench.rng
    cfg = layout_config()
    await bench.configure(0, cfg)
    for n in range(200):
        frame = scapy_frame(rng, rng.choice(["v4tcp", "v6udp"]), rng.randrange(0, 400))
        bench.add(rewrite(parse_frame(frame, n % PORTS, rng), rng))

    async def partial(cycles):
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            bench.step()
            assert not bench.errors, bench.errors[:5]

    await with_timeout(partial(120), 1000 * PERIOD_NS, "ns")
    assert bench.done_frames > 0 and not bench.idle_state(), "reset does not fall mid-traffic"
    held = bench.pending
    assert len(held) > 20
    bench.pending = []
    await bench.reset()

    # a slot in the first cycle after reset sees the cleared configuration
    first = random_item(rng, 1, hdr_bits=rng.getrandbits(64) | 1)
    bench.add(first)
    bench.idle = 0.0
    release = bench.cycle
    await bench.run()
    assert first.sent_cycle == release + 1
    assert first.received == first.expected

    bench.idle = 0.2
    await bench.configure(0, cfg)
    before = bench.done_frames
    bench.pending = held
    count = len(held)
    await bench.run()
    assert bench.done_frames == before + count


async def refusal_traffic(dut, seed, refuse, count=160, punts=0.0):
    bench = await setup(dut, seed, refuse=refuse, ready=(1.0,) * 4, idle=0.0, bounded=True)
    rng = bench.rng
    await bench.configure(0, layout_config())
    for n in range(count):
        frame = scapy_frame(rng, rng.choice(["v4tcp", "v6udp", "v4udp"]),
                            rng.choice([0, 10, 40, 100, 300, 1400]), vlans=rng.choice([0, 1]))
        item = rewrite(parse_frame(frame, n % PORTS, rng), rng, push_vlan=rng.random() < 0.3)
        if rng.random() < punts:
            item.kind = SLOT_PUNT
        bench.add(item)
    await bench.run()
    return bench


@cocotb.test()
async def payload_under_refusals(dut):
    """Payload reads refused at random within the bound of the port buffer."""
    bench = await refusal_traffic(dut, 32, 0.4)
    assert bench.bubbles == 0, f"{bench.bubbles} idle cycles inside frames"


@cocotb.test()
async def payload_at_refusal_bound(dut):
    """Every payload read refused as often as the port buffer may, punts included, whose
    payload starts on the first beat."""
    bench = await refusal_traffic(dut, 34, 1.0, count=200, punts=0.3)
    assert bench.bubbles == 0, f"{bench.bubbles} idle cycles inside frames"


@cocotb.test()
async def short_frames_at_line_rate(dut):
    """A 64-byte frame every cycle over the four lanes keeps every lane at its idle latency."""
    bench = await setup(dut, 36, refuse=0.5, ready=(1.0,) * 4, idle=0.0, bounded=True)
    rng = bench.rng
    await bench.configure(0, layout_config())
    for n in range(400):
        frame = scapy_frame(rng, "v4tcp", 10)
        bench.add(rewrite(parse_frame(frame, n % PORTS, rng), rng))
    await bench.run()
    figures = sorted(set(bench.latencies))
    dut._log.info("slot to first beat at line rate: %s", figures)
    assert bench.done_frames == 400 and len(figures) == 1, figures


@cocotb.test()
async def latency_under_refusals(dut):
    """On an idle lane the first beat leaves a fixed time after the slot, whatever the refusals
    within the bound and whatever the frame."""
    bench = await setup(dut, 35, ready=(1.0,) * 4, idle=0.0, bounded=True)
    rng = bench.rng
    await bench.configure(0, layout_config())
    figures = {}
    for refuse in (0.0, 0.5, 1.0):
        bench.refuse = refuse
        done = len(bench.latencies)
        for n in range(24):
            frame = scapy_frame(rng, rng.choice(["v4tcp", "v6udp", "v4udp"]),
                                rng.choice([0, 10, 40, 100, 300, 1400]))
            item = rewrite(parse_frame(frame, n % PORTS, rng), rng, push_vlan=rng.random() < 0.3)
            if n % 3 == 0:
                item.kind = SLOT_PUNT
            bench.add(item)
            await bench.run()
            await ClockCycles(dut.clk_i, 10)
        figures[refuse] = sorted(set(bench.latencies[done:]))
    dut._log.info("slot to first beat by refusal rate: %s", figures)
    assert all(f == figures[0.0] for f in figures.values()) and len(figures[0.0]) == 1, figures


# vxlan layout: outer headers, vxlan and the inner frame in frame order
V_ETH, V_IP, V_UDP, V_VXLAN, V_INNER_ETH, V_INNER_IP, V_INNER_TCP, V_INNER_UDP = (
    (0, 14, 0), (14, 20, 1), (34, 8, 2), (42, 8, 3), (50, 14, 4), (64, 20, 5), (84, 20, 6),
    (104, 8, 7))


def vxlan_config():
    ids = [63] * IMAGE_BYTES
    for start, length, hid in (V_ETH, V_IP, V_UDP, V_VXLAN, V_INNER_ETH, V_INNER_IP,
                               V_INNER_TCP, V_INNER_UDP):
        for k in range(start, start + length):
            ids[k] = hid
    return Config(ids)


def vxlan_packet(rng, inner_l4, payload_len, outer_zero=False):
    from scapy.layers.inet import IP, TCP as ScapyTCP, UDP as ScapyUDP
    from scapy.layers.l2 import Ether
    from scapy.layers.vxlan import VXLAN
    from scapy.packet import Raw

    def addr(prefix):
        return f"{prefix}.{rng.randrange(256)}.{rng.randrange(256)}.{rng.randrange(1, 255)}"

    outer = ScapyUDP(sport=rng.randrange(49152, 65536), dport=4789)
    if outer_zero:
        outer.chksum = 0
    inner = ScapyTCP(sport=rng.randrange(65536), dport=rng.randrange(65536),
                     seq=rng.getrandbits(32)) if inner_l4 == "tcp" else \
        ScapyUDP(sport=rng.randrange(65536), dport=rng.randrange(65536))
    payload = bytes(rng.getrandbits(8) for _ in range(payload_len))
    return (Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")
            / IP(src=addr("10"), dst=addr("10"), ttl=64, id=rng.randrange(65536))
            / outer / VXLAN(vni=rng.randrange(1 << 24))
            / Ether(src="02:00:00:00:01:01", dst="02:00:00:00:01:02")
            / IP(src=addr("172"), dst=addr("192"), ttl=rng.randrange(2, 255),
                 id=rng.randrange(65536))
            / inner / Raw(payload))


def parse_vxlan(frame, lane, rng):
    """Fills the image as the parser would for a vxlan frame, with both checksum levels."""
    item = Item(SLOT_PKT, lane)
    image = bytearray(rng.getrandbits(8) for _ in range(IMAGE_BYTES))
    inner_l4 = V_INNER_TCP if frame[V_INNER_IP[0] + 9] == 6 else V_INNER_UDP
    pos = 0
    valid = 0
    for slot in (V_ETH, V_IP, V_UDP, V_VXLAN, V_INNER_ETH, V_INNER_IP, inner_l4):
        image[slot[0]:slot[0] + slot[1]] = frame[pos:pos + slot[1]]
        valid |= 1 << slot[2]
        pos += slot[1]
    outer = {"ip_kind": model.IP_V4, "ip_off": V_IP[0], "l4_kind": model.L4_UDP,
             "l4_off": V_UDP[0], "l4_sum": 0}
    inner = {"ip_kind": model.IP_V4, "ip_off": V_INNER_IP[0],
             "l4_kind": model.L4_TCP if inner_l4 is V_INNER_TCP else model.L4_UDP,
             "l4_off": inner_l4[0], "l4_sum": 0}
    sent = model.sent_bytes(vxlan_config().hdr_ids, valid)
    for level in (outer, inner):
        level["l4_sum"] = model.level_sum(image, level, sent)
    item.image = bytes(image)
    item.hdr_valid = valid
    item.csum = [outer, inner]
    item.frame = frame
    item.payload_off = pos
    item.containers_b = {2: rng.getrandbits(8), 3: rng.getrandbits(4), 4: 0,
                         5: rng.getrandbits(8)}
    item.ts = rng.getrandbits(32)
    return item


def rewrite_vxlan(item, pkt, rng, outer=True, inner=True):
    """Rewrites fields in the image and in the scapy packet alike; returns the frame that scapy
    builds with every checksum recomputed, except a zero outer UDP checksum."""
    from scapy.layers.inet import IP, TCP as ScapyTCP, UDP as ScapyUDP

    image = bytearray(item.image)
    outer_ip, inner_ip = pkt.getlayer(IP, 1), pkt.getlayer(IP, 2)
    outer_udp = pkt.getlayer(ScapyUDP, 1)
    inner_l4 = pkt.getlayer(ScapyTCP, 1)
    if inner_l4 is None:
        inner_l4 = pkt.getlayer(ScapyUDP, 2)
    inner_off = item.csum[1]["l4_off"]

    def new_addr():
        return ".".join(str(rng.randrange(1, 255)) for _ in range(4))

    def put_addr(layer, name, offset):
        value = new_addr()
        setattr(layer, name, value)
        image[offset:offset + 4] = bytes(int(x) for x in value.split("."))

    if outer:
        put_addr(outer_ip, "src", V_IP[0] + 12)
        put_addr(outer_ip, "dst", V_IP[0] + 16)
        outer_udp.sport = rng.randrange(65536)
        image[V_UDP[0]:V_UDP[0] + 2] = outer_udp.sport.to_bytes(2, "big")
    if inner:
        put_addr(inner_ip, "src", V_INNER_IP[0] + 12)
        put_addr(inner_ip, "dst", V_INNER_IP[0] + 16)
        inner_ip.ttl = (inner_ip.ttl - 1) & 0xFF
        image[V_INNER_IP[0] + 8] = inner_ip.ttl
        inner_l4.sport = rng.randrange(65536)
        inner_l4.dport = rng.randrange(65536)
        image[inner_off:inner_off + 2] = inner_l4.sport.to_bytes(2, "big")
        image[inner_off + 2:inner_off + 4] = inner_l4.dport.to_bytes(2, "big")
    item.image = bytes(image)

    for layer in (outer_ip, inner_ip, inner_l4):
        del layer.chksum
    if outer_udp.chksum != 0:
        del outer_udp.chksum
    return bytes(pkt)


def vxlan_case(rng, lane, inner_l4, outer=True, inner=True, outer_zero=False):
    from scapy.layers.l2 import Ether

    pkt = vxlan_packet(rng, inner_l4, rng.randrange(0, 400), outer_zero)
    frame = bytes(pkt)
    item = parse_vxlan(frame, lane, rng)
    want = rewrite_vxlan(item, Ether(frame), rng, outer, inner)
    return item, frame, want


def outer_udp_csum(data):
    return int.from_bytes(data[V_UDP[0] + 6:V_UDP[0] + 8], "big")


@cocotb.test()
async def vxlan_scapy(dut):
    bench = await setup(dut, 33)
    rng = bench.rng
    await bench.configure(0, vxlan_config())
    cases = []
    for n in range(120):
        inner_l4 = "tcp" if n % 2 else "udp"
        item, frame, want = vxlan_case(rng, rng.randrange(PORTS), inner_l4,
                                       outer=rng.random() < 0.8, inner=rng.random() < 0.8)
        assert outer_udp_csum(frame) != 0
        bench.add(item)
        cases.append((item, want))
    await bench.run()
    for item, want in cases:
        assert item.received == want, f"egress {item.received.hex()}, scapy {want.hex()}"
        assert not scapy_check(item.received), scapy_check(item.received)


@cocotb.test()
async def vxlan_outer_zero(dut):
    bench = await setup(dut, 34)
    rng = bench.rng
    await bench.configure(0, vxlan_config())
    cases = []
    for n in range(40):
        item, frame, want = vxlan_case(rng, n % PORTS, "tcp" if n % 2 else "udp",
                                       outer_zero=True)
        assert outer_udp_csum(frame) == 0
        bench.add(item)
        cases.append((item, want))
    await bench.run()
    for item, want in cases:
        assert outer_udp_csum(item.received) == 0, "outer udp checksum left zero"
        assert item.received == want, f"egress {item.received.hex()}, scapy {want.hex()}"


@cocotb.test()
async def vxlan_inner_only(dut):
    bench = await setup(dut, 35)
    rng = bench.rng
    await bench.configure(0, vxlan_config())
    cases = []
    for n in range(60):
        item, frame, want = vxlan_case(rng, n % PORTS, "tcp" if n % 2 else "udp", outer=False)
        bench.add(item)
        cases.append((item, frame, want))
    await bench.run()
    changed = 0
    for item, frame, want in cases:
        assert item.received[:V_UDP[0] + 6] == frame[:V_UDP[0] + 6], "outer headers changed"
        changed += outer_udp_csum(item.received) != outer_udp_csum(frame)
        assert item.received == want, f"egress {item.received.hex()}, scapy {want.hex()}"
    assert changed == len(cases), f"outer checksum changed in {changed} of {len(cases)} frames"


@cocotb.test()
async def header_rows_deep(dut):
    """Fills one lane to its credit count while its egress is held."""
    bench = await setup(dut, 36, refuse=0.2, idle=0.0)
    rng = bench.rng
    await bench.configure(0, layout_config())
    credits = bench.credits_max
    lane = 1
    bench.hold_lane = lane
    count = credits + 40
    for n in range(count):
        frame = scapy_frame(rng, rng.choice(["v4tcp", "v4udp", "v6udp"]), rng.randrange(0, 60))
        bench.add(rewrite(parse_frame(frame, lane, rng), rng))
    deepest = 0

    async def watch():
        nonlocal deepest
        while bench.hold_lane is not None:
            await FallingEdge(dut.clk_i)
            deepest = max(deepest, credits - bench.credits[lane])
            if deepest == credits:
                await ClockCycles(dut.clk_i, 200)
                assert bench.done_frames == 0
                bench.hold_lane = None

    cocotb.start_soon(watch())
    await bench.run(limit=400000)
    assert deepest == credits, f"{deepest} frames in flight, {credits} credits"
    assert bench.done_frames == count
