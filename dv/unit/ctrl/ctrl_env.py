import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

PERIOD_NS = 2

# register offsets
ID = 0x0000
BUILD = 0x0004
STATUS = 0x0008
EPOCH = 0x000C
CMD_DATA = 0x0010
CMD_LEVEL = 0x0014
CMD_CTRL = 0x0018
RSP_STATUS = 0x0020
RSP_DATA0 = 0x0024
RSP_POP = 0x0034
IRQ_STATUS = 0x0040
IRQ_ENABLE = 0x0044
SCRUB_INTERVAL = 0x0048
SCRUB_INDEX = 0x004C
INFLIGHT = 0x0050
RX_DROP = 0x0100
PERR = 0x0180
TX_DROP = 0x01A0
ECC_SBE = 0x01C0
ECC_DBE = 0x01C4
ECC_DBE_LOC = 0x01C8

ID_VALUE = 0x4C475301

# opcodes
OP_ARG = 0x01
OP_CFG_WRITE = 0x02
OP_COMMIT = 0x03
OP_EXACT_INSERT = 0x04
OP_EXACT_DELETE = 0x05
OP_TCAM_WRITE = 0x06
OP_REG_READ = 0x07
OP_REG_WRITE = 0x08
OP_COUNTER_READ = 0x09
OP_METER_CFG = 0x0A
OP_EXACT_SEED = 0x0B
OP_METER_READ = 0x0C
OPCODES = range(OP_ARG, OP_METER_READ + 1)

# status codes
ST_OK = 0
ST_DUP = 1
ST_FULL = 2
ST_MISSING = 3
ST_BAD_INDEX = 4
ST_BAD_STAGE = 5
ST_BAD_OPCODE = 6
ST_RESERVED = 7
ST_BUSY = 8
ST_ARG_ERROR = 9
ST_ECC_ERROR = 10
ST_LOCKED = 11
ST_BAD_ARRAY = 12

# control slot operations
CTRL_REG_READ = 1
CTRL_REG_WRITE = 2
CTRL_CNT_READ = 3
CTRL_METER_CFG = 4
CTRL_TCAM_WRITE = 5
CTRL_METER_READ = 6
CTRL_SCRUB = 7

TBL_INSERT = 0
TBL_DELETE = 1
TBL_SEED = 2

# configuration targets: (stage addressed, entries, chunks)
CFG_TARGETS = {
    0: (False, 128, 3),
    1: (False, 256, 1),
    2: (False, 1, 1),
    3: (False, 16, 1),
    4: (False, 1, 1),
    5: (True, 8, 1),
    6: (True, 1, 2),
    7: (True, 1, 1),
    8: (True, 256, 24),
    9: (True, 8, 3),
}

ARG_SLOTS = 24
NUM_COUNTERS = 1024
NUM_METERS = 512
SCRUB_WRAP = 16384

# cycles from an accepted command to the next presented request and from any accepted
# request to the next command
NUM_PORTS = 4
SLOT_SPACING = NUM_PORTS + 1

OKAY = AxiResp.OKAY
SLVERR = AxiResp.SLVERR
DECERR = AxiResp.DECERR


def build_params():
    """Build parameters, passed by the runner as plusargs."""
    params = {"NUM_STAGES": 8, "EXACT_DEPTH": 1024, "TCAM_ENTRIES": 128, "SALU_DEPTH": 4096}
    for name in params:
        if name in cocotb.plusargs:
            params[name] = int(cocotb.plusargs[name])
    return params


class Struct:
    """Packed struct layout, fields given most significant first as in SystemVerilog."""

    def __init__(self, *fields):
        self.fields = []
        pos = sum(w for _, w in fields)
        self.width = pos
        for name, width in fields:
            pos -= width
            self.fields.append((name, pos, width))

    def pack(self, **values):
        word = 0
        for name, pos, width in self.fields:
            value = values.pop(name, 0)
            assert 0 <= value < (1 << width), (name, value)
            word |= value << pos
        assert not values, values
        return word

    def unpack(self, word):
        return {name: (word >> pos) & ((1 << width) - 1) for name, pos, width in self.fields}


CFG = Struct(("valid", 1), ("stage", 4), ("target", 5), ("index", 16), ("chunk", 5), ("last", 1),
             ("data", 96))
