"""cocotb tests of lgs_cntmtr against the model of its format document."""

import random

import cocotb

from cntmtr_bench import COUNTERS, HALF_CODE_W, METERS, MTR_CODE_W, CntMtrBench, counter_code
from cntmtr_model import GREEN, RED, YELLOW, cfg_word

SEED = 0xC417


async def bench_up(dut, salt, fill=None):
    bench = CntMtrBench(dut, SEED + salt)
    await bench.start(fill)
    return bench


def random_meter(rng, aware=None):
    cir = rng.randint(1, 600) << 16 | rng.getrandbits(16)
    pir = cir + (rng.randint(0, 600) << 16)
    cbs = rng.randint(0, 30000)
    pbs = cbs + rng.randint(0, 30000)
    return cfg_word(cir, cbs, pir, pbs, rng.randrange(2) if aware is None else aware)


@cocotb.test()
async def sweep_clears_random_ram(dut):
    """Random words in both RAMs before reset are zero after the sweep."""
    rng = random.Random(SEED)
    bench = await bench_up(dut, 1, fill=rng.getrandbits)
    for i in range(COUNTERS):
        assert bench.cnt_ram(i) == 0, f"counter {i} not cleared"
    for i in range(METERS):
        assert bench.mtr_ram(i) == 0, f"meter {i} not cleared"
    await bench.step(ctl=("cnt_read", COUNTERS - 1, 0, 0))
    await bench.step(ctl=("mtr_read", METERS - 1, 0, 0))
    await bench.step(req=(0, 100, 0, GREEN))
    await bench.drain()
    assert bench.results == [(0, 0), (0, 0)]
    assert bench.colors == [RED], "an unconfigured meter must color red"


@cocotb.test()
async def counter_every_cycle_with_clear(dut):
    """Back-to-back packets on one counter across 32-bit carries, read and cleared between them."""
    bench = await bench_up(dut, 2)
    rng = bench.rng
    index = 3
    pkts, byts = 0xFFFF_FFF0, 0x1_FFFF_C000
    bench.cnt_poke(index, counter_code(pkts, byts))
    bench.cnt.pairs[index] = (pkts, byts)
    for n in range(400):
        r = rng.random()
        if r < 0.05:
            await bench.step(ctl=("cnt_read", index, 1, 0))
        elif r < 0.1:
            await bench.step(ctl=("cnt_read", index, 0, 0))
        else:
            await bench.step(req=(index, rng.randrange(1 << 14), None, 0))
        if n == 40:
            # carry again after the first clear
            await bench.drain()
            bench.cnt_poke(index, counter_code(0xFFFF_FFFF, 0xFFFF_FFFF_FFFF_FFFF))
            bench.cnt.pairs[index] = (0xFFFF_FFFF, 0xFFFF_FFFF_FFFF_FFFF)
    await bench.step(ctl=("cnt_read", index, 1, 0))
    await bench.drain()
    assert bench.cnt_ram(index) == counter_code(0, 0)
    assert len(bench.results) >= 20


@cocotb.test()
async def counter_read_clear_between_two_packets(dut):
    """pkt, read-and-clear, pkt on one counter: the read sees the first packet only."""
    bench = await bench_up(dut, 3)
    for gap in range(4):
        await bench.step(req=(7, 100, None, 0))
        await bench.idle(gap)
        await bench.step(ctl=("cnt_read", 7, 1, 0))
        await bench.idle(gap)
        await bench.step(req=(7, 60, None, 0))
        await bench.drain()
    await bench.step(ctl=("cnt_read", 7, 0, 0))
    await bench.drain()
    assert bench.results[0] == (1 | 100 << 64, 0)
    assert bench.results[1:4] == [(2 | 160 << 64, 0)] * 3
    assert bench.results[4] == (1 | 60 << 64, 0)


