"""cocotb tests of lgs_salu against the model of its format document."""

import os
import random

import cocotb

from salu_bench import CODE_W, SaluBench
from salu_model import (
    CMP_ALWAYS,
    CMP_EQ,
    CMP_LTU,
    CMP_NEVER,
    M32,
    OUT_NEW_LO,
    OUT_OLD_HI,
    OUT_OLD_LO,
    UPD_ADD,
    UPD_KEEP,
    UPD_MAX,
    UPD_SET,
    UPD_SUB,
    Compare,
    Program,
    Update,
    execute,
    random_opnd,
)

DEPTH = int(os.environ.get("SALU_DEPTH", "256"))
ARRAY = int(os.environ.get("SALU_ARRAY", "0"))
STAGE = 2
SEED = 0x5A1 + DEPTH + 7 * ARRAY


async def bench_up(dut, salt, ram_fill=None):
    bench = SaluBench(dut, DEPTH, SEED + salt, stage=STAGE, array=ARRAY)
    await bench.start(ram_fill)
    return bench


def counter_program():
    """lo counts packets, hi keeps the largest operand 0, out is the old count."""
    return Program(
        cmp=(Compare(CMP_ALWAYS), Compare(CMP_NEVER)),
        k=(1, 0),
        upd=(None, Update(UPD_ADD, 2, UPD_MAX, 0, OUT_OLD_LO), None, None),
    )


def threshold_program():
    """Adds operand 0 to lo until it reaches k1, then restarts from operand 0 and counts in hi."""
    return Program(
        cmp=(Compare(CMP_LTU, 0, 4, 1000), Compare(CMP_EQ, 2, 3)),
        k=(1, 1000),
        upd=(
            Update(UPD_SET, 0, UPD_ADD, 2, OUT_OLD_HI),
            Update(UPD_ADD, 0, UPD_KEEP, 0, OUT_NEW_LO),
            Update(UPD_SUB, 1, UPD_SET, 0, 6),
            Update(UPD_KEEP, 0, UPD_SUB, 2, 6),
        ),
    )


