import random
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import deparse_model as model
import sim

LATENCY = int(re.search(r"CsumRegionLatency = (\d+);",
                        (sim.RTL / "pkg" / "lgs_pkg.sv").read_text()).group(1))
PERIOD_NS = 2


def pack_image(image):
    return int.from_bytes(bytes(reversed(image)), "big")


class RegionBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.history = []
        self.checked = 0
        self.errors = []

    async def start(self):
        dut = self.dut
        for sig in (dut.valid_i, dut.image_i, dut.count_i, dut.addend_i, dut.start_i,
                    dut.skip_en_i, dut.skip_i):
            sig.value = 0
        dut.rst_ni.value = 0
        await Timer(1, "ns")
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def sample(self):
        """Checks the output against the input of LATENCY cycles before."""
        dut = self.dut
        valid = int(dut.valid_o.value)
        past = self.history[-LATENCY] if len(self.history) >= LATENCY else None
        expect_valid = past is not None
        if valid != expect_valid:
            self.errors.append(f"valid_o {valid}, expected {int(expect_valid)}")
        elif valid:
            got = int(dut.sum_o.value)
            image, start, skip, count, addend = (*past, None, 0)[:5]
            want = model.ones_sum([addend, model.region_sum(image, start, skip, count)])
            if got != want:
                self.errors.append(f"start {start} skip {skip} addend {addend:#06x}: sum "
                                   f"{got:#06x}, expected {want:#06x}")
            self.checked += 1
        elif int(dut.sum_o.value) != 0:
            self.errors.append(f"sum {int(dut.sum_o.value):#06x} without valid_o")

    async def run(self, cases, idle=0.3):
        dut = self.dut
        cases = list(cases)
        while cases or any(h is not None for h in self.history[-LATENCY:]):
            await FallingEdge(dut.clk_i)
            self.sample()
            if cases and self.rng.random() >= idle:
                case = cases.pop(0)
                image, start, skip, count, addend = (*case, None, 0)[:5]
                dut.valid_i.value = 1
                dut.image_i.value = pack_image(image)
                dut.count_i.value = (sum(1 << k for k in range(model.IMAGE_BYTES) if count[k])
                                     if count is not None else (1 << model.IMAGE_BYTES) - 1)
                dut.addend_i.value = addend
                dut.start_i.value = start
                dut.skip_en_i.value = int(skip is not None)
                dut.skip_i.value = skip if skip is not None else self.rng.randrange(256)
                self.history.append(case)
            else:
                dut.valid_i.value = 0
                # garbage on the data inputs of an idle cycle
                dut.image_i.value = self.rng.getrandbits(8 * model.IMAGE_BYTES)
                dut.start_i.value = self.rng.randrange(256)
                dut.count_i.value = self.rng.getrandbits(model.IMAGE_BYTES)
                dut.addend_i.value = self.rng.getrandbits(16)
                self.history.append(None)
        assert not self.errors, self.errors[:5]


async def setup(dut, seed):
    bench = RegionBench(dut, seed)
    await bench.start()
    return bench


@cocotb.test()
async def region_random(dut):
    bench = await setup(dut, 41)
    rng = bench.rng
    cases = []
    for _ in range(600):
        image = bytes(rng.getrandbits(8) for _ in range(model.IMAGE_BYTES))
        start = rng.randrange(256)
        skip = rng.choice([None, rng.randrange(256), min(255, start + rng.randrange(20))])
        cases.append((image, start, skip))
    await bench.run(cases)
    assert bench.checked == 600


@cocotb.test()
async def region_every_start(dut):
    bench = await setup(dut, 42)
    rng = bench.rng
    cases = []
    for start in range(256):
        image = bytes(rng.getrandbits(8) for _ in range(model.IMAGE_BYTES))
        cases.append((image, start, None))
        cases.append((image, start, start))
        cases.append((image, start, rng.randrange(256)))
    for skip in (0, 1, 254, 255):
        cases.append((bytes(range(256)), 0, skip))
    await bench.run(cases, idle=0.0)
    assert bench.checked == 3 * 256 + 4


@cocotb.test()
async def region_extreme_values(dut):
    """Sums near zero and near a multiple of 0xffff, where a fold goes wrong first."""
    bench = await setup(dut, 43)
    rng = bench.rng
    cases = []
    ones = bytes([0xFF] * model.IMAGE_BYTES)
    zeros = bytes(model.IMAGE_BYTES)
    for start in (0, 1, 2, 127, 128, 253, 254, 255):
        cases.append((ones, start, None))
        cases.append((zeros, start, None))
        cases.append((ones, start, start))
    for pos in (0, 1, 100, 101, 254, 255):
        lone = bytearray(model.IMAGE_BYTES)
        lone[pos] = 0x80
        for start in (0, pos, min(255, pos + 1)):
            cases.append((bytes(lone), start, None))
        cases.append((bytes(lone), 0, pos))
    # words that add up to exactly 0xffff and 0x1fffe
    for total in (0xFFFF, 0x1FFFE, 0x2FFFD):
        image = bytearray(model.IMAGE_BYTES)
        left = total
        for j in range(128):
            word = min(left, rng.randrange(0x100, 0x10000))
            image[2 * j:2 * j + 2] = word.to_bytes(2, "big")
            left -= word
        assert left == 0
        cases.append((bytes(image), 0, None))
    await bench.run(cases, idle=0.1)
    assert bench.checked == len(cases)


@cocotb.test()
async def region_count_addend(dut):
    """Bytes left out by the count mask add nothing, and the addend joins the sum at either
    start parity."""
    bench = await setup(dut, 45)
    rng = bench.rng
    cases = []
    for n in range(400):
        image = bytes(rng.getrandbits(8) for _ in range(model.IMAGE_BYTES))
        count = [rng.random() < rng.choice([0.1, 0.5, 0.9]) for _ in range(model.IMAGE_BYTES)]
        if n % 10 == 0:
            count = [False] * model.IMAGE_BYTES
        start = rng.randrange(256)
        skip = rng.choice([None, rng.randrange(256), min(255, start + rng.randrange(20))])
        addend = rng.choice([0, 0xFFFF, 1, 0x8000, rng.getrandbits(16)])
        cases.append((image, start, skip, count, addend))
    await bench.run(cases)
    assert bench.checked == 400


@cocotb.test()
async def region_window(dut):
    """Nonzero bytes within the window that the instance was built for."""
    words = int(cocotb.plusargs.get("window_words", model.IMAGE_BYTES // 2))
    bench = await setup(dut, 44)
    rng = bench.rng
    cases = []
    for _ in range(400):
        length = rng.randrange(1, 2 * words - 1)
        first = rng.randrange(model.IMAGE_BYTES - length + 1)
        image = bytearray(model.IMAGE_BYTES)
        image[first:first + length] = bytes(rng.getrandbits(8) for _ in range(length))
        if rng.random() < 0.2:
            image[first:first + length] = bytes([0xFF] * length)
        start = rng.choice([first, max(0, first - rng.randrange(4)), rng.randrange(256)])
        skip = rng.choice([None, first + 10 if first + 10 < 256 else None, rng.randrange(256)])
        cases.append((bytes(image), start, skip))
    await bench.run(cases)
    assert bench.checked == 400
