"""Cycle driver and checker of lgs_salu against the model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from salu_model import CHUNKS, SaluModel
from secded_model import code_width, encode

LATENCY = 3
CFG_SALU_PROGRAM = 9
CTRL_OPS = {"read": 1, "write": 2, "scrub": 7}
ST_OK, ST_ECC = 0, 10
UNIT_SALU = (2, 3)
WORD_W = 64
CODE_W = code_width(WORD_W)


def cfg_beat(stage, index, chunk, last, data):
    return (1 << 127 | stage << 123 | CFG_SALU_PROGRAM << 118 | index << 102 | chunk << 97
            | last << 96 | data)


def ecc_event(dbe, unit, index):
    return 1 << 20 | dbe << 19 | unit << 16 | index


class SaluBench:
    def __init__(self, dut, depth, seed, stage=0, array=0, cycle_limit=200_000):
        self.dut = dut
        self.depth = depth
        self.stage = stage
        self.array = array
        self.rng = random.Random(seed)
        self.model = SaluModel(depth)
        self.cycle = 0
        self.cycle_limit = cycle_limit
        self.expect = {}
        self.pending = []
        self.outputs = 0
        self.results = []
        self.touched = {}

    # reset and sweep
    async def start(self, ram_fill=None):
        dut = self.dut
        self._idle()
        dut.clk_i.value = 0
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        await FallingEdge(dut.clk_i)
        self._outputs_zero()
        if ram_fill is not None:
            for i in range(self.depth):
                dut.u_ram.mem_q[i].value = ram_fill(i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        waited = 0
        while not int(dut.init_done_o.value):
            await FallingEdge(dut.clk_i)
            waited += 1
            assert waited <= self.depth + 16, "init_done_o not raised after the sweep"
        assert waited >= self.depth - 1, f"init_done_o after {waited} cycles, sweep needs {self.depth}"
        return waited

    async def reset(self, ram_fill=None):
        """Reset in mid-operation: nothing may come out, and the sweep runs again."""
        dut = self.dut
        self._idle()
        dut.rst_ni.value = 0
        await FallingEdge(dut.clk_i)
        self._outputs_zero()
        if ram_fill is not None:
            for i in range(self.depth):
                dut.u_ram.mem_q[i].value = ram_fill(i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        waited = 0
        while not int(dut.init_done_o.value):
            await FallingEdge(dut.clk_i)
            waited += 1
            assert not int(dut.out_valid_o.value) and not int(dut.ctl_rvalid_o.value), \
                "output during the sweep"
            assert waited <= self.depth + 16, "init_done_o not raised after the sweep"
        self.model = SaluModel(self.depth)
        self.expect = {}
        self.pending = []

    def _outputs_zero(self):
        """Every output is zero while rst_ni is low."""
        for name in ["commit_busy_o", "out_valid_o", "out_value_o", "ctl_rvalid_o", "ctl_rdata_o",
                     "ctl_status_o", "ecc_evt_o", "init_done_o"]:
            value = getattr(self.dut, name).value
            assert value.is_resolvable and int(value) == 0, f"{name} is {value} in reset"

    def _idle(self):
        dut = self.dut
        dut.stage_i.value = self.stage
        dut.array_i.value = self.array
        dut.cfg_i.value = 0
        dut.commit_i.value = 0
        dut.req_valid_i.value = 0
        dut.req_epoch_i.value = 0
        dut.req_prog_i.value = 0
        dut.req_index_i.value = 0
        dut.req_opnd_i.value = 0
        dut.ctl_valid_i.value = 0
        dut.ctl_op_i.value = 0
        dut.ctl_index_i.value = 0
        dut.ctl_wdata_i.value = 0

    # one cycle: drive, update the model, advance and check
    async def step(self, req=None, ctl=None, cfg=None, load=None):
        dut = self.dut
        self._idle()
        t = self.cycle
        for _, action in [p for p in self.pending if p[0] == t]:
            action()
        self.pending = [p for p in self.pending if p[0] != t]
        exp = {}
        if req is not None:
            epoch, prog, index, opnd = req
            dut.req_valid_i.value = 1
            dut.req_epoch_i.value = epoch
            dut.req_prog_i.value = prog
            dut.req_index_i.value = index
            dut.req_opnd_i.value = opnd[1] << 32 | opnd[0]
            self.touched[index] = t
            r = self.model.packet(epoch, prog, index, opnd)
            exp["out"] = r["out"]
            exp["evt"] = r["evt"]
        if ctl is not None:
            op, index, wdata = ctl
            dut.ctl_valid_i.value = 1
            dut.ctl_op_i.value = CTRL_OPS[op]
            dut.ctl_index_i.value = index
            dut.ctl_wdata_i.value = wdata
            self.touched[index] = t
            r = self.model.control(op, index, wdata)
            exp["ctl"] = (r["rdata"], ST_ECC if r["status"] == "ecc" else ST_OK)
            exp["evt"] = r["evt"]
        if cfg is not None:
            stage, index, chunk, data = cfg
            dut.cfg_i.value = cfg_beat(stage, index, chunk, int(chunk == CHUNKS - 1), data)
            if stage == self.stage and (index >> 2) == self.array:
                self.model.cfg_chunk(index & 3, chunk, data)
        if load is not None:
            dut.commit_i.value = 1 << 2 | load << 1
            self.expect.setdefault(t + 1, {})["busy"] = 1
            holder = {}

            def take():
                holder["programs"] = self.model.snapshot()

            def apply():
                self.model.banks[load] = holder["programs"]

            self.pending += [(t + 1, take), (t + 2, apply)]
        if exp:
            self.expect.setdefault(t + LATENCY, {}).update(exp)
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        assert self.cycle < self.cycle_limit, "cycle watchdog expired"
        self._check(self.cycle)

    def _check(self, sample):
        dut = self.dut
        exp = self.expect.pop(sample, {})
        out_valid = int(dut.out_valid_o.value)
        assert out_valid == int("out" in exp), f"cycle {sample}: out_valid_o {out_valid}"
        if "out" in exp:
            got = int(dut.out_value_o.value)
            assert got == exp["out"], f"cycle {sample}: out_value_o {got:#x}, model {exp['out']:#x}"
            self.outputs += 1
        rvalid = int(dut.ctl_rvalid_o.value)
        assert rvalid == int("ctl" in exp), f"cycle {sample}: ctl_rvalid_o {rvalid}"
        if "ctl" in exp:
            got = (int(dut.ctl_rdata_o.value), int(dut.ctl_status_o.value))
            assert got == exp["ctl"], f"cycle {sample}: control result {got}, model {exp['ctl']}"
            self.results.append(got)
        evt = int(dut.ecc_evt_o.value)
        want = exp.get("evt")
        want = ecc_event(want[0], UNIT_SALU[self.array], want[1]) if want else 0
        if want == 0:
            assert not evt >> 20 & 1, f"cycle {sample}: unexpected ecc event {evt:#x}"
        else:
            assert evt == want, f"cycle {sample}: ecc event {evt:#x}, model {want:#x}"
        busy = int(dut.commit_busy_o.value)
        assert busy == exp.get("busy", 0), f"cycle {sample}: commit_busy_o {busy}"

    async def idle(self, n=1):
        for _ in range(n):
            await self.step()

    async def drain(self):
        await self.idle(LATENCY + 3)
        assert not self.expect, f"outputs still expected: {sorted(self.expect)}"

    # helpers
    async def load_programs(self, programs, bank, epoch_programs=None):
        """Write four programs to the shadow and commit them to bank."""
        for p, prog in enumerate(programs):
            for c, data in enumerate(prog.chunks()):
                await self.step(cfg=(self.stage, self.array * 4 + p, c, data))
        await self.step(load=bank)
        await self.idle(2)

    async def read(self, index):
        await self.step(ctl=("read", index, 0))
        await self.drain()
        return self.results[-1][0]

    def ram(self, index):
        return int(self.dut.u_ram.mem_q[index].value)

    def poke(self, index, code):
        self.dut.u_ram.mem_q[index].value = code

    def quiet(self, index):
        """No error yet, and no write of the index still in flight."""
        return index not in self.model.err and self.cycle - self.touched.get(index, -99) > LATENCY

    def inject(self, index, flips):
        """Flip one or two bits of a word that no write in flight will overwrite."""
        assert self.quiet(index)
        bits = self.rng.sample(range(CODE_W), flips)
        word = self.ram(index)
        for b in bits:
            word ^= 1 << b
        self.poke(index, word)
        self.model.err[index] = "sbe" if flips == 1 else "dbe"

    def code_of(self, value):
        return encode(value, WORD_W)