@cocotb.test()
async def sweep_clears_random_ram(dut):
    """Random words before reset, including bad check bits, read back as zero after the sweep."""
    rng = random.Random(SEED)
    bench = await bench_up(dut, 1, ram_fill=lambda i: rng.getrandbits(CODE_W))
    for i in range(DEPTH):
        assert bench.ram(i) == 0, f"word {i} is {bench.ram(i):#x} after the sweep"
    for i in [0, 1, DEPTH // 2, DEPTH - 1]:
        await bench.step(ctl=("read", i, 0))
    await bench.drain()
    assert bench.results == [(0, 0)] * 4


@cocotb.test()
async def one_index_every_cycle(dut):
    """Every packet hits one index on consecutive cycles and must see the sequential result."""
    bench = await bench_up(dut, 2)
    await bench.load_programs([counter_program(), threshold_program(), Program(), Program()], 0)
    rng = bench.rng
    index = 5
    for n in range(600):
        prog = 0 if n < 200 else 1 if n < 400 else rng.randrange(2)
        opnd = [rng.choice([1, 7, 500, 999, 1000, rng.getrandbits(10)]), rng.getrandbits(2)]
        await bench.step(req=(0, prog, index, opnd))
    await bench.drain()
    assert bench.outputs == 600
    assert await bench.read(index) == bench.model.value(index)
    # 200 counts from the counter program are in the low half before the threshold program
    assert bench.model.value(index) != 0


@cocotb.test()
async def random_collisions(dut):
    """Random programs on both banks, indices reused at distances 1 to 4, with control ops between."""
    bench = await bench_up(dut, 3)
    rng = bench.rng
    for bank in (0, 1):
        await bench.load_programs([Program.random(rng) for _ in range(4)], bank)
    hot = [rng.randrange(DEPTH) for _ in range(6)]
    recent = []
    distances = {1: 0, 2: 0, 3: 0, 4: 0}
    for n in range(4000):
        r = rng.random()
        if r < 0.05:
            await bench.idle(rng.randint(1, 3))
            recent = []
            continue
        if recent and r < 0.6:
            d = rng.randint(1, min(4, len(recent)))
            index = recent[-d]
        else:
            index = rng.choice(hot) if r < 0.85 else rng.randrange(DEPTH)
        hits = [d for d in range(1, len(recent) + 1) if recent[-d] == index]
        if hits:
            distances[hits[0]] += 1
        if rng.random() < 0.1:
            op = rng.choice(["read", "write", "scrub"])
            await bench.step(ctl=(op, index, rng.getrandbits(64)))
        else:
            epoch = rng.randrange(2)
            prog = rng.randrange(4)
            await bench.step(req=(epoch, prog, index, random_opnd(rng, bench.model.banks[epoch][prog])))
        recent = (recent + [index])[-4:]
    await bench.drain()
    for d, count in distances.items():
        assert count >= 50, f"only {count} collisions at distance {d}"
    for index in hot:
        assert await bench.read(index) == bench.model.value(index)


@cocotb.test()
async def every_comparison_and_update(dut):
    """Each function, operand select, update op, source and output is selected by some packet."""
    bench = await bench_up(dut, 4)
    rng = bench.rng
    seen_func = set()
    seen_upd = set()
    seen_out = set()
    seen_sel = set()
    for phase in range(48):
        programs = []
        for p in range(4):
            prog = Program.random(rng)
            prog.cmp[0].func = (phase + p) % 8
            prog.cmp[1].func = (phase * 3 + p) % 8
            for u in range(4):
                prog.upd[u].lo_op = (phase + u + p) % 8
                prog.upd[u].hi_op = (phase + 2 * u) % 8
                prog.upd[u].out = (phase + u) % 8
            programs.append(prog)
        bank = phase % 2
        await bench.load_programs(programs, bank)
        index_pool = [rng.randrange(DEPTH) for _ in range(3)]
        for n in range(40):
            prog = rng.randrange(4)
            index = rng.choice(index_pool)
            program = bench.model.banks[bank][prog]
            opnd = random_opnd(rng, program)
            old = bench.model.value(index)
            _, _, u = execute(program, old, opnd)
            for c in program.cmp:
                seen_func.add((c.func, u))
                seen_sel.add((c.asel, c.bsel))
            upd = program.upd[u]
            seen_upd.add((upd.lo_op, upd.lo_src))
            seen_upd.add((upd.hi_op, upd.hi_src))
            seen_out.add(upd.out)
            await bench.step(req=(bank, prog, index, opnd))
        await bench.drain()
    assert {f for f, _ in seen_func} == set(range(8))
    assert {u for _, u in seen_func} == set(range(4))
    assert {op for op, _ in seen_upd} == set(range(8))
    assert {s for _, s in seen_upd} == set(range(4))
    assert seen_out == set(range(8))
    assert {a for a, _ in seen_sel} == set(range(8)) and {b for _, b in seen_sel} == set(range(8))


@cocotb.test()
async def register_access_between_packets(dut):
    """Reads and writes on the index of the packets around them, back to back."""
    bench = await bench_up(dut, 5)
    await bench.load_programs([counter_program(), threshold_program(), Program(), Program()], 1)
    index = 17
    seq = [
        ("req", 0, [3, 0]),
        ("ctl", "write", 0x1234_5678_0000_0010),
        ("req", 0, [9, 0]),
        ("ctl", "read", 0),
        ("req", 1, [5, 5]),
        ("req", 1, [5, 5]),
        ("ctl", "write", 0xFFFF_FFFF_FFFF_FFFF),
        ("ctl", "read", 0),
        ("req", 0, [1, 0]),
        ("ctl", "read", 0),
    ]
    for rep in range(3):
        for kind, a, b in seq:
            if kind == "req":
                await bench.step(req=(1, a, index, b))
            else:
                await bench.step(ctl=(a, index, b))
        await bench.idle(rep)
    await bench.drain()
    assert len(bench.results) == 15
    assert bench.results[1][0] == 0x1234_5678_0000_0011


@cocotb.test()
async def double_bit_error_blocks_write(dut):
    """A word with two flipped bits gives zero, reports every access and keeps its error."""
    bench = await bench_up(dut, 6)
    await bench.load_programs([counter_program(), Program(), Program(), Program()], 0)
    index = 33
    await bench.step(ctl=("write", index, 0x0000_0005_0000_0040))
    await bench.drain()
    bad = bench.ram(index) ^ (1 << 3) ^ (1 << 50)
    bench.poke(index, bad)
    bench.model.err[index] = "dbe"
    for _ in range(4):
        await bench.step(req=(0, 0, index, [1, 0]))
    await bench.step(ctl=("read", index, 0))
    await bench.step(ctl=("scrub", index, 0))
    await bench.drain()
    assert bench.ram(index) == bad, "a double-bit error was overwritten"
    assert bench.results[-2:] == [(0, 10), (0, 10)]
    # a write repairs the word, and packets right behind it see the new value
    await bench.step(ctl=("write", index, 100))
    await bench.step(req=(0, 0, index, [1, 0]))
    await bench.step(req=(0, 0, index, [1, 0]))
    await bench.drain()
    assert bench.model.value(index) == 1 << 32 | 102
    assert bench.ram(index) == bench.code_of(1 << 32 | 102)


@cocotb.test()
async def double_bit_error_forwarded(dut):
    """Packets in flight behind a failed read of the same index also fail."""
    bench = await bench_up(dut, 7)
    await bench.load_programs([counter_program(), Program(), Program(), Program()], 0)
    index = 9
    bench.poke(index, bench.code_of(0) ^ 0b11)
    bench.model.err[index] = "dbe"
    for n in range(8):
        await bench.step(req=(0, 0, index if n % 2 == 0 else index + 1, [1, 0]))
    await bench.drain()
    assert bench.model.value(index + 1) & M32 == 4


@cocotb.test()
async def scrub_corrects_single_bit(dut):
    """A scrub reports and repairs a single-bit error; a packet on a single-bit word is correct."""
    bench = await bench_up(dut, 8)
    await bench.load_programs([counter_program(), Program(), Program(), Program()], 0)
    rng = bench.rng
    for trial in range(12):
        index = rng.randrange(DEPTH)
        value = rng.getrandbits(64)
        await bench.step(ctl=("write", index, value))
        await bench.drain()
        bench.poke(index, bench.code_of(value) ^ (1 << rng.randrange(CODE_W)))
        bench.model.err[index] = "sbe"
        if trial % 2:
            await bench.step(ctl=("scrub", index, 0))
            await bench.step(ctl=("read", index, 0))
        else:
            await bench.step(req=(0, 0, index, [rng.getrandbits(32), 0]))
            await bench.step(req=(0, 0, index, [rng.getrandbits(32), 0]))
        await bench.drain()
        assert bench.ram(index) == bench.code_of(bench.model.value(index)), "word not repaired"


@cocotb.test()
async def commit_switches_banks(dut):
    """Shadow writes reach packets only through a commit, and each epoch keeps its own bank."""
    bench = await bench_up(dut, 9)
    await bench.load_programs([counter_program()] * 4, 0)
    # program 0 of the shadow changes but bank 0 must not
    adder = Program(cmp=(Compare(CMP_ALWAYS), Compare()), k=(1000, 0),
                    upd=(None, Update(UPD_ADD, 2, UPD_KEEP, 0, OUT_NEW_LO), None, None))
    for c, data in enumerate(adder.chunks()):
        await bench.step(cfg=(STAGE, ARRAY * 4, c, data))
    # beats of another array or stage are ignored
    for c, data in enumerate(Program.random(bench.rng).chunks()):
        await bench.step(cfg=(STAGE, (1 - ARRAY) * 4, c, data))
        await bench.step(cfg=(STAGE + 1, ARRAY * 4, c, data))
    for n in range(6):
        await bench.step(req=(0, 0, 40, [0, 0]))
    await bench.step(load=1)
    # a beat in the cycle of the copy stays in the shadow
    await bench.step(cfg=(STAGE, ARRAY * 4 + 1, 0, 0x77))
    for n in range(6):
        await bench.step(req=(n % 2, 0, 40, [0, 0]))
        await bench.step(req=(1, 1, 41, [0, 0]))
    await bench.drain()
    assert bench.model.value(40) == 6 + 3 + 3 * 1000
    assert bench.model.value(41) & M32 == 6


@cocotb.test()
async def idle_gaps_and_mixed_traffic(dut):
    """Long random run with idle gaps of up to eight cycles, control operations and ECC errors."""
    bench = await bench_up(dut, 10)
    rng = bench.rng
    await bench.load_programs([Program.random(rng) for _ in range(4)], 0)
    pool = [rng.randrange(DEPTH) for _ in range(4)]
    for n in range(3000):
        if rng.random() < 0.3:
            await bench.idle(rng.randint(1, 8))
        quiet = [i for i in pool if bench.quiet(i)]
        if quiet and rng.random() < 0.03:
            bench.inject(rng.choice(quiet), rng.choice([1, 1, 2]))
        index = rng.choice(pool)
        if rng.random() < 0.05:
            await bench.step(ctl=(rng.choice(["write", "scrub", "read"]), index, rng.getrandbits(64)))
        else:
            await bench.step(req=(0, rng.randrange(4), index, random_opnd(rng, bench.model.banks[0][0])))
    await bench.drain()
    for index in pool:
        expected = 0 if bench.model.err.get(index) == "dbe" else bench.model.value(index)
        assert await bench.read(index) == expected


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A reset under traffic clears programs and registers, and the first cycle after the sweep works."""
    bench = await bench_up(dut, 11)
    rng = bench.rng
    await bench.load_programs([counter_program()] * 4, 0)
    for n in range(50):
        await bench.step(req=(0, 0, n % 3, [1, 0]))
    fill = random.Random(SEED + 99)
    await bench.reset(ram_fill=lambda i: fill.getrandbits(CODE_W))
    for i in range(DEPTH):
        assert bench.ram(i) == 0, f"word {i} is not zero after the second sweep"
    # programs are zero again, so the packet leaves the register and returns its low half
    await bench.step(req=(0, 0, 1, [1, 0]))
    await bench.step(ctl=("write", 2, 0x55))
    await bench.step(req=(0, 0, 2, [1, 0]))
    await bench.step(ctl=("read", 1, 0))
    await bench.drain()
    assert bench.results == [(0, 0), (0, 0)]
    await bench.load_programs([counter_program()] * 4, 1)
    for n in range(20):
        await bench.step(req=(1, rng.randrange(4), 2, [1, 0]))
    await bench.drain()
    assert await bench.read(2) == bench.model.value(2) == 1 << 32 | (0x55 + 20)
