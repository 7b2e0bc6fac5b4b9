import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "stage"))
import stage_ref as ref  # noqa: E402

LATENCY = 4
TIMEOUT_US = 200


async def setup(dut):
    dut.valid_i.value = 0
    dut.ops_i.value = 0
    dut.phv_i.value = 0
    dut.action_data_i.value = 0
    dut.hash0_i.value = 0
    dut.hash1_i.value = 0
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


def pack_ops(ops):
    word = 0
    for slot, value in ops:
        word |= value << (ref.OP_BITS * slot)
    return word


async def run_vectors(dut, vectors):
    """Drive one vector per cycle and compare phv_o with the model LATENCY cycles later."""
    expected = []
    mismatches = []
    for cycle in range(len(vectors) + LATENCY):
        if cycle < len(vectors):
            v = vectors[cycle]
            dut.valid_i.value = v["valid"]
            dut.ops_i.value = v["ops"]
            dut.phv_i.value = v["phv"]
            dut.action_data_i.value = v["data"]
            dut.hash0_i.value = v["hash0"]
            dut.hash1_i.value = v["hash1"]
            if v["valid"]:
                want = ref.apply_ops(v["ops"], v["phv"], v["data"], v["hash0"], v["hash1"])
            else:
                want = v["phv"]
            expected.append(want)
        else:
            dut.valid_i.value = 0
        await FallingEdge(dut.clk_i)
        if cycle >= LATENCY - 1 and cycle - (LATENCY - 1) < len(vectors):
            index = cycle - (LATENCY - 1)
            got = int(dut.phv_o.value)
            if got != expected[index]:
                mismatches.append((index, got ^ expected[index]))
    return mismatches


def describe(mismatches):
    out = []
    for index, diff in mismatches[:5]:
        bits = [b for b in range(ref.PHV_BITS) if (diff >> b) & 1]
        out.append(f"vector {index}: {len(bits)} bits differ, first {bits[:8]}")
    return "; ".join(out)


def vector(rng, ops, valid=1):
    return dict(valid=valid, ops=pack_ops(ops), phv=rng.getrandbits(ref.PHV_BITS),
                data=rng.getrandbits(32), hash0=rng.getrandbits(32), hash1=rng.getrandbits(32))


def random_cnt(rng, crowded):
    cls = rng.choice([0, 1, 2, 2, 2, 1, 0, 3]) if rng.random() < 0.95 else 3
    idx = rng.randrange(3) if crowded else rng.randrange(64)
    return ref.cnt(cls, idx)


