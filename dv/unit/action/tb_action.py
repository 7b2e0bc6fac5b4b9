import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import action_model as am
from action_model import cnt, op

LATENCY = 6
TIMEOUT_US = 400
B, H, W = 0, 1, 2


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
                want = am.apply(v["ops"], v["phv"], v["data"], v["hash0"], v["hash1"])
            else:
                want = v["phv"]
            expected.append(want)
        else:
            dut.valid_i.value = 0
        await FallingEdge(dut.clk_i)
        index = cycle - (LATENCY - 1)
        if 0 <= index < len(vectors):
            got = int(dut.phv_o.value)
            if got != expected[index]:
                mismatches.append((index, got ^ expected[index]))
    return mismatches


def describe(mismatches):
    out = []
    for index, diff in mismatches[:5]:
        bits = [b for b in range(am.PHV_BITS) if (diff >> b) & 1]
        out.append(f"vector {index}: {len(bits)} bits differ, first {bits[:8]}")
    return "; ".join(out)


def vector(rng, slots, valid=1):
    return dict(valid=valid, ops=am.pack(slots), phv=rng.getrandbits(am.PHV_BITS),
                data=rng.getrandbits(32), hash0=rng.getrandbits(32), hash1=rng.getrandbits(32))


def random_cnt(rng, crowded):
    cls = rng.choice([B, H, W, W, W, H, B, am.NONE_CLASS]) if rng.random() < 0.95 else 3
    idx = rng.randrange(3) if crowded else rng.randrange(64)
    return cnt(cls, idx)


def random_op(rng, crowded):
    opcode = rng.randrange(16) if rng.random() < 0.1 else rng.randrange(1, 12)
    kind = rng.randrange(8) if rng.random() < 0.1 else rng.randrange(5)
    src = rng.getrandbits(32)
    if kind == am.SRC_CONTAINER:
        src = (src & ~0xFF) | random_cnt(rng, crowded)
    if opcode in (am.SHL, am.SHR) and rng.random() < 0.7:
        kind, src = am.SRC_IMMEDIATE, rng.randrange(40)
    return (opcode | random_cnt(rng, crowded) << 4 | rng.randrange(32) << 12 |
            rng.randrange(32) << 17 | kind << 22 | src << 25 | rng.getrandbits(3) << 57)