COMMIT = Struct(("parse_load", 1), ("load", 1), ("bank", 1), ("switch", 1))
CTRL_REQ = Struct(("scrub", 1), ("stage", 4), ("op", 4), ("array", 1), ("clear", 1), ("index", 16),
                  ("operand", 256))
CTRL_RSP = Struct(("valid", 1), ("status", 4), ("data", 128))
TBL_REQ = Struct(("op", 2), ("key", 128), ("action", 8), ("data", 32))
TBL_RSP = Struct(("valid", 1), ("status", 4), ("moves", 4))
RX_EVT = Struct(("valid", 1), ("reason", 3))
PERR_EVT = Struct(("valid", 1), ("perr", 3), ("policy", 2))
TX_EVT = Struct(("valid", 1), ("port", 2), ("reason", 2))
ECC_SUM = Struct(("sbe", 4), ("dbe", 4), ("dbe_valid", 1), ("dbe_unit", 3), ("dbe_index", 16))
ECC_COUNT_MAX = 15


def ecc_sum(stage=0, sbe=0, dbe=0, unit=0, index=0):
    """One stage's ECC summary of a cycle, placed at its position in the input word."""
    word = ECC_SUM.pack(sbe=sbe, dbe=dbe, dbe_valid=int(dbe > 0), dbe_unit=unit if dbe else 0,
                        dbe_index=index if dbe else 0)
    return word << (ECC_SUM.width * stage)


def desc(opcode, tag=0, stage=0, count=0, index=0, array=0, clear=0, target=0, imm_lo=0, imm_hi=0,
         rsvd0=0, rsvd1=0):
    w0 = opcode | tag << 8 | stage << 16 | count << 20 | rsvd0 << 25
    w1 = index | array << 16 | clear << 20 | target << 24 | rsvd1
    return [w0 & 0xFFFFFFFF, w1 & 0xFFFFFFFF, imm_lo, imm_hi]


def arg_desc(slot, data, tag=0, stage=0):
    return [OP_ARG | tag << 8 | stage << 16 | slot << 20,
            data & 0xFFFFFFFF, (data >> 32) & 0xFFFFFFFF, (data >> 64) & 0xFFFFFFFF]


def split_slots(value, count):
    return [(value >> (96 * i)) & ((1 << 96) - 1) for i in range(count)]


class StageModel:
    """State of one stage as the control plane sees it through slots and the table channel."""

    def __init__(self, rng):
        self.regs = [{}, {}]
        self.counters = {}
        self.meters = {}
        self.tcam = {}
        self.exact = {}
        self.capacity = 1 << 20
        self.seeds = (0, 0)
        self.ecc_bad = set()
        self.last_moves = None
        self.rng = rng

    def ctrl(self, req):
        op, index = req["op"], req["index"]
        operand = req["operand"]
        if (op, index) in self.ecc_bad:
            return ST_ECC_ERROR, 0
        if op == CTRL_REG_READ:
            return ST_OK, self.regs[req["array"]].get(index, 0)
        if op == CTRL_REG_WRITE:
            old = self.regs[req["array"]].get(index, 0)
            self.regs[req["array"]][index] = operand & ((1 << 64) - 1)
            return ST_OK, old
        if op == CTRL_CNT_READ:
            packets, octets = self.counters.get(index, (0, 0))
            if req["clear"]:
                self.counters[index] = (0, 0)
            return ST_OK, packets | octets << 64
        if op == CTRL_METER_CFG:
            cbs = (operand >> 32) & 0xFFFFFFFF
            pbs = (operand >> 96) & 0xFFFFFFFF
            self.meters[index] = (operand, cbs, pbs)
            return ST_OK, 0
        if op == CTRL_METER_READ:
            _, tc, tp = self.meters.get(index, (0, 0, 0))
            return ST_OK, tc | tp << 32
        if op == CTRL_TCAM_WRITE:
            self.tcam[index] = operand
            return ST_OK, 0
        raise AssertionError(f"unexpected control op {op}")

    def table(self, req):
        key = req["key"]
        if req["op"] == TBL_INSERT:
            if key in self.exact:
                return ST_DUP, 0
            if len(self.exact) >= self.capacity:
                return ST_FULL, 0
            self.exact[key] = (req["action"], req["data"])
            self.last_moves = self.rng.randrange(9)
            return ST_OK, self.last_moves
        if req["op"] == TBL_DELETE:
            if key not in self.exact:
                return ST_MISSING, 0
            del self.exact[key]
            return ST_OK, 0
        if req["op"] == TBL_SEED:
            if self.exact:
                return ST_LOCKED, 0
            self.seeds = (key & 0xFFFFFFFF, (key >> 32) & 0xFFFFFFFF)
            return ST_OK, 0
        raise AssertionError(f"unexpected table op {req['op']}")