@cocotb.test()
async def counter_random_collisions(dut):
    """Random counters reused at distances 1 to 4, with reads and clears."""
    bench = await bench_up(dut, 4)
    rng = bench.rng
    hot = [rng.randrange(COUNTERS) for _ in range(5)]
    recent = []
    distances = {1: 0, 2: 0, 3: 0, 4: 0}
    for n in range(4000):
        if recent and rng.random() < 0.6:
            index = recent[-rng.randint(1, len(recent))]
        else:
            index = rng.choice(hot) if rng.random() < 0.8 else rng.randrange(COUNTERS)
        hits = [d for d in range(1, len(recent) + 1) if recent[-d] == index]
        if hits:
            distances[hits[0]] += 1
        if rng.random() < 0.05:
            await bench.step(ctl=("cnt_read", index, rng.randrange(2), 0))
        else:
            await bench.step(req=(index, rng.randrange(1 << 14), None, 0))
        recent = (recent + [index])[-4:]
        if rng.random() < 0.03:
            await bench.idle(rng.randint(1, 5))
            recent = []
    for index in hot:
        await bench.step(ctl=("cnt_read", index, 0, 0))
    await bench.drain()
    for d, count in distances.items():
        assert count >= 50, f"only {count} collisions at distance {d}"


async def meter_run(bench, indices, packets, gap_rate, max_gap, reads=True):
    rng = bench.rng
    for n in range(packets):
        if rng.random() < gap_rate:
            await bench.idle(rng.randint(1, 4), advance=rng.randint(1, max_gap))
        index = rng.choice(indices)
        nbytes = rng.choice([60, 64, 128, 512, 1500, rng.randint(60, 9216)])
        if reads and rng.random() < 0.04:
            await bench.step(ctl=("mtr_read", index, 0, 0))
        else:
            await bench.step(req=(None, nbytes, index, rng.randrange(4)))


@cocotb.test()
async def meter_back_to_back_and_gaps(dut):
    """Color-blind and color-aware meters, back-to-back packets on one meter and idle gaps."""
    bench = await bench_up(dut, 5)
    rng = bench.rng
    indices = [0, 9, 200, METERS - 1]
    for i, index in enumerate(indices):
        await bench.step(ctl=("mtr_cfg", index, 0, random_meter(rng, aware=i % 2)))
    await meter_run(bench, [9], 800, 0.02, 400)
    await meter_run(bench, indices, 3000, 0.05, 2000)
    await bench.drain()
    for c in (GREEN, YELLOW, RED):
        assert bench.colors.count(c) >= 100, f"color {c} seen {bench.colors.count(c)} times"


@cocotb.test()
async def meter_reconfigured_in_flight(dut):
    """Configuration and reads between back-to-back packets of the same meter."""
    bench = await bench_up(dut, 6)
    rng = bench.rng
    for n in range(600):
        index = rng.choice([4, 5])
        r = rng.random()
        if r < 0.08:
            await bench.step(ctl=("mtr_cfg", index, 0, random_meter(rng)))
        elif r < 0.15:
            await bench.step(ctl=("mtr_read", index, 0, 0))
        else:
            await bench.step(req=(rng.choice([None, 4]), rng.randint(60, 1500), index, rng.randrange(4)),
                             advance=rng.choice([1, 1, 1, 3, 50]))
    await bench.drain()


@cocotb.test()
async def meter_long_gaps_saturate(dut):
    """Gaps of up to 2^31 cycles and large rates saturate the refill product, and time wraps."""
    bench = await bench_up(dut, 7)
    rng = bench.rng
    for index in range(4):
        cir = rng.choice([0xFFFF_FFFF, 1, 1 << 16, rng.getrandbits(32)])
        pir = max(cir, rng.getrandbits(32))
        await bench.step(ctl=("mtr_cfg", index, 0, cfg_word(cir, rng.getrandbits(32), pir,
                                                               rng.getrandbits(32), 0)))
    for n in range(300):
        advance = rng.choice([1, 1, 1 << 20, 1 << 31, (1 << 32) - 5, rng.getrandbits(31)])
        await bench.step(req=(None, rng.randint(60, 9216), rng.randrange(4), 0), advance=advance)
        if n % 10 == 0:
            await bench.step(ctl=("mtr_read", rng.randrange(4), 0, 0))
    await bench.drain()