def random_op(rng, crowded):
    opcode = rng.randrange(16) if rng.random() < 0.1 else rng.randrange(1, 12)
    kind = rng.randrange(8) if rng.random() < 0.1 else rng.randrange(5)
    src = rng.getrandbits(32)
    if kind == ref.SRC_CONTAINER:
        src = (src & ~0xFF) | random_cnt(rng, crowded)
    if opcode in (ref.ALU_SHL, ref.ALU_SHR) and rng.random() < 0.7:
        kind, src = ref.SRC_IMMEDIATE, rng.randrange(40)
    return (opcode | random_cnt(rng, crowded) << 4 | rng.randrange(32) << 12 |
            rng.randrange(32) << 17 | kind << 22 | src << 25 | rng.getrandbits(3) << 57)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def every_operation_on_fields(dut):
    """Each opcode and source kind on B, H and W fields at several positions and widths."""
    rng = random.Random(11)
    await setup(dut)
    vectors = []
    placements = {0: [(0, 8), (3, 4), (7, 1), (4, 8)], 1: [(0, 16), (5, 7), (15, 1), (8, 12)],
                  2: [(0, 32), (31, 1), (9, 13), (16, 16), (20, 20)]}
    for opcode in range(1, 12):
        for kind in range(5):
            for cls, spots in placements.items():
                for lsb, width in spots:
                    dst = ref.cnt(cls, rng.randrange(64))
                    src = rng.getrandbits(32)
                    shift = rng.randrange(32)
                    if kind == ref.SRC_CONTAINER:
                        src = ref.cnt(rng.randrange(3), rng.randrange(64))
                    if kind == ref.SRC_IMMEDIATE and opcode in (ref.ALU_SHL, ref.ALU_SHR):
                        src = rng.randrange(36)
                    o = ref.op(opcode, dst, lsb, width, kind, src, shift)
                    vectors.append(vector(rng, [(rng.randrange(32), o)]))
    mismatches = await run_vectors(dut, vectors)
    assert not mismatches, describe(mismatches)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def arithmetic_wraps_in_field(dut):
    """Hand-computed results: wrap at the field width, shift limits, min and max."""
    rng = random.Random(12)
    await setup(dut)
    w5 = ref.cnt(2, 5)
    b2 = ref.cnt(0, 2)
    cases = [
        # opcode, dst, lsb, width, immediate, input container value, expected container value
        (ref.ALU_ADD, w5, 8, 8, 1, 0x1234FF56, 0x12340056),
        (ref.ALU_SUB, w5, 8, 8, 1, 0x12340056, 0x1234FF56),
        (ref.ALU_SHL, w5, 0, 32, 32, 0xFFFFFFFF, 0x00000000),
        (ref.ALU_SHL, w5, 4, 8, 3, 0x00000FF0, 0x00000F80),
        (ref.ALU_SHR, w5, 4, 8, 3, 0x00000FF0, 0x000001F0),
        (ref.ALU_MIN, w5, 16, 16, 0x10005, 0xABCD1234, 0x00051234),
        (ref.ALU_MAX, w5, 16, 16, 0x10005, 0x00021234, 0x00051234),
        (ref.ALU_NOT, b2, 4, 8, 0x0, 0x0F, 0xFF),
        (ref.ALU_SET, b2, 6, 4, 0xF, 0x00, 0xC0),
        (ref.ALU_XOR, w5, 31, 1, 1, 0x80000001, 0x00000001),
    ]
    vectors = []
    for opcode, dst, lsb, width, imm, before, after in cases:
        v = vector(rng, [(7, ref.op(opcode, dst, lsb, width, ref.SRC_IMMEDIATE, imm))])
        v["phv"] = ref.cnt_write(v["phv"], dst, before)
        v["after"] = ref.cnt_write(v["phv"], dst, after)
        vectors.append(v)
    mismatches = await run_vectors(dut, vectors)
    assert not mismatches, describe(mismatches)
    for v in vectors:
        assert ref.apply_ops(v["ops"], v["phv"], v["data"], v["hash0"], v["hash1"]) == v["after"]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def higher_slot_wins(dut):
    """Overlapping writes: the higher slot wins bit by bit, and operands see the input PHV."""
    rng = random.Random(13)
    await setup(dut)
    w9 = ref.cnt(2, 9)
    h4 = ref.cnt(1, 4)
    ops = [
        (20, ref.op(ref.ALU_SET, w9, 8, 16, ref.SRC_IMMEDIATE, 0xAAAA)),
        (5, ref.op(ref.ALU_SET, w9, 0, 32, ref.SRC_IMMEDIATE, 0x11111111)),
        (31, ref.op(ref.ALU_SET, w9, 12, 4, ref.SRC_IMMEDIATE, 0x5)),
        (0, ref.op(ref.ALU_ADD, h4, 0, 16, ref.SRC_IMMEDIATE, 1)),
        (1, ref.op(ref.ALU_ADD, h4, 0, 16, ref.SRC_IMMEDIATE, 2)),
        (2, ref.op(ref.ALU_SET, ref.cnt(0, 1), 0, 8, ref.SRC_CONTAINER, h4)),
    ]
    v = vector(rng, ops)
    v["phv"] = ref.cnt_write(v["phv"], h4, 0x1000)
    expected = ref.cnt_write(v["phv"], w9, 0x11AA5A11)
    expected = ref.cnt_write(expected, h4, 0x1002)
    expected = ref.cnt_write(expected, ref.cnt(0, 1), 0x00)
    assert ref.apply_ops(v["ops"], v["phv"], v["data"], v["hash0"], v["hash1"]) == expected
    mismatches = await run_vectors(dut, [v])
    assert not mismatches, describe(mismatches)


@cocotb.test(timeout_time=TIMEOUT_US * 5, timeout_unit="us")
async def random_words(dut):
    """Full random words, crowded destinations for priority, idle and invalid cycles."""
    rng = random.Random(14)
    await setup(dut)
    vectors = []
    for n in range(600):
        crowded = n % 2 == 0
        ops = [(slot, random_op(rng, crowded)) for slot in range(32) if rng.random() < 0.8]
        vectors.append(vector(rng, ops, valid=int(rng.random() < 0.9)))
    mismatches = await run_vectors(dut, vectors)
    assert not mismatches, describe(mismatches)