class Env:
    """Clock, reset, the pipeline stand-in and the AXI4-Lite master around lgs_ctrl."""

    def __init__(self, dut, seed=1, params=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.params = params or build_params()
        self.stages = self.params["NUM_STAGES"]
        self.model = [StageModel(self.rng) for _ in range(self.stages)]
        self.cycle = 0
        self.slot_ready_prob = 1.0
        self.slot_latency = (20, 40)
        self.tbl_ready_prob = 0.7
        self.tbl_latency = (5, 64)
        self.busy_cycles = (0, 10)
        # the parser loads its idle bank at parse_load without raising busy, so busy after
        # parse_load is off by default and only checks that the engine still waits for it
        self.parse_busy_cycles = (0, 0)
        self.ctrl_hold = False
        self.clear_logs()
        self._axil = None
        self.pending_ctrl = []
        self.pending_tbl = []
        self.busy_until = -1
        self.event_queue = []
        self.admit_queue = []
        self.in_reset = True
        self.rsp_present = False
        self.last_accept = None
        self.scrub_space = SLOT_SPACING
        self.presenting = False
        self.waiting = (0, 0)
        logging.getLogger("cocotb.lgs_ctrl_tb").setLevel(logging.WARNING)

    def clear_logs(self):
        self.cfg_beats = []
        self.commits = []
        self.ctrl_reqs = []
        self.scrubs = []
        self.presented = []
        self.spacing_errors = []
        self.tbl_reqs = []
        self.busy_log = []
        self.w_handshakes = []
        self.tbl_rsp_cycles = []
        self.rsp_arrivals = []

    @property
    def axil(self):
        if self._axil is None:
            bus = AxiLiteBus.from_prefix(self.dut, "s_axil")
            self._axil = AxiLiteMaster(bus, self.dut.clk, self.dut.rst_n, reset_active_level=False)
            self._axil.write_if.log.setLevel(logging.WARNING)
            self._axil.read_if.log.setLevel(logging.WARNING)
        return self._axil

    def idle_inputs(self):
        d = self.dut
        d.init_done.value = 0
        d.commit_busy.value = 0
        d.admit_valid.value = 0
        d.admit_bank.value = 0
        d.retire_valid.value = 0
        d.retire_bank.value = 0
        d.ctrl_req_ready.value = 0
        d.ctrl_rsp.value = 0
        d.tbl_req_ready.value = 0
        d.tbl_rsp.value = 0
        d.rx_drop_evt.value = 0
        d.perr_evt.value = 0
        d.tx_drop_evt.value = 0
        d.ecc_sum.value = 0

    async def start(self, sweep=25, raw_axi=False):
        d = self.dut
        self.idle_inputs()
        d.rst_n.value = 0
        if raw_axi:
            for name in ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready",
                         "araddr", "arprot", "arvalid", "rready"):
                getattr(d, f"s_axil_{name}").value = 0
        cocotb.start_soon(Clock(d.clk, PERIOD_NS, unit="ns").start())
        cocotb.start_soon(self._pipeline())
        if raw_axi:
            self.in_reset = True
            return
        _ = self.axil
        await self.reset(sweep)

    async def reset(self, sweep=25, hold=4):
        d = self.dut
        d.rst_n.value = 0
        d.init_done.value = 0
        self.in_reset = True
        for _ in range(hold):
            await RisingEdge(d.clk)
        d.rst_n.value = 1
        self.in_reset = False
        for _ in range(sweep):
            await RisingEdge(d.clk)
        d.init_done.value = 1
        for _ in range(2):
            await RisingEdge(d.clk)

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    # pipeline stand-in: drives inputs after each edge, samples handshakes in the read-only phase
    async def _pipeline(self):
        d = self.dut
        tbl_rsp_w = TBL_RSP.width
        while True:
            await RisingEdge(d.clk)
            self.cycle += 1
            c = self.cycle

            if self.in_reset:
                self.pending_ctrl.clear()
                self.pending_tbl.clear()
                self.busy_until = -1
                d.commit_busy.value = 0
                d.ctrl_rsp.value = 0
                d.tbl_rsp.value = 0
                d.ctrl_req_ready.value = 0
                d.tbl_req_ready.value = 0
                self.last_accept = None
                self.scrub_space = SLOT_SPACING
                self.presenting = False
                self.waiting = (0, 0)
                await ReadOnly()
                continue

            ready = 0 if self.ctrl_hold else int(self.rng.random() < self.slot_ready_prob)
            d.ctrl_req_ready.value = ready
            rsp = 0
            for item in list(self.pending_ctrl):
                if item[0] <= c:
                    self.pending_ctrl.remove(item)
                    rsp = CTRL_RSP.pack(valid=1, status=item[1], data=item[2])
                    break
            d.ctrl_rsp.value = rsp

            tbl_ready = 0
            for s in range(self.stages):
                if self.rng.random() < self.tbl_ready_prob:
                    tbl_ready |= 1 << s
            d.tbl_req_ready.value = tbl_ready
            tbl_rsp = 0
            for item in list(self.pending_tbl):
                if item[0] <= c:
                    self.pending_tbl.remove(item)
                    tbl_rsp |= TBL_RSP.pack(valid=1, status=item[2], moves=item[3]) << (tbl_rsp_w *
                                                                                    item[1])
                    self.tbl_rsp_cycles.append(c)
            d.tbl_rsp.value = tbl_rsp

            busy = int(c <= self.busy_until)
            d.commit_busy.value = busy
            if busy:
                self.busy_log.append(c)

            admit = self.admit_queue.pop(0) if self.admit_queue else None
            d.admit_valid.value = 0
            d.retire_valid.value = 0
            if admit is not None:
                kind, bank = admit
                if kind == "admit":
                    d.admit_valid.value = 1
                    d.admit_bank.value = bank
                else:
                    d.retire_valid.value = 1
                    d.retire_bank.value = bank

            evt = self.event_queue.pop(0) if self.event_queue else {}
            d.rx_drop_evt.value = evt.get("rx", 0)
            d.perr_evt.value = evt.get("perr", 0)
            d.tx_drop_evt.value = evt.get("tx", 0)
            d.ecc_sum.value = evt.get("ecc", 0)

            await ReadOnly()

            if int(d.s_axil_wvalid.value) and int(d.s_axil_wready.value):
                self.w_handshakes.append(c)
            rsp_present = not int(d.u_dut.u_host.rsp_empty.value)
            if rsp_present and not self.rsp_present:
                self.rsp_arrivals.append(c)
            self.rsp_present = rsp_present

            cfg = CFG.unpack(int(d.cfg.value))
            if cfg["valid"]:
                self.cfg_beats.append(dict(cfg, cycle=c))

            commit = COMMIT.unpack(int(d.commit.value))
            if commit["load"] or commit["parse_load"] or commit["switch"]:
                self.commits.append(dict(commit, cycle=c, epoch_bank=int(d.epoch_bank.value),
                                         busy=c <= self.busy_until))
            # the stages' copy after load, and busy after parse_load when a test asks for it
            if commit["load"] or commit["parse_load"]:
                lo, hi = self.busy_cycles if commit["load"] else self.parse_busy_cycles
                length = self.rng.randint(lo, hi)
                if length:
                    self.busy_until = c + length

            self._check_spacing(c, ready)

            if int(d.ctrl_req_valid.value) and ready:
                req = CTRL_REQ.unpack(int(d.ctrl_req.value))
                req["cycle"] = c
                if req["scrub"]:
                    self.scrubs.append(req)
                else:
                    self.ctrl_reqs.append(req)
                    status, data = self.model[req["stage"]].ctrl(req)
                    req["result"] = (status, data)
                    due = c + self.rng.randint(*self.slot_latency)
                    self.pending_ctrl.append((due, status, data))

            valid = int(d.tbl_req_valid.value)
            if valid & tbl_ready:
                stage = (valid & tbl_ready).bit_length() - 1
                req = TBL_REQ.unpack(int(d.tbl_req.value))
                req["stage"] = stage
                req["cycle"] = c
                req["valid_mask"] = valid
                self.tbl_reqs.append(req)
                status, moves = self.model[stage].table(req)
                req["result"] = (status, moves)
                due = c + self.rng.randint(*self.tbl_latency)
                self.pending_tbl.append((due, stage, status, moves))

    def _check_spacing(self, c, ready):
        """Slot spacing on ctrl_req, checked from the command and scrub requests that wait.

        After a command accepted in cycle a, the next request is presented in cycle a + 5 at the
        earliest, and a command comes 5 cycles after any accepted request at the earliest. A
        scrub after a scrub accepted in cycle a comes in cycle a + min(SCRUB_INTERVAL, 5) at the
        earliest, with the interval of cycle a. A request is presented in the first cycle it may
        be that follows a cycle in which it waits, and a waiting command goes first.
        """
        d = self.dut
        scrub_unit = d.u_dut.u_engine.u_scrub
        valid = int(d.ctrl_req_valid.value)
        cmd_wait, scrub_wait = self.waiting
        started = self.last_accept is not None
        cmd_due = not started or c >= self.last_accept + SLOT_SPACING
        scrub_due = not started or c >= self.last_accept + self.scrub_space
        scrub = CTRL_REQ.unpack(int(d.ctrl_req.value))["scrub"] if valid else 0
        if valid and not self.presenting:
            after = c - self.last_accept if started else None
            self.presented.append({"cycle": c, "scrub": scrub, "after": after})
            if started:
                if not (cmd_wait or scrub_wait):
                    self.spacing_errors.append(f"cycle {c}: presented with nothing waiting")
                elif scrub != (not cmd_wait):
                    self.spacing_errors.append(f"cycle {c}: scrub {scrub} with a command waiting "
                                               f"{cmd_wait}")
                elif not (scrub_due if scrub else cmd_due):
                    self.spacing_errors.append(f"cycle {c}: scrub {scrub} presented {after} "
                                               f"cycles after an accept")
            self.presenting = True
        elif not valid and started and (cmd_due if cmd_wait else scrub_wait and scrub_due):
            self.spacing_errors.append(f"cycle {c}: waiting request not presented, command "
                                       f"{cmd_wait}, last accept {self.last_accept}")
        self.waiting = (int(scrub_unit.cmd_valid_i.value), int(scrub_unit.pending_q.value))
        if valid and ready:
            interval = int(scrub_unit.interval_i.value)
            self.last_accept = c
            self.scrub_space = min(max(interval, 1), SLOT_SPACING) if scrub else SLOT_SPACING
            self.presenting = False

    # firmware-style access
    async def write(self, addr, value):
        rsp = await self.axil.write(addr, value.to_bytes(4, "little"))
        return rsp.resp

    async def read(self, addr):
        rsp = await self.axil.read(addr, 4)
        return int.from_bytes(rsp.data, "little"), rsp.resp

    async def read_ok(self, addr):
        value, resp = await self.read(addr)
        assert resp == OKAY, f"read 0x{addr:04x} gave {resp}"
        return value

    async def send(self, words):
        resps = []
        for w in words:
            resps.append(await self.write(CMD_DATA, w))
        assert all(r == OKAY for r in resps[:3]), resps
        return resps[3]

    async def response(self, poll_limit=2000):
        for _ in range(poll_limit):
            status = await self.read_ok(RSP_STATUS)
            if status >> 31:
                break
        else:
            raise AssertionError("no response")
        data = 0
        for i in range(4):
            data |= await self.read_ok(RSP_DATA0 + 4 * i) << (32 * i)
        assert await self.write(RSP_POP, 0) == OKAY
        return {
            "status": status & 0xF,
            "moves": (status >> 4) & 0xF,
            "opcode": (status >> 8) & 0xFF,
            "tag": (status >> 16) & 0xFF,
            "rsvd": (status >> 24) & 0x7F,
            "data": data,
        }

    async def command(self, words):
        assert await self.send(words) == OKAY
        return await self.response()

    async def args(self, value, count, tag=0):
        for slot, chunk in enumerate(split_slots(value, count)):
            rsp = await self.command(arg_desc(slot, chunk, tag=tag))
            assert rsp["status"] == ST_OK and rsp["opcode"] == OP_ARG, rsp

    async def exact_insert(self, stage, key, action, data, tag=0):
        await self.args(key, 2)
        return await self.command(desc(OP_EXACT_INSERT, tag=tag, stage=stage, count=2,
                                       imm_lo=action, imm_hi=data))

    async def exact_delete(self, stage, key, tag=0):
        await self.args(key, 2)
        return await self.command(desc(OP_EXACT_DELETE, tag=tag, stage=stage, count=2))

    async def commit(self, tag=0):
        return await self.command(desc(OP_COMMIT, tag=tag))

    def drive_events(self, events):
        self.event_queue.extend(events)