@cocotb.test()
async def double_bit_errors_block_writes(dut):
    """A double-bit error makes packets red or uncounted, is carried to packets behind, and is
    repaired only by a clear or a configuration."""
    bench = await bench_up(dut, 8)
    rng = bench.rng
    await bench.step(ctl=("mtr_cfg", 11, 0, random_meter(rng)))
    for n in range(5):
        await bench.step(req=(11, 100, 11, 0))
    await bench.drain()
    cbad = bench.cnt_ram(11) ^ 0b101
    mbad = bench.mtr_ram(11) ^ (1 << 140) ^ (1 << 7)
    bench.cnt_poke(11, cbad)
    bench.mtr_poke(11, mbad)
    bench.cnt.err[11] = "dbe"
    bench.mtr.err[11] = "dbe"
    for n in range(6):
        await bench.step(req=(11, 100, 11, 0))
    await bench.step(ctl=("cnt_read", 11, 0, 0))
    await bench.step(ctl=("mtr_read", 11, 0, 0))
    await bench.step(ctl=("scrub", 11, 0, 0))
    await bench.drain()
    assert bench.cnt_ram(11) == cbad and bench.mtr_ram(11) == mbad, "a double-bit error was overwritten"
    assert bench.colors[-6:] == [RED] * 6
    assert bench.results[-3:] == [(0, 10)] * 3
    await bench.step(ctl=("cnt_read", 11, 1, 0))
    await bench.step(req=(11, 100, None, 0))
    await bench.step(ctl=("mtr_cfg", 11, 0, random_meter(rng)))
    await bench.step(req=(None, 100, 11, 0))
    await bench.step(ctl=("cnt_read", 11, 0, 0))
    await bench.drain()
    assert bench.results[-1] == (1 | 100 << 64, 0)
    assert bench.mtr_ram(11) == bench.mtr_code(11)


@cocotb.test()
async def scrub_corrects_single_bits(dut):
    """Scrubs and packets repair single-bit errors in both RAMs, each RAM on its own event port."""
    bench = await bench_up(dut, 9)
    rng = bench.rng
    for index in range(8):
        await bench.step(ctl=("mtr_cfg", index, 0, random_meter(rng)))
        await bench.step(req=(index, rng.randint(60, 1500), index, 0))
    await bench.drain()
    for rnd in range(6):
        for index in range(8):
            bench.cnt_poke(index, bench.cnt_ram(index) ^ 1 << rng.randrange(2 * HALF_CODE_W))
            bench.mtr_poke(index, bench.mtr_ram(index) ^ 1 << rng.randrange(MTR_CODE_W))
            bench.cnt.err[index] = "sbe"
            bench.mtr.err[index] = "sbe"
        for index in range(8):
            if rnd % 2:
                await bench.step(ctl=("scrub", index + 1024 * rnd, 0, 0))
            else:
                await bench.step(req=(index, rng.randint(60, 1500), index, rng.randrange(4)))
            if rnd >= 4:
                await bench.idle(rng.randint(0, 2))
        await bench.drain()
        for index in range(8):
            pkts, byts = bench.cnt.get(index)
            assert bench.cnt_ram(index) == counter_code(pkts, byts), f"counter {index} not repaired"
            assert bench.mtr_ram(index) == bench.mtr_code(index), f"meter {index} not repaired"
    assert len(bench.events) >= 40


