"""Cycle driver and checker of lgs_cntmtr against the model."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from cntmtr_model import Counters, Meters

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "salu"))
from secded_model import code_width, encode  # noqa: E402

LATENCY = 5
EVT_LATENCY = 3
COUNTERS = 1024
METERS = 512
CTRL_OPS = {"cnt_read": 3, "mtr_cfg": 4, "mtr_read": 6, "scrub": 7}
ST_OK, ST_ECC = 0, 10
UNIT_COUNTER, UNIT_METER = 4, 5
EVT_PORTS = ("cnt_ecc_evt_o", "mtr_ecc_evt_o")
HALF_W = 64
HALF_CODE_W = code_width(HALF_W)
MTR_W = 257
MTR_CODE_W = code_width(MTR_W)


def ecc_event(evt, unit):
    dbe, index = evt
    return 1 << 20 | dbe << 19 | unit << 16 | index


def counter_code(pkts, byts):
    lo = (pkts & 0xFFFFFFFF) | (byts & 0xFFFFFFFF) << 32
    hi = (pkts >> 32) | (byts >> 32) << 32
    return encode(lo, HALF_W) | encode(hi, HALF_W) << HALF_CODE_W


class CntMtrBench:
    def __init__(self, dut, seed, cycle_limit=300_000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cnt = Counters()
        self.mtr = Meters()
        self.cycle = 0
        self.time = 1000
        self.cycle_limit = cycle_limit
        self.expect = {}
        self.raw_events = {}
        self.colors = []
        self.results = []
        self.events = []
        self.touched_cnt = {}
        self.touched_mtr = {}

    async def start(self, fill=None):
        dut = self.dut
        dut.clk_i.value = 0
        dut.rst_ni.value = 0
        self._idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        await FallingEdge(dut.clk_i)
        if fill is not None:
            for i in range(COUNTERS):
                dut.u_cnt.u_ram.mem_q[i].value = fill(2 * HALF_CODE_W)
            for i in range(METERS):
                dut.u_mtr.u_ram.mem_q[i].value = fill(MTR_CODE_W)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        waited = 0
        while not int(dut.init_done_o.value):
            await FallingEdge(dut.clk_i)
            waited += 1
            assert waited <= COUNTERS + 16, "init_done_o not raised after the sweep"
        assert waited >= COUNTERS - 1, f"init_done_o after {waited} cycles"

    async def reset(self, fill=None):
        """Reset in mid-operation: nothing may come out, and the sweep runs again."""
        dut = self.dut
        self._idle()
        dut.rst_ni.value = 0
        await FallingEdge(dut.clk_i)
        for name in ["color_valid_o", "ctl_rvalid_o", "init_done_o"]:
            assert int(getattr(dut, name).value) == 0, f"{name} set in reset"
        for port in EVT_PORTS:
            assert not int(getattr(dut, port).value) >> 20 & 1, f"{port} set in reset"
        if fill is not None:
            for i in range(COUNTERS):
                dut.u_cnt.u_ram.mem_q[i].value = fill(2 * HALF_CODE_W)
            for i in range(METERS):
                dut.u_mtr.u_ram.mem_q[i].value = fill(MTR_CODE_W)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        waited = 0
        while not int(dut.init_done_o.value):
            await FallingEdge(dut.clk_i)
            waited += 1
            assert not int(dut.color_valid_o.value) and not int(dut.ctl_rvalid_o.value), \
                "output during the sweep"
            for port in EVT_PORTS:
                assert not int(getattr(dut, port).value) >> 20 & 1, f"{port} set during the sweep"
            assert waited <= COUNTERS + 16, "init_done_o not raised after the sweep"
        self.cnt = Counters()
        self.mtr = Meters()
        self.expect = {}
        self.raw_events = {}
        self.colors = []
        self.results = []

    def _idle(self):
        dut = self.dut
        for name in ["req_valid_i", "cnt_en_i", "cnt_index_i", "bytes_i", "mtr_en_i", "mtr_index_i",
                     "color_in_i", "ctl_valid_i", "ctl_op_i", "ctl_index_i", "ctl_clear_i",
                     "ctl_wdata_i"]:
            getattr(dut, name).value = 0
        dut.time_i.value = self.time & 0xFFFFFFFF

    async def step(self, req=None, ctl=None, advance=1):
        """req = (cnt_index or None, nbytes, mtr_index or None, color_in); ctl = (op, index, clear, wdata)."""
        dut = self.dut
        self._idle()
        t = self.cycle
        now = self.time & 0xFFFFFFFF
        exp = {}
        cnt_evt = mtr_evt = None
        if req is not None:
            cnt_index, nbytes, mtr_index, color_in = req
            dut.req_valid_i.value = 1
            dut.bytes_i.value = nbytes
            dut.color_in_i.value = color_in
            if cnt_index is not None:
                dut.cnt_en_i.value = 1
                dut.cnt_index_i.value = cnt_index
                self.touched_cnt[cnt_index] = t
                cnt_evt = self.cnt.packet(cnt_index, nbytes)
            if mtr_index is not None:
                dut.mtr_en_i.value = 1
                dut.mtr_index_i.value = mtr_index
                self.touched_mtr[mtr_index] = t
                color, mtr_evt = self.mtr.packet(mtr_index, now, nbytes, color_in)
                exp["color"] = color
        if ctl is not None:
            op, index, clear, wdata = ctl
            dut.ctl_valid_i.value = 1
            dut.ctl_op_i.value = CTRL_OPS[op]
            dut.ctl_index_i.value = index
            dut.ctl_clear_i.value = clear
            dut.ctl_wdata_i.value = wdata
            self.touched_cnt[index % COUNTERS] = t
            self.touched_mtr[index % METERS] = t
            if op == "cnt_read":
                rdata, dbe, cnt_evt = self.cnt.read(index % COUNTERS, clear)
            elif op == "mtr_cfg":
                rdata, dbe, mtr_evt = self.mtr.configure(index % METERS, wdata, now)
            elif op == "mtr_read":
                rdata, dbe, mtr_evt = self.mtr.read(index % METERS, now)
            else:
                cdbe, cnt_evt = self.cnt.scrub(index % COUNTERS)
                _, mdbe, mtr_evt = self.mtr.read(index % METERS, now)
                rdata, dbe = 0, cdbe | mdbe
            exp["ctl"] = (0 if dbe else rdata, ST_ECC if dbe else ST_OK)
        if exp:
            self.expect.setdefault(t + LATENCY, {}).update(exp)
        if cnt_evt or mtr_evt:
            self.raw_events[t + EVT_LATENCY] = (cnt_evt, mtr_evt)
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        self.time += advance
        assert self.cycle < self.cycle_limit, "cycle watchdog expired"
        self._check(self.cycle)

    def _check(self, sample):
        dut = self.dut
        exp = self.expect.pop(sample, {})
        cvalid = int(dut.color_valid_o.value)
        assert cvalid == int("color" in exp), f"cycle {sample}: color_valid_o {cvalid}"
        if "color" in exp:
            got = int(dut.color_o.value)
            assert got == exp["color"], f"cycle {sample}: color {got}, model {exp['color']}"
            self.colors.append(got)
        rvalid = int(dut.ctl_rvalid_o.value)
        assert rvalid == int("ctl" in exp), f"cycle {sample}: ctl_rvalid_o {rvalid}"
        if "ctl" in exp:
            got = (int(dut.ctl_rdata_o.value), int(dut.ctl_status_o.value))
            assert got == exp["ctl"], f"cycle {sample}: control result {got[0]:#x}/{got[1]}, " \
                                      f"model {exp['ctl'][0]:#x}/{exp['ctl'][1]}"
            self.results.append(got)
        raw = self.raw_events.pop(sample, (None, None))
        for port, evt_raw, unit in zip(EVT_PORTS, raw, (UNIT_COUNTER, UNIT_METER)):
            want = ecc_event(evt_raw, unit) if evt_raw else 0
            evt = int(getattr(dut, port).value)
            if want:
                assert evt == want, f"cycle {sample}: {port} {evt:#x}, model {want:#x}"
                self.events.append(evt)
            else:
                assert not evt >> 20 & 1, f"cycle {sample}: unexpected {port} {evt:#x}"

    async def idle(self, n=1, advance=1):
        for _ in range(n):
            await self.step(advance=advance)

    async def drain(self):
        await self.idle(LATENCY + 3)
        assert not self.expect, f"outputs still expected: {sorted(self.expect)}"

    # backdoor
    def cnt_ram(self, index):
        return int(self.dut.u_cnt.u_ram.mem_q[index].value)

    def cnt_poke(self, index, code):
        self.dut.u_cnt.u_ram.mem_q[index].value = code

    def mtr_ram(self, index):
        return int(self.dut.u_mtr.u_ram.mem_q[index].value)

    def mtr_poke(self, index, code):
        self.dut.u_mtr.u_ram.mem_q[index].value = code

    def quiet_counter(self, index):
        return index not in self.cnt.err and self.cycle - self.touched_cnt.get(index, -99) > LATENCY

    def quiet_meter(self, index):
        return index not in self.mtr.err and self.cycle - self.touched_mtr.get(index, -99) > LATENCY

    def inject(self, counter, meter, flips):
        """Flip bits of a counter and a meter that no write in flight will overwrite."""
        if counter is not None:
            assert self.quiet_counter(counter)
            # both flips of a double error go into one of the two code words
            half = self.rng.randrange(2) * HALF_CODE_W
            word = self.cnt_ram(counter)
            for b in self.rng.sample(range(HALF_CODE_W), flips):
                word ^= 1 << (half + b)
            self.cnt_poke(counter, word)
            self.cnt.err[counter] = "sbe" if flips == 1 else "dbe"
        if meter is not None:
            assert self.quiet_meter(meter)
            word = self.mtr_ram(meter)
            for b in self.rng.sample(range(MTR_CODE_W), flips):
                word ^= 1 << b
            self.mtr_poke(meter, word)
            self.mtr.err[meter] = "sbe" if flips == 1 else "dbe"

    def mtr_code(self, index):
        return encode(self.mtr.get(index).state(), MTR_W)

