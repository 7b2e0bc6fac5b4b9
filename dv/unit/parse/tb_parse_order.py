import re
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import sim

PARSE_PKG = (sim.RTL / "parse" / "lgs_parse_pkg.sv").read_text()
SEQ_W = int(re.search(r"SeqW\s*=\s*(\d+)", PARSE_PKG).group(1))
DEPTH = int(re.search(r"ReorderDepth\s*=\s*(\d+)", PARSE_PKG).group(1))
ENGINES = 8
PORTS = 4
PORT_W = 2
OFFER_W = 1 + PORT_W + SEQ_W
ENGINE_W = 3


class OrderBench:
    """The order leaf between eight finish registers and the reorder stores.

    A finish register shows its frame from the cycle the frame is ready and holds it until
    taken_o is set, as lgs_parse_finish does. Cycles count falling edges after reset, and a
    store access is logged in the cycle that op_o shows it, one cycle after its decision.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.frames = [deque() for _ in range(ENGINES)]
        self.offers = [None] * ENGINES
        self.taken = 0
        self.writes = {}
        self.reads = {}
        self.op_w = len(dut.op_o.value) // PORTS

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.offer_i.value = 0
        dut.ctrl_req_valid_i.value = 0
        dut.ctrl_req_i.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.run())

    def offer(self, engine, port, seq, cycle):
        self.frames[engine].append((cycle, port, seq))

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            self.sample()
            self.drive()

    def drive(self):
        # a register loads when it is empty or its frame was taken in the cycle before
        value = 0
        for e in range(ENGINES):
            if self.offers[e] is None or (self.taken >> e) & 1:
                self.offers[e] = None
                queue = self.frames[e]
                if queue and queue[0][0] <= self.cycle:
                    self.offers[e] = queue.popleft()[1:]
            if self.offers[e] is not None:
                port, seq = self.offers[e]
                value |= ((1 << (OFFER_W - 1)) | (port << SEQ_W) | seq) << (OFFER_W * e)
        self.dut.offer_i.value = value
        self.taken = int(self.dut.taken_o.value)

    def sample(self):
        ops = int(self.dut.op_o.value)
        for p in range(PORTS):
            op = (ops >> (self.op_w * p)) & ((1 << self.op_w) - 1)
            if not op >> (self.op_w - 1):
                continue
            addr = (op >> ENGINE_W) & (DEPTH - 1)
            log = self.writes if (op >> (self.op_w - 2)) & 1 else self.reads
            assert (p, addr) not in log, f"cycle {self.cycle}: port {p} entry {addr} twice"
            log[(p, addr)] = self.cycle

    async def until(self, cycle):
        while self.cycle < cycle:
            await FallingEdge(self.dut.clk_i)

    def check(self, port, writes, reads):
        got_w = {seq: self.writes.get((port, seq)) for seq in writes}
        got_r = {seq: self.reads.get((port, seq)) for seq in reads}
        assert got_w == writes, f"port {port} store writes {got_w}, expected {writes}"
        assert got_r == reads, f"port {port} release reads {got_r}, expected {reads}"


@cocotb.test()
async def test_head_in_read_cycle(dut):
    """Head and a younger frame first offered in the cycle of the release read before them.

    The younger frame sits in the lower engine, which the round-robin would serve first.
    """
    bench = OrderBench(dut)
    await bench.start()
    t = 5
    bench.offer(0, 0, 0, t)
    read = t + 2
    bench.offer(5, 0, 1, read)
    bench.offer(1, 0, 2, read)
    await bench.until(read + 10)
    bench.check(0, {0: t + 1, 1: read + 1, 2: read + 3}, {0: read, 1: read + 2, 2: read + 4})


@cocotb.test()
async def test_head_in_decision_cycle(dut):
    """Head and two younger frames first offered in the cycle that decides the release before them.

    No write is taken in that cycle, and in the cycle of the read the head goes first.
    """
    bench = OrderBench(dut)
    await bench.start()
    t = 6
    bench.offer(2, 1, 0, t)
    decision = t + 1
    bench.offer(7, 1, 1, decision)
    bench.offer(3, 1, 2, decision)
    bench.offer(4, 1, 3, decision)
    await bench.until(decision + 12)
    bench.check(1, {0: t + 1, 1: decision + 2, 2: decision + 4, 3: decision + 6},
                {0: t + 2, 1: decision + 3, 2: decision + 5, 3: decision + 7})


@cocotb.test()
async def test_head_without_read(dut):
    """Three frames of an idle port offered at once, the head in the highest engine."""
    bench = OrderBench(dut)
    await bench.start()
    t = 4
    bench.offer(6, 2, 0, t)
    bench.offer(0, 2, 1, t)
    bench.offer(3, 2, 2, t)
    await bench.until(t + 12)
    bench.check(2, {0: t + 1, 1: t + 3, 2: t + 5}, {0: t + 2, 1: t + 4, 2: t + 6})


@cocotb.test()
async def test_turns_without_head(dut):
    """Younger frames of a port without their head keep the round-robin order, lowest engine first."""
    bench = OrderBench(dut)
    await bench.start()
    t = 4
    bench.offer(4, 3, 1, t)
    bench.offer(1, 3, 2, t)
    bench.offer(5, 3, 0, t + 4)
    await bench.until(t + 12)
    bench.check(3, {2: t + 1, 1: t + 2, 0: t + 5}, {0: t + 6, 1: t + 8, 2: t + 10})