@cocotb.test()
async def mixed_random_traffic(dut):
    """Counters, meters, reads, clears, scrubs and ECC errors in one random stream."""
    bench = await bench_up(dut, 10)
    rng = bench.rng
    meters = [rng.randrange(METERS) for _ in range(6)]
    counters = [rng.randrange(COUNTERS) for _ in range(6)]
    for index in meters:
        await bench.step(ctl=("mtr_cfg", index, 0, random_meter(rng)))
    for n in range(5000):
        quiet_cnt = [i for i in counters if bench.quiet_counter(i)]
        quiet_mtr = [i for i in meters if bench.quiet_meter(i)]
        if quiet_cnt and quiet_mtr and rng.random() < 0.02:
            flips = rng.choice([1, 1, 2])
            bench.inject(rng.choice(quiet_cnt), rng.choice(quiet_mtr), flips)
        r = rng.random()
        if r < 0.02:
            await bench.step(ctl=("scrub", rng.randrange(1 << 16), 0, 0))
        elif r < 0.04:
            await bench.step(ctl=("cnt_read", rng.choice(counters), rng.randrange(2), 0))
        elif r < 0.06:
            await bench.step(ctl=("mtr_read", rng.choice(meters), 0, 0))
        elif r < 0.065:
            await bench.step(ctl=("mtr_cfg", rng.choice(meters), 0, random_meter(rng)))
        elif r < 0.1:
            await bench.idle(rng.randint(1, 6), advance=rng.randint(1, 300))
        else:
            cnt = rng.choice(counters) if rng.random() < 0.8 else None
            mtr = rng.choice(meters) if rng.random() < 0.8 else None
            await bench.step(req=(cnt, rng.randint(60, 9216), mtr, rng.randrange(4)))
    await bench.drain()
    assert len(bench.events) >= 50


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A reset under traffic and errors restarts the sweep, and the first cycle after it works."""
    bench = await bench_up(dut, 11)
    rng = bench.rng
    await bench.step(ctl=("mtr_cfg", 3, 0, random_meter(rng)))
    bench.cnt_poke(5, bench.cnt_ram(5) ^ 1)
    bench.cnt.err[5] = "sbe"
    for n in range(40):
        await bench.step(req=(n % 6, rng.randint(60, 1500), 3, 0))
    await bench.reset(fill=random.Random(SEED + 99).getrandbits)
    for i in range(COUNTERS):
        assert bench.cnt_ram(i) == 0, f"counter {i} not cleared"
    for i in range(METERS):
        assert bench.mtr_ram(i) == 0, f"meter {i} not cleared"
    await bench.step(req=(5, 77, 3, 0))
    await bench.step(ctl=("cnt_read", 5, 0, 0))
    await bench.drain()
    assert bench.colors == [RED] and bench.results == [(1 | 77 << 64, 0)]


@cocotb.test()
async def meter_refill_clamps_at_2_48(dut):
    """Gaps whose refill product passes 2^48 units by a little must fill the buckets, not wrap."""
    bench = await bench_up(dut, 12)
    rate = 1 << 20
    await bench.step(ctl=("mtr_cfg", 6, 0, cfg_word(rate, 100_000, rate, 100_000, 0)))
    for gap in [(1 << 28) + 1, (1 << 28) + 2, (1 << 29) + 3, (1 << 30) + 7]:
        for n in range(16):
            await bench.step(req=(None, 9216, 6, GREEN))
        await bench.idle(1, advance=gap)
        await bench.step(req=(None, 9216, 6, GREEN))
        await bench.step(ctl=("mtr_read", 6, 0, 0))
    # a gap of exactly 2^32 cycles wraps to no refill at all
    await bench.step(req=(None, 9216, 6, GREEN), advance=1 << 32)
    await bench.step(ctl=("mtr_read", 6, 0, 0))
    await bench.drain()
    assert bench.colors.count(RED) >= 20
    assert bench.colors[16] == GREEN and bench.results[1][0] == (100_000 - 9216 + 16) * 0x1_0000_0001