async def check_cases(dut, vectors):
    """Each vector carries a hand-computed result, also checked against the model."""
    for n, v in enumerate(vectors):
        model = am.apply(v["ops"], v["phv"], v["data"], v["hash0"], v["hash1"])
        assert model == v["after"], f"case {n}: model disagrees with the hand result"
    mismatches = await run_vectors(dut, vectors)
    assert not mismatches, describe(mismatches)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def every_operation_on_fields(dut):
    """Each opcode and source kind on B, H and W fields at several positions and widths."""
    rng = random.Random(11)
    await setup(dut)
    vectors = []
    placements = {B: [(0, 8), (3, 4), (7, 1), (4, 8)], H: [(0, 16), (5, 7), (15, 1), (8, 12)],
                  W: [(0, 32), (31, 1), (9, 13), (16, 16), (20, 20)]}
    for opcode in range(am.SET, am.MAX + 1):
        for kind in range(5):
            for cls, spots in placements.items():
                for lsb, width in spots:
                    dst = cnt(cls, rng.randrange(64))
                    src = rng.getrandbits(32)
                    if kind == am.SRC_CONTAINER:
                        src = cnt(rng.randrange(3), rng.randrange(64))
                    if kind == am.SRC_IMMEDIATE and opcode in (am.SHL, am.SHR):
                        src = rng.randrange(36)
                    o = op(opcode, dst, lsb, width, kind, src, rng.randrange(32))
                    vectors.append(vector(rng, {rng.randrange(32): o}))
    mismatches = await run_vectors(dut, vectors)
    assert not mismatches, describe(mismatches)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def arithmetic_wraps_in_field(dut):
    """Hand-computed results: wrap at the field width, shift limits, min and max."""
    rng = random.Random(12)
    await setup(dut)
    w5 = cnt(W, 5)
    b2 = cnt(B, 2)
    cases = [
        # opcode, dst, lsb, width, immediate, input container value, expected container value
        (am.ADD, w5, 8, 8, 1, 0x1234FF56, 0x12340056),
        (am.SUB, w5, 8, 8, 1, 0x12340056, 0x1234FF56),
        (am.SHL, w5, 0, 32, 32, 0xFFFFFFFF, 0x00000000),
        (am.SHL, w5, 4, 8, 3, 0x00000FF0, 0x00000F80),
        (am.SHR, w5, 4, 8, 3, 0x00000FF0, 0x000001F0),
        (am.MIN, w5, 16, 16, 0x10005, 0xABCD1234, 0x00051234),
        (am.MAX, w5, 16, 16, 0x10005, 0x00021234, 0x00051234),
        (am.MIN, w5, 0, 8, 0x7F, 0x000000F0, 0x0000007F),
        (am.MAX, w5, 0, 8, 0xF0, 0x000000F0, 0x000000F0),
        (am.NOT, b2, 4, 8, 0x0, 0x0F, 0xFF),
        (am.SET, b2, 6, 4, 0xF, 0x00, 0xC0),
        (am.XOR, w5, 31, 1, 1, 0x80000001, 0x00000001),
    ]
    vectors = []
    for opcode, dst, lsb, width, imm, before, after in cases:
        v = vector(rng, {7: op(opcode, dst, lsb, width, am.SRC_IMMEDIATE, imm)})
        v["phv"] = am.write(v["phv"], dst, before)
        v["after"] = am.write(v["phv"], dst, after)
        vectors.append(v)
    await check_cases(dut, vectors)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def higher_slot_takes_container(dut):
    """Two or more slots naming one container: the highest slot's field is inserted into the
    input value and the fields of the lower slots are gone, even where they do not overlap."""
    rng = random.Random(13)
    await setup(dut)
    w9, h4, b1, h7 = cnt(W, 9), cnt(H, 4), cnt(B, 1), cnt(H, 7)
    v = vector(rng, {
        5: op(am.SET, w9, 0, 8, am.SRC_IMMEDIATE, 0x11),
        20: op(am.SET, w9, 8, 8, am.SRC_IMMEDIATE, 0xAA),
        31: op(am.SET, w9, 24, 4, am.SRC_IMMEDIATE, 0x5),
        0: op(am.ADD, h4, 0, 16, am.SRC_IMMEDIATE, 1),
        1: op(am.ADD, h4, 0, 16, am.SRC_IMMEDIATE, 2),
        2: op(am.SET, b1, 0, 8, am.SRC_CONTAINER, h4),
        # the lower slot writes the high byte, the higher one the low byte
        9: op(am.SET, h7, 8, 8, am.SRC_IMMEDIATE, 0xEE),
        10: op(am.SET, h7, 0, 4, am.SRC_IMMEDIATE, 0x3),
        # a nop and a write to class 3 name no container
        11: op(am.NOP, h7, 0, 16, am.SRC_IMMEDIATE, 0x7777),
        12: op(am.SET, cnt(am.NONE_CLASS, 7), 0, 16, am.SRC_IMMEDIATE, 0x7777),
    })
    v["phv"] = am.write(v["phv"], w9, 0x76543210)
    v["phv"] = am.write(v["phv"], h4, 0x1000)
    v["phv"] = am.write(v["phv"], h7, 0x1234)
    after = am.write(v["phv"], w9, 0x75543210)
    after = am.write(after, h4, 0x1002)
    after = am.write(after, b1, 0x00)
    after = am.write(after, h7, 0x1233)
    v["after"] = after
    await check_cases(dut, [v])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def thirty_two_word_containers(dut):
    """One word with 32 operations on 32 different W containers, each reading another."""
    rng = random.Random(15)
    await setup(dut)
    vectors = []
    for n in range(8):
        targets = rng.sample(range(64), 32)
        slots = {}
        v = vector(rng, {})
        after = v["phv"]
        for slot, idx in enumerate(targets):
            src = cnt(W, (idx + 1 + n) % 64)
            slots[slot] = op(am.ADD, cnt(W, idx), 0, 32, am.SRC_CONTAINER, src)
            total = (am.read(v["phv"], cnt(W, idx)) + am.read(v["phv"], src)) & 0xFFFFFFFF
            after = am.write(after, cnt(W, idx), total)
        v["ops"] = am.pack(slots)
        v["after"] = after
        vectors.append(v)
    await check_cases(dut, vectors)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def fields_at_container_top(dut):
    """Fields in the top bits of W, H and B containers, and widths that run past the top."""
    rng = random.Random(16)
    await setup(dut)
    w3, h3, b3 = cnt(W, 3), cnt(H, 3), cnt(B, 3)
    cases = [
        # dst, lsb, width, immediate, input value, expected value
        (w3, 24, 8, 0xA5, 0x12345678, 0xA5345678),
        (h3, 8, 8, 0xA5, 0x1234, 0xA534),
        (b3, 0, 8, 0xA5, 0x12, 0xA5),
        (w3, 28, 8, 0xA5, 0x12345678, 0x52345678),
        (h3, 12, 16, 0xABCD, 0x1234, 0xD234),
        (b3, 5, 32, 0xFFFFFFFF, 0x12, 0xF2),
        (b3, 7, 2, 0x3, 0x00, 0x80),
    ]
    vectors = []
    for dst, lsb, width, imm, before, after in cases:
        v = vector(rng, {rng.randrange(32): op(am.SET, dst, lsb, width, am.SRC_IMMEDIATE, imm)})
        v["phv"] = am.write(v["phv"], dst, before)
        v["after"] = am.write(v["phv"], dst, after)
        vectors.append(v)
    # the add of a field in the top bits wraps within the field
    v = vector(rng, {30: op(am.ADD, w3, 24, 8, am.SRC_IMMEDIATE, 0x02)})
    v["phv"] = am.write(v["phv"], w3, 0xFF000001)
    v["after"] = am.write(v["phv"], w3, 0x01000001)
    vectors.append(v)
    await check_cases(dut, vectors)


@cocotb.test(timeout_time=TIMEOUT_US * 5, timeout_unit="us")
async def random_words(dut):
    """Full random words, crowded destinations for priority, idle and invalid cycles."""
    rng = random.Random(14)
    await setup(dut)
    vectors = []
    for n in range(600):
        crowded = n % 2 == 0
        slots = {slot: random_op(rng, crowded) for slot in range(32) if rng.random() < 0.8}
        vectors.append(vector(rng, slots, valid=int(rng.random() < 0.9)))
    mismatches = await run_vectors(dut, vectors)
    assert not mismatches, describe(mismatches)
