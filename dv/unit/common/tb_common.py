import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

CODE_W = 178
DATA_W = 169


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for sig in (dut.fifo_push_i, dut.fifo_pop_i, dut.arb_req_i, dut.arb_advance_i,
                dut.crc_data_i, dut.crc_seed_i, dut.ecc_data_i, dut.ecc_flip_i, dut.fifo_wdata_i):
        sig.value = 0
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 1)


@cocotb.test()
async def crc_matches_zlib(dut):
    rng = random.Random(1)
    await setup(dut)
    for _ in range(300):
        data = bytes(rng.getrandbits(8) for _ in range(64))
        seed = rng.choice([0, 0xffffffff, rng.getrandbits(32)])
        dut.crc_data_i.value = int.from_bytes(data, "little")
        dut.crc_seed_i.value = seed
        await Timer(1, unit="ns")
        assert int(dut.crc16_o.value) == zlib.crc32(data[:16], seed)
        assert int(dut.crc64_o.value) == zlib.crc32(data, seed)


@cocotb.test()
async def secded_corrects_one_detects_two(dut):
    rng = random.Random(2)
    await setup(dut)
    for trial in range(400):
        data = rng.getrandbits(DATA_W)
        kind = trial % 3
        flip = 0
        if kind >= 1:
            flip |= 1 << rng.randrange(CODE_W - 1)
        if kind == 2:
            while bin(flip).count("1") < 2:
                flip |= 1 << rng.randrange(CODE_W - 1)
        dut.ecc_data_i.value = data
        dut.ecc_flip_i.value = flip
        await Timer(1, unit="ns")
        sbe = int(dut.ecc_sbe_o.value)
        dbe = int(dut.ecc_dbe_o.value)
        if kind == 0:
            assert (sbe, dbe) == (0, 0)
            assert int(dut.ecc_data_o.value) == data
        elif kind == 1:
            assert (sbe, dbe) == (1, 0)
            assert int(dut.ecc_data_o.value) == data
        else:
            assert (sbe, dbe) == (0, 1)
    # the overall parity bit alone
    dut.ecc_flip_i.value = 1 << (CODE_W - 1)
    await Timer(1, unit="ns")
    assert int(dut.ecc_sbe_o.value) == 1 and int(dut.ecc_data_o.value) == data


@cocotb.test()
async def fifo_order_and_flags(dut):
    rng = random.Random(3)
    await setup(dut)
    expected = []
    for _ in range(2000):
        push = rng.random() < 0.55 and len(expected) < 8
        pop = rng.random() < 0.5 and len(expected) > 0
        value = rng.getrandbits(16)
        if pop:
            assert int(dut.fifo_rdata_o.value) == expected[0]
        dut.fifo_push_i.value = int(push)
        dut.fifo_pop_i.value = int(pop)
        dut.fifo_wdata_i.value = value
        await RisingEdge(dut.clk_i)
        if pop:
            expected.pop(0)
        if push:
            expected.append(value)
        dut.fifo_push_i.value = 0
        dut.fifo_pop_i.value = 0
        await Timer(1, unit="ns")
        assert int(dut.fifo_count_o.value) == len(expected)
        assert int(dut.fifo_empty_o.value) == (len(expected) == 0)
        assert int(dut.fifo_full_o.value) == (len(expected) == 8)


@cocotb.test()
async def arbiter_round_robin(dut):
    await setup(dut)
    dut.arb_req_i.value = 0b1111
    dut.arb_advance_i.value = 1
    seen = []
    for _ in range(8):
        await Timer(1, unit="ns")
        seen.append(int(dut.arb_gnt_o.value))
        await RisingEdge(dut.clk_i)
    assert seen == [1, 2, 4, 8, 1, 2, 4, 8]
    dut.arb_req_i.value = 0b0101
    seen = []
    for _ in range(4):
        await Timer(1, unit="ns")
        seen.append(int(dut.arb_gnt_o.value))
        await RisingEdge(dut.clk_i)
    assert seen == [4, 1, 4, 1] or seen == [1, 4, 1, 4]


@cocotb.test()
async def reset_tree_release(dut):
    """Assertion clears every stage at once; release reaches every unit on the third edge."""
    rng = random.Random(5)
    await setup(dut)
    for round_number in range(20):
        await ClockCycles(dut.clk_i, rng.randint(3, 8))
        await Timer(rng.choice([200, 500, 900]), unit="ps")
        dut.rst_ni.value = 0
        await Timer(50, unit="ps")
        assert int(dut.rst_sync_o.value) == 0 and int(dut.rst_unit_o.value) == 0, \
            f"round {round_number}: reset not asserted before the next edge"
        await ClockCycles(dut.clk_i, rng.randint(1, 4))
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for edge in range(1, 6):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            sync, units = int(dut.rst_sync_o.value), int(dut.rst_unit_o.value)
            assert sync == (edge >= 2), f"round {round_number}: synchronizer {sync} after edge {edge}"
            assert units == (0b111 if edge >= 3 else 0), \
                f"round {round_number}: unit resets {units:03b} after edge {edge}"
