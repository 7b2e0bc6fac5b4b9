import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, with_timeout

from ctrl_env import (
    ARG_SLOTS, BUILD, CFG_TARGETS, CMD_CTRL, CMD_DATA, CMD_LEVEL, CTRL_CNT_READ, CTRL_METER_CFG,
    CTRL_METER_READ, CTRL_REG_READ, CTRL_REG_WRITE, CTRL_SCRUB, CTRL_TCAM_WRITE, DECERR, ECC_DBE,
    ECC_COUNT_MAX, ECC_DBE_LOC, ECC_SBE, EPOCH, ID, ID_VALUE, INFLIGHT, IRQ_ENABLE, IRQ_STATUS,
    NUM_COUNTERS, NUM_METERS, OKAY, OP_ARG, OP_CFG_WRITE, OP_COMMIT, OP_COUNTER_READ,
    OP_EXACT_DELETE, OP_EXACT_INSERT, OP_EXACT_SEED, OP_METER_CFG, OP_METER_READ, OP_REG_READ,
    OP_REG_WRITE, OP_TCAM_WRITE, OPCODES, PERIOD_NS, PERR, PERR_EVT, RSP_DATA0, RSP_POP,
    RSP_STATUS, RX_DROP, RX_EVT, SCRUB_INDEX, SCRUB_INTERVAL, SCRUB_WRAP, SLOT_SPACING, SLVERR,
    ST_ARG_ERROR, ST_BAD_ARRAY, ST_BAD_INDEX, ST_BAD_OPCODE, ST_BAD_STAGE, ST_BUSY, ST_DUP,
    ST_ECC_ERROR, ST_FULL, ST_LOCKED, ST_MISSING, ST_OK, ST_RESERVED, STATUS, TBL_DELETE,
    TBL_INSERT, TBL_SEED, TX_DROP, TX_EVT, Env, arg_desc, desc, ecc_sum, split_slots)

MASK32 = 0xFFFFFFFF


async def run(dut, body, cycles, **start):
    env = Env(dut)
    await env.start(**start)
    await with_timeout(body(env), cycles * PERIOD_NS, "ns")
    assert not env.spacing_errors, env.spacing_errors[:10]


# reference rules for descriptor checks, written from the interface manual
class ArgBuffer:
    def __init__(self):
        self.slots = {}
        self.poison = False

    def after(self, words, status):
        opcode = words[0] & 0xFF
        if opcode == OP_ARG:
            if status == ST_OK:
                self.slots[(words[0] >> 20) & 0x1F] = words[1] | words[2] << 32 | words[3] << 64
            else:
                self.poison = True
        else:
            self.slots = {}
            self.poison = False


def used_fields(opcode, target):
    if opcode == OP_ARG:
        return {"count", "w1", "imm_lo", "imm_hi"}
    base = {"count"}
    staged = {"stage"}
    table = {
        OP_CFG_WRITE: ({"stage"} if target >= 5 else set()) | {"index", "target"},
        OP_COMMIT: set(),
        OP_EXACT_INSERT: staged | {"action", "imm_hi"},
        OP_EXACT_DELETE: staged,
        OP_EXACT_SEED: staged | {"imm_lo", "imm_hi"},
        OP_TCAM_WRITE: staged | {"index"},
        OP_REG_READ: staged | {"index", "array"},
        OP_REG_WRITE: staged | {"index", "array", "imm_lo", "imm_hi"},
        OP_COUNTER_READ: staged | {"index", "clear"},
        OP_METER_CFG: staged | {"index"},
        OP_METER_READ: staged | {"index"},
    }
    return base | table[opcode]


def expected_status(words, params, args, commit_active=False):
    w0, w1, imm_lo, imm_hi = words
    opcode = w0 & 0xFF
    stage = (w0 >> 16) & 0xF
    count = (w0 >> 20) & 0x1F
    index = w1 & 0xFFFF
    array = (w1 >> 16) & 0xF
    target = (w1 >> 24) & 0x1F
    if opcode not in OPCODES:
        return ST_BAD_OPCODE

    used = used_fields(opcode, target)
    reserved = w0 >> 25
    if "stage" not in used:
        reserved |= stage
    if "w1" not in used:
        reserved |= w1 & (0x7 << 21 | 0x7 << 29)
        for name, value in (("index", index), ("array", array), ("clear", (w1 >> 20) & 1),
                            ("target", target)):
            if name not in used:
                reserved |= value
    if "imm_lo" not in used:
        reserved |= imm_lo & (~0xFF if "action" in used else MASK32)
    if "imm_hi" not in used:
        reserved |= imm_hi
    if reserved:
        return ST_RESERVED

    staged = opcode not in (OP_ARG, OP_COMMIT) and not (opcode == OP_CFG_WRITE and target < 5)
    if staged and stage >= params["NUM_STAGES"]:
        return ST_BAD_STAGE
    if opcode in (OP_REG_READ, OP_REG_WRITE) and array >= 2:
        return ST_BAD_ARRAY
    if opcode == OP_CFG_WRITE and target not in CFG_TARGETS:
        return ST_BAD_ARRAY

    limit = {
        OP_TCAM_WRITE: params["TCAM_ENTRIES"],
        OP_REG_READ: params["SALU_DEPTH"],
        OP_REG_WRITE: params["SALU_DEPTH"],
        OP_COUNTER_READ: NUM_COUNTERS,
        OP_METER_CFG: NUM_METERS,
        OP_METER_READ: NUM_METERS,
    }
    if opcode == OP_ARG and count >= ARG_SLOTS:
        return ST_BAD_INDEX
    if opcode == OP_CFG_WRITE and index >= CFG_TARGETS[target][1]:
        return ST_BAD_INDEX
    if opcode in limit and index >= limit[opcode]:
        return ST_BAD_INDEX

    if opcode != OP_ARG:
        needed = {OP_EXACT_INSERT: 2, OP_EXACT_DELETE: 2, OP_TCAM_WRITE: 2, OP_METER_CFG: 2}
        need = CFG_TARGETS[target][2] if opcode == OP_CFG_WRITE else needed.get(opcode, 0)
        if args.poison or count != need or set(args.slots) != set(range(count)):
            return ST_ARG_ERROR
    if opcode == OP_COMMIT and commit_active:
        return ST_BUSY
    return ST_OK


def assert_quiet(env, what):
    assert not env.cfg_beats, f"{what}: configuration beats {env.cfg_beats}"
    assert not env.ctrl_reqs, f"{what}: control slots {env.ctrl_reqs}"
    assert not env.tbl_reqs, f"{what}: table requests {env.tbl_reqs}"
    assert not env.commits, f"{what}: commit activity {env.commits}"


@cocotb.test()
async def test_register_reset_and_access(dut):
    async def body(env):
        p = env.params
        build = (p["NUM_STAGES"] | (p["EXACT_DEPTH"].bit_length() - 1) << 8
                 | (p["TCAM_ENTRIES"].bit_length() - 1) << 16
                 | (p["SALU_DEPTH"].bit_length() - 1) << 24)
        expect = {ID: ID_VALUE, BUILD: build, STATUS: 1, EPOCH: 0, CMD_LEVEL: 0, RSP_STATUS: 0,
                  IRQ_STATUS: 0, IRQ_ENABLE: 0, SCRUB_INTERVAL: 0, SCRUB_INDEX: 0, INFLIGHT: 0,
                  ECC_SBE: 0, ECC_DBE: 0, ECC_DBE_LOC: 0}
        for i in range(4):
            expect[RSP_DATA0 + 4 * i] = 0
        for i in range(32):
            expect[RX_DROP + 4 * i] = 0
        for i in range(7):
            expect[PERR + 4 * i] = 0
        for i in range(8):
            expect[TX_DROP + 4 * i] = 0

        for addr, value in expect.items():
            got = await env.read_ok(addr)
            assert got == value, f"reset value of 0x{addr:04x}: 0x{got:08x}, expected 0x{value:08x}"

        # write-only registers read as zero
        for addr in (CMD_DATA, CMD_CTRL, RSP_POP):
            assert await env.read(addr) == (0, OKAY)

        # read-only registers ignore writes
        read_only = [ID, BUILD, EPOCH, CMD_LEVEL, RSP_STATUS, SCRUB_INDEX, INFLIGHT, ECC_DBE_LOC]
        read_only += [RSP_DATA0 + 4 * i for i in range(4)]
        for addr in read_only:
            assert await env.write(addr, MASK32) == OKAY
            assert await env.read_ok(addr) == expect[addr], f"0x{addr:04x} changed by a write"

        # read-write registers
        assert await env.write(IRQ_ENABLE, MASK32) == OKAY
        assert await env.read_ok(IRQ_ENABLE) == 0x3
        assert await env.write(IRQ_ENABLE, 0x2) == OKAY
        assert await env.read_ok(IRQ_ENABLE) == 0x2
        assert await env.write(IRQ_ENABLE, 0) == OKAY
        assert await env.write(SCRUB_INTERVAL, 0x89ABCDEF) == OKAY
        assert await env.read_ok(SCRUB_INTERVAL) == 0x89ABCDEF
        assert await env.write(SCRUB_INTERVAL, 0) == OKAY
        assert await env.read_ok(SCRUB_INTERVAL) == 0

        # write-one-to-clear bits with nothing pending stay clear, read-only bits stay
        assert await env.write(IRQ_STATUS, MASK32) == OKAY
        assert await env.read_ok(IRQ_STATUS) == 0
        assert await env.write(STATUS, MASK32) == OKAY
        assert await env.read_ok(STATUS) == 1

        # counters take a write as a clear
        for addr in (RX_DROP, PERR + 24, TX_DROP + 28, ECC_SBE, ECC_DBE):
            assert await env.write(addr, MASK32) == OKAY
            assert await env.read_ok(addr) == 0

        # addresses outside the map
        for addr in (0x001C, 0x0038, 0x003C, 0x0054, 0x0080, 0x00FC, 0x019C, 0x01CC, 0x01FC, 0x0200,
                     0x1000, 0xFFFC):
            assert await env.read(addr) == (0, DECERR), f"read 0x{addr:04x}"
            assert await env.write(addr, MASK32) == DECERR, f"write 0x{addr:04x}"

        # nothing reached the pipeline
        assert_quiet(env, "register accesses")
        assert not env.scrubs

    await run(dut, body, 20000)


@cocotb.test()
async def test_no_access_before_init(dut):
    async def body(env):
        d = env.dut
        d.s_axil_awaddr.value = IRQ_ENABLE
        d.s_axil_wdata.value = 0x1
        d.s_axil_wstrb.value = 0xF
        d.s_axil_awvalid.value = 1
        d.s_axil_wvalid.value = 1
        d.s_axil_araddr.value = ID
        d.s_axil_arvalid.value = 1
        d.s_axil_bready.value = 1
        d.s_axil_rready.value = 1

        # in reset
        for _ in range(5):
            await RisingEdge(d.clk)
            await ReadOnly()
            assert int(d.s_axil_awready.value) == 0
            assert int(d.s_axil_wready.value) == 0
            assert int(d.s_axil_arready.value) == 0
            assert int(d.ready.value) == 0
        await RisingEdge(d.clk)
        d.rst_n.value = 1
        env.in_reset = False

        # out of reset, sweep not finished
        for _ in range(80):
            await RisingEdge(d.clk)
            await ReadOnly()
            assert int(d.s_axil_awready.value) == 0
            assert int(d.s_axil_wready.value) == 0
            assert int(d.s_axil_arready.value) == 0
            assert int(d.s_axil_bvalid.value) == 0
            assert int(d.s_axil_rvalid.value) == 0
            assert int(d.ready.value) == 0
        await RisingEdge(d.clk)
        d.init_done.value = 1

        # ready one cycle after init_done, and the held requests go through in that cycle
        await RisingEdge(d.clk)
        await ReadOnly()
        assert int(d.ready.value) == 1
        assert int(d.s_axil_awready.value) == 1
        assert int(d.s_axil_wready.value) == 1
        assert int(d.s_axil_arready.value) == 1
        await RisingEdge(d.clk)
        d.s_axil_awvalid.value = 0
        d.s_axil_wvalid.value = 0
        d.s_axil_arvalid.value = 0

        got_b = got_r = False
        for _ in range(10):
            await ReadOnly()
            if int(d.s_axil_bvalid.value):
                assert int(d.s_axil_bresp.value) == 0
                got_b = True
            if int(d.s_axil_rvalid.value):
                assert int(d.s_axil_rresp.value) == 0
                assert int(d.s_axil_rdata.value) == ID_VALUE
                got_r = True
            await RisingEdge(d.clk)
        assert got_b and got_r

        # the write took effect
        assert await env.read_ok(IRQ_ENABLE) == 1
        assert_quiet(env, "init gate")

    env = Env(dut)
    await env.start(raw_axi=True)
    await with_timeout(body(env), 5000 * PERIOD_NS, "ns")


@cocotb.test()
async def test_error_statuses(dut):
    async def body(env):
        p = env.params
        stages = p["NUM_STAGES"]
        args = ArgBuffer()
        cases = []

        # unknown opcodes
        for opcode in (0x00, 0x0D, 0x10, 0x80, 0xFF):
            cases.append(desc(opcode, stage=stages))
        # reserved bits in word 0 and word 1 for every opcode
        for opcode in OPCODES:
            cases.append(desc(opcode, rsvd0=0x40))
            if opcode != OP_ARG:
                cases.append(desc(opcode, rsvd1=1 << 22, index=0))
                cases.append(desc(opcode, rsvd1=1 << 30))
        # fields an opcode does not use
        cases += [desc(OP_COMMIT, stage=1), desc(OP_COMMIT, index=3), desc(OP_COMMIT, imm_lo=1),
                  desc(OP_COMMIT, imm_hi=1 << 31), desc(OP_EXACT_INSERT, count=2, imm_lo=0x100),
                  desc(OP_EXACT_DELETE, count=2, index=1), desc(OP_COUNTER_READ, array=1),
                  desc(OP_REG_READ, clear=1), desc(OP_METER_READ, imm_hi=5),
                  desc(OP_TCAM_WRITE, count=2, target=3), arg_desc(0, 5, stage=1),
                  desc(OP_CFG_WRITE, target=2, stage=1, count=1),
                  desc(OP_EXACT_SEED, index=1)]
        # stage out of range, reserved wins over stage
        for opcode in (OP_EXACT_INSERT, OP_EXACT_DELETE, OP_EXACT_SEED, OP_TCAM_WRITE, OP_REG_READ,
                       OP_REG_WRITE, OP_COUNTER_READ, OP_METER_CFG, OP_METER_READ):
            cases.append(desc(opcode, stage=stages))
            cases.append(desc(opcode, stage=15))
        cases.append(desc(OP_CFG_WRITE, target=8, stage=stages, count=24))
        cases.append(desc(OP_REG_READ, stage=stages, rsvd0=1))
        # array and target, stage wins over array
        cases += [desc(OP_REG_READ, array=2), desc(OP_REG_WRITE, array=15),
                  desc(OP_CFG_WRITE, target=10, count=1), desc(OP_CFG_WRITE, target=31, count=1),
                  desc(OP_REG_READ, stage=stages, array=3)]
        # index limits, array wins over index
        cases += [desc(OP_TCAM_WRITE, index=p["TCAM_ENTRIES"], count=2),
                  desc(OP_REG_READ, index=p["SALU_DEPTH"]),
                  desc(OP_REG_WRITE, index=0xFFFF, array=1),
                  desc(OP_COUNTER_READ, index=NUM_COUNTERS),
                  desc(OP_METER_CFG, index=NUM_METERS, count=2),
                  desc(OP_METER_READ, index=NUM_METERS + 7),
                  desc(OP_REG_READ, index=p["SALU_DEPTH"], array=2),
                  arg_desc(ARG_SLOTS, 1), arg_desc(31, 1)]
        for target, (_, entries, chunks) in CFG_TARGETS.items():
            cases.append(desc(OP_CFG_WRITE, target=target, index=entries, count=chunks,
                              stage=stages - 1 if target >= 5 else 0))
        # argument count mismatch without arguments
        cases += [desc(OP_EXACT_INSERT, count=2), desc(OP_TCAM_WRITE, count=0),
                  desc(OP_REG_READ, count=1), desc(OP_COMMIT, count=1),
                  desc(OP_CFG_WRITE, target=6, count=1)]

        for tag, words in enumerate(cases):
            words[0] = (words[0] & ~0xFF00) | (tag & 0xFF) << 8
            expect = expected_status(words, p, args)
            assert expect != ST_OK, f"case {tag} is not an error: {[hex(w) for w in words]}"
            env.clear_logs()
            rsp = await env.command(words)
            assert rsp["status"] == expect, \
                f"case {tag} {[hex(w) for w in words]}: status {rsp['status']}, expected {expect}"
            assert rsp["opcode"] == words[0] & 0xFF and rsp["tag"] == tag & 0xFF
            assert rsp["data"] == 0 and rsp["moves"] == 0 and rsp["rsvd"] == 0
            await env.cycles(5)
            assert_quiet(env, f"case {tag}")
            args.after(words, rsp["status"])

        # an operation that fails a check still clears loaded arguments
        await env.args(0x1234, 2)
        rsp = await env.command(desc(OP_EXACT_INSERT, stage=stages, count=2))
        assert rsp["status"] == ST_BAD_STAGE
        rsp = await env.command(desc(OP_EXACT_INSERT, stage=0, count=2))
        assert rsp["status"] == ST_ARG_ERROR

        # argument set that does not match the count
        env.clear_logs()
        await env.args(0x55, 1)
        rsp = await env.command(desc(OP_EXACT_DELETE, count=2))
        assert rsp["status"] == ST_ARG_ERROR
        await env.args(0x55, 3)
        rsp = await env.command(desc(OP_EXACT_DELETE, count=2))
        assert rsp["status"] == ST_ARG_ERROR
        rsp = await env.command(arg_desc(1, 7))
        assert rsp["status"] == ST_OK
        rsp = await env.command(desc(OP_METER_CFG, count=2))
        assert rsp["status"] == ST_ARG_ERROR
        await env.cycles(5)
        assert_quiet(env, "argument mismatch")

        # a commit while a commit drains
        env.admit_queue.append(("admit", 0))
        await env.cycles(3)
        rsp = await env.commit()
        assert rsp["status"] == ST_OK and rsp["data"] == 1
        env.clear_logs()
        rsp = await env.commit(tag=0x5A)
        assert rsp["status"] == ST_BUSY and rsp["data"] == 0 and rsp["tag"] == 0x5A
        await env.cycles(10)
        assert_quiet(env, "busy commit")
        assert await env.read_ok(EPOCH) == 1

    await run(dut, body, 200000)


@cocotb.test()
async def test_argument_poisoning(dut):
    async def body(env):
        rng = env.rng
        key_a = rng.getrandbits(128)
        key_b = rng.getrandbits(128)

        # a clean insert leaves key A in the buffer history
        rsp = await env.exact_insert(2, key_a, 7, 0x2A)
        assert rsp["status"] == ST_OK
        assert env.tbl_reqs[-1]["key"] == key_a

        # second argument of key B rejected: the insert must fail and send nothing
        for bad in (arg_desc(1, key_b >> 96, stage=3), arg_desc(ARG_SLOTS, key_b >> 96),
                    [OP_ARG | 1 << 20 | 1 << 31, 0, 0, 0]):
            env.clear_logs()
            lo, hi = split_slots(key_b, 2)
            assert (await env.command(arg_desc(0, lo)))["status"] == ST_OK
            rsp = await env.command(bad)
            assert rsp["status"] in (ST_RESERVED, ST_BAD_INDEX)
            assert (await env.command(arg_desc(1, hi)))["status"] == ST_OK
            rsp = await env.command(desc(OP_EXACT_INSERT, stage=2, count=2, imm_lo=9, imm_hi=1))
            assert rsp["status"] == ST_ARG_ERROR
            await env.cycles(80)
            assert_quiet(env, "poisoned insert")

            # the buffer is clean again after the failed operation
            rsp = await env.exact_insert(2, key_b, 9, 1)
            assert rsp["status"] == ST_OK
            req = env.tbl_reqs[-1]
            assert (req["op"], req["key"], req["action"], req["data"]) == (TBL_INSERT, key_b, 9, 1)
            rsp = await env.exact_delete(2, key_b)
            assert rsp["status"] == ST_OK

        # a poisoned buffer fails any operation, even one without arguments
        env.clear_logs()
        rsp = await env.command(arg_desc(0, 1, stage=1))
        assert rsp["status"] == ST_RESERVED
        rsp = await env.command(desc(OP_REG_READ, stage=1, index=3))
        assert rsp["status"] == ST_ARG_ERROR
        rsp = await env.command(desc(OP_REG_READ, stage=1, index=3))
        assert rsp["status"] == ST_OK
        assert len(env.ctrl_reqs) == 1

    await run(dut, body, 100000)


@cocotb.test()
async def test_command_fifo_overflow(dut):
    async def body(env):
        env.ctrl_hold = True
        values = {}
        for i in range(20):
            env.model[i % env.stages].regs[0][i] = env.rng.getrandbits(64)
            values[i] = env.model[i % env.stages].regs[0][i]

        # the engine holds the first read, the fifo takes sixteen more
        for tag in range(17):
            resp = await env.send(desc(OP_REG_READ, tag=tag, stage=tag % env.stages, index=tag))
            assert resp == OKAY
        level = await env.read_ok(CMD_LEVEL)
        assert level & 0x1F == 16 and (level >> 8) & 3 == 0, hex(level)

        # the eighteenth is refused, twice, and the flags stick
        for tag in (17, 18):
            words = desc(OP_REG_READ, tag=tag, stage=0, index=tag)
            for w in words[:3]:
                assert await env.write(CMD_DATA, w) == OKAY
            assert (await env.read_ok(CMD_LEVEL) >> 8) & 3 == 3
            assert await env.write(CMD_DATA, words[3]) == SLVERR
            level = await env.read_ok(CMD_LEVEL)
            assert level & 0x1F == 16 and (level >> 8) & 3 == 0, hex(level)
        assert await env.read_ok(STATUS) & 0x2
        assert await env.read_ok(IRQ_STATUS) == 0x2

        # release, every accepted descriptor answers in order
        env.ctrl_hold = False
        for tag in range(17):
            rsp = await env.response()
            assert rsp["tag"] == tag and rsp["opcode"] == OP_REG_READ and rsp["status"] == ST_OK
            assert rsp["data"] == values[tag]
        assert len(env.ctrl_reqs) == 17
        assert await env.read_ok(RSP_STATUS) == 0

        # later descriptors work, the flag clears only when written
        rsp = await env.command(desc(OP_REG_READ, tag=19, stage=0, index=19))
        assert rsp["status"] == ST_OK and rsp["tag"] == 19
        assert await env.read_ok(STATUS) & 0x2
        assert await env.write(STATUS, 0x2) == OKAY
        assert await env.read_ok(STATUS) & 0x2 == 0
        assert await env.write(IRQ_STATUS, 0x2) == OKAY
        assert await env.read_ok(IRQ_STATUS) == 0

        # a half-written descriptor can be dropped
        assert await env.write(CMD_DATA, 0xDEAD) == OKAY
        assert await env.write(CMD_CTRL, 1) == OKAY
        assert (await env.read_ok(CMD_LEVEL) >> 8) & 3 == 0
        rsp = await env.command(desc(OP_COMMIT, tag=3))
        assert rsp["status"] == ST_OK and rsp["tag"] == 3

    await run(dut, body, 100000)


@cocotb.test()
async def test_response_fifo_full_waits(dut):
    async def body(env):
        stage = env.stages - 1
        for i in range(20):
            assert await env.send(desc(OP_REG_WRITE, tag=i, stage=stage, index=i % 4,
                                       imm_lo=i, imm_hi=0x100 + i)) == OKAY
        await env.cycles(600)
        level = await env.read_ok(CMD_LEVEL)
        assert (level >> 16) & 0x1F == 16 and level & 0x1F == 4, hex(level)
        assert len(env.ctrl_reqs) == 16

        # expected old values follow the order of the writes
        shadow = {}
        for i in range(20):
            rsp = await env.response()
            assert rsp["tag"] == i and rsp["status"] == ST_OK
            assert rsp["data"] == shadow.get(i % 4, 0)
            shadow[i % 4] = (0x100 + i) << 32 | i
        assert len(env.ctrl_reqs) == 20
        assert await env.read_ok(CMD_LEVEL) == 0

    await run(dut, body, 100000)


@cocotb.test()
async def test_commit_epochs(dut):
    async def body(env):
        env.busy_cycles = (0, 300)
        env.parse_busy_cycles = (0, 120)
        epoch = 0
        for _ in range(6):
            bank_before = epoch & 1
            env.clear_logs()
            rsp = await env.commit()
            epoch += 1
            assert rsp["status"] == ST_OK and rsp["data"] == epoch
            loads = [c for c in env.commits if c["load"]]
            parse_loads = [c for c in env.commits if c["parse_load"]]
            switches = [c for c in env.commits if c["switch"]]
            assert len(loads) == 1 and len(parse_loads) == 1 and len(switches) == 1, env.commits
            load, parse_load, switch = loads[0]["cycle"], parse_loads[0]["cycle"], switches[0]["cycle"]
            assert loads[0]["bank"] == 1 - bank_before
            assert load == env.w_handshakes[3] + 5, (env.w_handshakes, load)

            # the parser is told to load only once the stages' copy is over, and the epoch
            # switches once busy is low after it, each one cycle after the busy input falls
            copy_busy = [c for c in env.busy_log if c < parse_load]
            drain_busy = [c for c in env.busy_log if c > parse_load]
            assert parse_load == max([load + 3] + [c + 2 for c in copy_busy]), (load, copy_busy, parse_load)
            assert switch == max([parse_load + 2] + [c + 2 for c in drain_busy]), \
                (parse_load, drain_busy, switch)
            assert all(c < switch for c in env.busy_log)
            assert loads[0]["epoch_bank"] == bank_before and parse_loads[0]["epoch_bank"] == bank_before
            assert switches[0]["epoch_bank"] == epoch & 1
            assert int(env.dut.epoch_bank.value) == epoch & 1
            assert await env.read_ok(EPOCH) == epoch

        # frames admitted during the stages' copy carry the old bank and keep the drain going
        env.busy_cycles = (80, 80)
        env.parse_busy_cycles = (6, 6)
        bank = epoch & 1
        env.clear_logs()
        task = cocotb.start_soon(env.commit())
        while not env.commits:
            await env.cycles(1)
        assert env.commits[0]["load"]
        await env.cycles(10)
        env.admit_queue += [("admit", bank)] * 2
        rsp = await task
        epoch += 1
        assert rsp["status"] == ST_OK and rsp["data"] == epoch
        assert [c["cycle"] for c in env.commits if c["parse_load"]][0] > env.commits[0]["cycle"] + 80
        await env.cycles(20)
        assert await env.read_ok(INFLIGHT) == 2 << (16 * bank)
        assert await env.read_ok(STATUS) & 0x4
        env.admit_queue += [("retire", bank)] * 2
        await env.cycles(20)
        assert await env.read_ok(STATUS) & 0x4 == 0
        assert await env.read_ok(INFLIGHT) == 0

        # old-epoch frames keep the commit in progress
        env.busy_cycles = (1, 5)
        bank = epoch & 1
        env.admit_queue += [("admit", bank)] * 3
        await env.cycles(5)
        assert await env.read_ok(INFLIGHT) == 3 << (16 * bank)
        rsp = await env.commit()
        epoch += 1
        assert rsp["status"] == ST_OK and rsp["data"] == epoch
        env.admit_queue += [("admit", epoch & 1)] * 2
        await env.cycles(20)
        assert await env.read_ok(STATUS) & 0x4
        assert await env.read_ok(INFLIGHT) == 3 << (16 * bank) | 2 << (16 * (1 - bank))

        # a second commit is refused and changes nothing, other commands still run
        env.clear_logs()
        rsp = await env.commit()
        assert rsp["status"] == ST_BUSY
        assert await env.read_ok(EPOCH) == epoch
        await env.args(0xABC, 1)
        rsp = await env.command(desc(OP_CFG_WRITE, stage=1, target=7, count=1))
        assert rsp["status"] == ST_OK and len(env.cfg_beats) == 1
        assert not env.commits

        # the drain ends when the last old-epoch frame retires
        env.admit_queue += [("retire", bank)] * 2
        await env.cycles(20)
        assert await env.read_ok(STATUS) & 0x4
        env.admit_queue += [("retire", bank)]
        await env.cycles(20)
        assert await env.read_ok(STATUS) & 0x4 == 0
        rsp = await env.commit()
        epoch += 1
        assert rsp["status"] == ST_OK and rsp["data"] == epoch
        env.admit_queue += [("retire", 1 - bank)] * 2
        await env.cycles(20)
        assert await env.read_ok(INFLIGHT) == 0

    await run(dut, body, 100000)


@cocotb.test()
async def test_cfg_write_beats(dut):
    async def body(env):
        rng = env.rng
        plan = list(CFG_TARGETS) + [rng.choice(list(CFG_TARGETS)) for _ in range(12)]
        for target in plan:
            staged, entries, chunks = CFG_TARGETS[target]
            stage = rng.randrange(env.stages) if staged else 0
            index = rng.choice([0, entries - 1, rng.randrange(entries)])
            entry = rng.getrandbits(96 * chunks)
            env.clear_logs()
            await env.args(entry, chunks)
            tag = rng.randrange(256)
            rsp = await env.command(desc(OP_CFG_WRITE, tag=tag, stage=stage, target=target,
                                         index=index, count=chunks))
            assert rsp["status"] == ST_OK and rsp["tag"] == tag and rsp["data"] == 0
            beats = env.cfg_beats
            assert len(beats) == chunks, f"target {target}: {len(beats)} beats"
            for c, beat in enumerate(beats):
                assert beat["chunk"] == c and beat["last"] == int(c == chunks - 1)
                assert (beat["stage"], beat["target"], beat["index"]) == (stage, target, index)
                assert beat["data"] == (entry >> (96 * c)) & ((1 << 96) - 1)
                if c:
                    assert beat["cycle"] == beats[c - 1]["cycle"] + 1
            assert not env.ctrl_reqs and not env.tbl_reqs and not env.commits

    await run(dut, body, 200000)


@cocotb.test()
async def test_control_slots(dut):
    async def body(env):
        rng = env.rng
        p = env.params
        env.slot_ready_prob = 0.3

        for _ in range(30):
            stage = rng.randrange(env.stages)
            model = env.model[stage]
            kind = rng.choice(["reg_read", "reg_write", "cnt", "meter", "tcam"])
            env.clear_logs()
            tag = rng.randrange(256)
            if kind in ("reg_read", "reg_write"):
                array = rng.randrange(2)
                index = rng.choice([0, p["SALU_DEPTH"] - 1, rng.randrange(p["SALU_DEPTH"])])
                old = model.regs[array].get(index, 0)
                value = rng.getrandbits(64)
                if kind == "reg_read":
                    words = desc(OP_REG_READ, tag=tag, stage=stage, array=array, index=index)
                    op, operand = CTRL_REG_READ, 0
                else:
                    words = desc(OP_REG_WRITE, tag=tag, stage=stage, array=array, index=index,
                                 imm_lo=value & MASK32, imm_hi=value >> 32)
                    op, operand = CTRL_REG_WRITE, value
                rsp = await env.command(words)
                assert rsp["status"] == ST_OK and rsp["data"] == old
                if kind == "reg_write":
                    assert model.regs[array][index] == value
                expect = dict(scrub=0, stage=stage, op=op, array=array, clear=0, index=index,
                              operand=operand)
            elif kind == "cnt":
                index = rng.choice([0, NUM_COUNTERS - 1, rng.randrange(NUM_COUNTERS)])
                packets, octets = rng.getrandbits(64), rng.getrandbits(64)
                model.counters[index] = (packets, octets)
                clear = rng.randrange(2)
                rsp = await env.command(desc(OP_COUNTER_READ, tag=tag, stage=stage, index=index,
                                             clear=clear))
                assert rsp["status"] == ST_OK and rsp["data"] == packets | octets << 64
                expect = dict(scrub=0, stage=stage, op=CTRL_CNT_READ, array=0, clear=clear,
                              index=index, operand=0)
                rsp = await env.command(desc(OP_COUNTER_READ, stage=stage, index=index))
                assert rsp["data"] == (0 if clear else packets | octets << 64)
                env.ctrl_reqs = env.ctrl_reqs[:1]
            elif kind == "meter":
                index = rng.choice([0, NUM_METERS - 1, rng.randrange(NUM_METERS)])
                cir, cbs, pir, pbs = (rng.getrandbits(32) for _ in range(4))
                aware = rng.randrange(2)
                operand = cir | cbs << 32 | pir << 64 | pbs << 96 | aware << 128
                await env.args(operand, 2)
                rsp = await env.command(desc(OP_METER_CFG, tag=tag, stage=stage, index=index,
                                             count=2))
                assert rsp["status"] == ST_OK
                expect = dict(scrub=0, stage=stage, op=CTRL_METER_CFG, array=0, clear=0,
                              index=index, operand=operand)
                rsp = await env.command(desc(OP_METER_READ, stage=stage, index=index))
                assert rsp["status"] == ST_OK and rsp["data"] == cbs | pbs << 32
                assert env.ctrl_reqs[1]["op"] == CTRL_METER_READ
                assert env.ctrl_reqs[1]["index"] == index
                env.ctrl_reqs = env.ctrl_reqs[:1]
            else:
                index = rng.choice([0, p["TCAM_ENTRIES"] - 1, rng.randrange(p["TCAM_ENTRIES"])])
                value, mask = rng.getrandbits(64), rng.getrandbits(64)
                action, data, valid = rng.getrandbits(8), rng.getrandbits(32), rng.randrange(2)
                operand = value | mask << 64 | action << 128 | data << 136 | valid << 168
                await env.args(operand, 2)
                rsp = await env.command(desc(OP_TCAM_WRITE, tag=tag, stage=stage, index=index,
                                             count=2))
                assert rsp["status"] == ST_OK
                expect = dict(scrub=0, stage=stage, op=CTRL_TCAM_WRITE, array=0, clear=0,
                              index=index, operand=operand)
            assert len(env.ctrl_reqs) == 1
            got = {k: v for k, v in env.ctrl_reqs[0].items() if k not in ("cycle", "result")}
            assert got == expect, f"{kind}: {got} != {expect}"
            assert rsp["moves"] == 0
            assert not env.cfg_beats and not env.tbl_reqs

        # unused argument bits are not passed on
        env.clear_logs()
        await env.args((1 << 191) | (1 << 169) | 0x77, 2)
        rsp = await env.command(desc(OP_TCAM_WRITE, stage=0, index=1, count=2))
        assert rsp["status"] == ST_OK and env.ctrl_reqs[0]["operand"] == 0x77
        env.clear_logs()
        await env.args((1 << 191) | (1 << 129) | 0x66, 2)
        rsp = await env.command(desc(OP_METER_CFG, stage=0, index=1, count=2))
        assert rsp["status"] == ST_OK and env.ctrl_reqs[0]["operand"] == 0x66

        # an uncorrectable word reports the error with no data
        last = env.stages - 1
        env.model[last].regs[0][5] = 0x1234
        env.model[last].ecc_bad.add((CTRL_REG_READ, 5))
        rsp = await env.command(desc(OP_REG_READ, stage=last, index=5))
        assert rsp["status"] == ST_ECC_ERROR and rsp["data"] == 0

    await run(dut, body, 200000)


@cocotb.test()
async def test_exact_table(dut):
    async def body(env):
        rng = env.rng
        for model in env.model:
            model.capacity = 5
        installed = {s: {} for s in range(env.stages)}
        for i in range(60):
            stage = rng.randrange(env.stages)
            choices = ["insert", "insert", "delete", "seed"]
            if installed[stage]:
                choices += ["dup", "delete_present"]
            kind = rng.choice(choices)
            env.clear_logs()
            tag = i & 0xFF
            if kind in ("insert", "dup"):
                key = rng.choice(list(installed[stage])) if kind == "dup" else rng.getrandbits(128)
                action, data = rng.getrandbits(8), rng.getrandbits(32)
                full = len(installed[stage]) >= 5
                rsp = await env.exact_insert(stage, key, action, data, tag=tag)
                req = env.tbl_reqs[0]
                assert (req["op"], req["key"], req["action"], req["data"]) == \
                    (TBL_INSERT, key, action, data)
                if kind == "dup":
                    assert rsp["status"] == ST_DUP and rsp["moves"] == 0
                elif full:
                    assert rsp["status"] == ST_FULL
                else:
                    assert rsp["status"] == ST_OK
                    installed[stage][key] = (action, data)
                    assert rsp["moves"] == env.model[stage].last_moves
            elif kind in ("delete", "delete_present"):
                key = rng.choice(list(installed[stage])) if kind == "delete_present" \
                    else rng.getrandbits(128)
                rsp = await env.exact_delete(stage, key, tag=tag)
                req = env.tbl_reqs[0]
                assert (req["op"], req["key"], req["action"], req["data"]) == (TBL_DELETE, key, 0, 0)
                if kind == "delete_present":
                    assert rsp["status"] == ST_OK
                    del installed[stage][key]
                else:
                    assert rsp["status"] == ST_MISSING
                assert rsp["moves"] == 0
            else:
                seed_a, seed_b = rng.getrandbits(32), rng.getrandbits(32)
                rsp = await env.command(desc(OP_EXACT_SEED, tag=tag, stage=stage, imm_lo=seed_a,
                                             imm_hi=seed_b))
                req = env.tbl_reqs[0]
                assert (req["op"], req["key"], req["action"], req["data"]) == \
                    (TBL_SEED, seed_a | seed_b << 32, 0, 0)
                assert rsp["status"] == (ST_LOCKED if installed[stage] else ST_OK)
            assert rsp["tag"] == tag and rsp["data"] == 0
            assert len(env.tbl_reqs) == 1 and env.tbl_reqs[0]["stage"] == stage
            assert env.tbl_reqs[0]["valid_mask"] == 1 << stage
            assert not env.cfg_beats and not env.ctrl_reqs

    await run(dut, body, 300000)


def random_descriptor(rng, params):
    """Mostly valid descriptors with one field pushed out of range now and then."""
    stages = params["NUM_STAGES"]
    opcode = rng.choice(list(OPCODES) * 4 + [0x00, 0x0D, 0xEE])
    target = rng.choice(list(CFG_TARGETS))
    staged = opcode not in (OP_ARG, OP_COMMIT) and not (opcode == OP_CFG_WRITE and target < 5)
    stage = rng.randrange(stages) if staged else 0
    limits = {OP_TCAM_WRITE: params["TCAM_ENTRIES"], OP_REG_READ: params["SALU_DEPTH"],
              OP_REG_WRITE: params["SALU_DEPTH"], OP_COUNTER_READ: NUM_COUNTERS,
              OP_METER_CFG: NUM_METERS, OP_METER_READ: NUM_METERS,
              OP_CFG_WRITE: CFG_TARGETS[target][1]}
    index = rng.randrange(limits[opcode]) if opcode in limits else 0
    needed = {OP_EXACT_INSERT: 2, OP_EXACT_DELETE: 2, OP_TCAM_WRITE: 2, OP_METER_CFG: 2,
              OP_CFG_WRITE: CFG_TARGETS[target][2]}
    count = needed.get(opcode, 0)
    array = rng.randrange(2) if opcode in (OP_REG_READ, OP_REG_WRITE) else 0
    clear = rng.randrange(2) if opcode == OP_COUNTER_READ else 0
    imm_lo = rng.getrandbits(32) if opcode in (OP_EXACT_SEED, OP_REG_WRITE) else 0
    imm_hi = rng.getrandbits(32) if opcode in (OP_EXACT_SEED, OP_REG_WRITE, OP_EXACT_INSERT) else 0
    if opcode == OP_EXACT_INSERT:
        imm_lo = rng.getrandbits(8)
    if opcode != OP_CFG_WRITE:
        target = 0
    fault = rng.random()
    if fault < 0.04:
        stage = rng.randrange(stages, 16)
    elif fault < 0.08:
        index = rng.randrange(limits.get(opcode, 1), 0x10000)
    elif fault < 0.11:
        count = rng.randrange(32)
    elif fault < 0.15:
        array = rng.randrange(2, 16)
    elif fault < 0.18 and opcode == OP_CFG_WRITE:
        target = rng.randrange(len(CFG_TARGETS), 32)
    if opcode == OP_ARG:
        slot = rng.randrange(ARG_SLOTS + 2) if fault < 0.3 else rng.randrange(4)
        return arg_desc(slot, rng.getrandbits(96), tag=rng.randrange(256),
                        stage=stage if fault < 0.04 else 0)
    return desc(opcode, tag=rng.randrange(256), stage=stage, count=count, index=index,
                array=array, clear=clear, target=target, imm_lo=imm_lo, imm_hi=imm_hi)


@cocotb.test()
async def test_random_descriptors(dut):
    async def body(env):
        rng = env.rng
        p = env.params
        args = ArgBuffer()
        epoch = 0
        env.slot_ready_prob = 0.5
        seen = set()
        for n in range(400):
            # load the arguments the next operation wants, most of the time
            words = random_descriptor(rng, p)
            opcode = words[0] & 0xFF
            count = (words[0] >> 20) & 0x1F
            if opcode not in (OP_ARG,) and 0 < count <= ARG_SLOTS and rng.random() < 0.8:
                for slot in range(count):
                    arg = arg_desc(slot, rng.getrandbits(96))
                    rsp = await env.command(arg)
                    assert rsp["status"] == expected_status(arg, p, args)
                    args.after(arg, rsp["status"])
            slots = dict(args.slots)
            expect = expected_status(words, p, args)
            env.clear_logs()
            rsp = await env.command(words)
            seen.add(expect)
            assert rsp["opcode"] == opcode and rsp["tag"] == (words[0] >> 8) & 0xFF
            op_name = f"descriptor {n} {[hex(w) for w in words]}"
            if expect != ST_OK or opcode == OP_ARG:
                assert rsp["status"] == expect, f"{op_name}: {rsp['status']} != {expect}"
                assert rsp["data"] == 0 and rsp["moves"] == 0
                assert_quiet(env, op_name)
            elif opcode == OP_CFG_WRITE:
                assert rsp["status"] == ST_OK
                beats = env.cfg_beats
                assert [b["data"] for b in beats] == [slots[i] for i in range(count)], op_name
                assert not env.ctrl_reqs and not env.tbl_reqs and not env.commits
            elif opcode == OP_COMMIT:
                epoch += 1
                assert rsp["status"] == ST_OK and rsp["data"] == epoch, op_name
                assert not env.cfg_beats and not env.ctrl_reqs and not env.tbl_reqs
                await env.cycles(8)
            elif opcode in (OP_EXACT_INSERT, OP_EXACT_DELETE, OP_EXACT_SEED):
                assert len(env.tbl_reqs) == 1, op_name
                status, moves = env.tbl_reqs[0]["result"]
                assert rsp["status"] == status, op_name
                assert rsp["moves"] == (moves if opcode == OP_EXACT_INSERT else 0)
                if opcode != OP_EXACT_SEED:
                    assert env.tbl_reqs[0]["key"] == slots[0] | (slots[1] & MASK32) << 96
                assert not env.cfg_beats and not env.ctrl_reqs and not env.commits
            else:
                assert len(env.ctrl_reqs) == 1, op_name
                status, data = env.ctrl_reqs[0]["result"]
                assert rsp["status"] == status and rsp["data"] == data, op_name
                assert not env.cfg_beats and not env.tbl_reqs and not env.commits
            args.after(words, rsp["status"])
        for status in (ST_OK, ST_BAD_OPCODE, ST_BAD_STAGE, ST_BAD_INDEX, ST_ARG_ERROR,
                       ST_BAD_ARRAY, ST_RESERVED):
            assert status in seen, f"status {status} never produced"

    await run(dut, body, 600000)


@cocotb.test()
async def test_table_latency(dut):
    async def body(env):
        env.tbl_ready_prob = 1.0
        for latency in (1, 30, 64):
            env.tbl_latency = (latency, latency)
            key = env.rng.getrandbits(128)
            await env.args(key, 2)
            env.clear_logs()
            rsp = await env.command(desc(OP_EXACT_INSERT, stage=1, count=2, imm_lo=3))
            assert rsp["status"] == ST_OK
            last_write = env.w_handshakes[3]
            assert env.tbl_reqs[0]["cycle"] == last_write + 4
            assert env.tbl_rsp_cycles[0] == env.tbl_reqs[0]["cycle"] + latency
            assert env.rsp_arrivals[0] == env.tbl_rsp_cycles[0] + 2

    await run(dut, body, 20000)


@cocotb.test()
async def test_event_counters(dut):
    async def body(env):
        rng = env.rng
        stages = env.stages
        rx = [[0] * 8 for _ in range(4)]
        perr = [0] * 7
        tx = [[0] * 2 for _ in range(4)]
        sbe = dbe = 0
        loc = 0
        events = []
        for _ in range(600):
            evt = {}
            rx_word = tx_word = ecc_word = 0
            for port in range(4):
                if rng.random() < 0.3:
                    reason = rng.randrange(8)
                    rx[port][reason] += 1
                    rx_word |= RX_EVT.pack(valid=1, reason=reason) << (RX_EVT.width * port)
                if rng.random() < 0.3:
                    reason = rng.randrange(2)
                    tx[port][reason] += 1
                    tx_word |= TX_EVT.pack(valid=1, port=port, reason=reason) << (TX_EVT.width *
                                                                                  port)
            if rng.random() < 0.4:
                code = rng.randrange(7)
                if code:
                    perr[code] += 1
                evt["perr"] = PERR_EVT.pack(valid=1, perr=code, policy=rng.randrange(3))
            last_dbe = None
            for s in range(stages):
                if rng.random() < 0.3:
                    n_sbe = rng.choice([0, 1, 1, 2, rng.randrange(ECC_COUNT_MAX + 1)])
                    n_dbe = rng.choice([0, 0, 1, rng.randrange(ECC_COUNT_MAX + 1)])
                    unit, index = rng.randrange(6), rng.getrandbits(16)
                    sbe += n_sbe
                    dbe += n_dbe
                    if n_dbe:
                        last_dbe = (s, unit, index)
                    ecc_word |= ecc_sum(s, n_sbe, n_dbe, unit, index)
            if last_dbe:
                s, unit, index = last_dbe
                loc = 1 << 31 | s << 24 | unit << 16 | index
            evt.update(rx=rx_word, tx=tx_word, ecc=ecc_word)
            events.append(evt)
        env.drive_events(events)
        await env.cycles(620)

        for port in range(4):
            for reason in range(8):
                got = await env.read_ok(RX_DROP + 0x20 * port + 4 * reason)
                assert got == rx[port][reason], f"rx port {port} reason {reason}: {got}"
            for reason in range(2):
                got = await env.read_ok(TX_DROP + 8 * port + 4 * reason)
                assert got == tx[port][reason], f"tx lane {port} reason {reason}: {got}"
        for code in range(7):
            got = await env.read_ok(PERR + 4 * code)
            assert got == perr[code], f"perr {code}: {got}"
        assert await env.read_ok(ECC_SBE) == sbe
        assert await env.read_ok(ECC_DBE) == dbe
        assert await env.read_ok(ECC_DBE_LOC) == loc

        # a clear affects only its own counter, the location stays
        assert await env.write(RX_DROP + 0x20 * 2 + 4 * 5, 0) == OKAY
        assert await env.read_ok(RX_DROP + 0x20 * 2 + 4 * 5) == 0
        assert await env.read_ok(RX_DROP + 0x20 * 2 + 4 * 4) == rx[2][4]
        assert await env.write(ECC_DBE, 0) == OKAY
        assert await env.read_ok(ECC_DBE) == 0
        assert await env.read_ok(ECC_SBE) == sbe
        assert await env.read_ok(ECC_DBE_LOC) == loc

        # every stage at its largest counts in one cycle, the highest stage is recorded
        assert await env.write(ECC_SBE, 0) == OKAY
        word = 0
        for s in range(stages):
            word |= ecc_sum(s, ECC_COUNT_MAX, ECC_COUNT_MAX, s % 6, 0x100 + s)
        env.drive_events([{"ecc": word}])
        await env.cycles(5)
        assert await env.read_ok(ECC_SBE) == ECC_COUNT_MAX * stages
        assert await env.read_ok(ECC_DBE) == ECC_COUNT_MAX * stages
        top = stages - 1
        assert await env.read_ok(ECC_DBE_LOC) == 1 << 31 | top << 24 | (top % 6) << 16 | 0x100 + top

        # random counts from every stage in one cycle
        for trial in range(20):
            want_sbe = await env.read_ok(ECC_SBE)
            want_dbe = await env.read_ok(ECC_DBE)
            want_loc = await env.read_ok(ECC_DBE_LOC)
            word = 0
            for s in range(stages):
                n_sbe = rng.randrange(ECC_COUNT_MAX + 1)
                n_dbe = rng.choice([0, 1, rng.randrange(ECC_COUNT_MAX + 1)])
                unit, index = rng.randrange(6), rng.getrandbits(16)
                want_sbe += n_sbe
                want_dbe += n_dbe
                if n_dbe:
                    want_loc = 1 << 31 | s << 24 | unit << 16 | index
                word |= ecc_sum(s, n_sbe, n_dbe, unit, index)
            env.drive_events([{"ecc": word}])
            await env.cycles(5)
            assert await env.read_ok(ECC_SBE) == want_sbe, trial
            assert await env.read_ok(ECC_DBE) == want_dbe, trial
            assert await env.read_ok(ECC_DBE_LOC) == want_loc, trial

    await run(dut, body, 100000)


@cocotb.test()
async def test_counter_saturation(dut):
    async def body(env):
        # 2^32 events do not fit in a simulation, so the count is placed just below the limit
        stats = env.dut.u_dut.u_host.u_stats
        rx_index, sbe_index = 0, (ECC_SBE - RX_DROP) // 4
        flat = int(stats.cnt_q.value)
        flat |= (MASK32 - 1) << (32 * rx_index)
        flat |= (MASK32 - 2) << (32 * sbe_index)
        stats.cnt_q.value = flat
        # the bound reference model of the ECC counters starts from the same count
        stats.u_stats_sva.sbe_q.value = MASK32 - 2
        await env.cycles(1)
        assert await env.read_ok(RX_DROP) == MASK32 - 1
        assert await env.read_ok(ECC_SBE) == MASK32 - 2

        # two events in every stage reach the limit whatever the stage count
        word = 0
        for s in range(env.stages):
            word |= ecc_sum(s, sbe=2)
        rx = RX_EVT.pack(valid=1, reason=0)
        env.drive_events([{"rx": rx, "ecc": word}, {"rx": rx}, {"rx": rx}])
        await env.cycles(6)
        assert await env.read_ok(RX_DROP) == MASK32
        assert await env.read_ok(ECC_SBE) == MASK32
        env.drive_events([{"rx": rx, "ecc": word}])
        await env.cycles(6)
        assert await env.read_ok(RX_DROP) == MASK32
        assert await env.read_ok(ECC_SBE) == MASK32
        assert await env.write(RX_DROP, 0) == OKAY
        assert await env.read_ok(RX_DROP) == 0

    await run(dut, body, 20000)


@cocotb.test()
async def test_interrupt(dut):
    async def body(env):
        d = env.dut
        dbe = ecc_sum(1, dbe=1, unit=2, index=9)
        sbe = ecc_sum(0, sbe=1)

        env.drive_events([{"ecc": sbe}])
        await env.cycles(10)
        assert await env.read_ok(IRQ_STATUS) == 0

        # status is set while disabled, the line stays low
        env.drive_events([{"ecc": dbe}])
        await env.cycles(10)
        assert await env.read_ok(IRQ_STATUS) == 0x1
        assert int(d.irq.value) == 0
        assert await env.write(IRQ_ENABLE, 0x1) == OKAY
        await env.cycles(2)
        assert int(d.irq.value) == 1

        # clearing drops the line, a new event raises it again
        assert await env.write(IRQ_STATUS, 0x1) == OKAY
        await env.cycles(2)
        assert int(d.irq.value) == 0
        assert await env.read_ok(IRQ_STATUS) == 0
        env.drive_events([{"ecc": dbe}])
        for _ in range(6):
            await RisingEdge(d.clk)
        assert int(d.irq.value) == 1

        # disabling drops the line but keeps the status
        assert await env.write(IRQ_ENABLE, 0x2) == OKAY
        await env.cycles(2)
        assert int(d.irq.value) == 0
        assert await env.read_ok(IRQ_STATUS) == 0x1

        # the overflow bit
        env.ctrl_hold = True
        for tag in range(18):
            await env.send(desc(OP_REG_READ, tag=tag, index=tag))
        await env.cycles(2)
        assert int(d.irq.value) == 1
        assert await env.read_ok(IRQ_STATUS) == 0x3
        assert await env.write(IRQ_STATUS, 0x2) == OKAY
        await env.cycles(2)
        assert int(d.irq.value) == 0
        env.ctrl_hold = False
        for tag in range(17):
            assert (await env.response())["tag"] == tag

    await run(dut, body, 100000)


@cocotb.test()
async def test_scrub_interval(dut):
    async def body(env):
        await env.cycles(200)
        assert not env.scrubs

        interval = 7
        assert await env.write(SCRUB_INTERVAL, interval) == OKAY
        await env.cycles(300)
        assert await env.write(SCRUB_INTERVAL, 0) == OKAY
        await env.cycles(5)
        count = len(env.scrubs)
        assert count >= 300 // interval - 2
        for i, req in enumerate(env.scrubs):
            assert req["index"] == i and req["op"] == CTRL_SCRUB and req["stage"] == 0
            assert req["operand"] == 0 and req["array"] == 0 and req["clear"] == 0
            if i:
                assert req["cycle"] - env.scrubs[i - 1]["cycle"] == interval
        assert await env.read_ok(SCRUB_INDEX) == count
        await env.cycles(100)
        assert len(env.scrubs) == count

        # one scrub per cycle at interval 1, and a command 5 cycles from the scrubs around it
        env.scrubs.clear()
        assert await env.write(SCRUB_INTERVAL, 1) == OKAY
        for i in range(5):
            rsp = await env.command(desc(OP_REG_READ, tag=i, stage=2, index=i))
            assert rsp["status"] == ST_OK
        assert len(env.ctrl_reqs) == 5
        scrub_cycles = [s["cycle"] for s in env.scrubs]
        for req in env.ctrl_reqs:
            near = [c for c in scrub_cycles if abs(c - req["cycle"]) < SLOT_SPACING]
            assert not near, (req["cycle"], near)
            assert req["cycle"] - SLOT_SPACING in scrub_cycles
            assert req["cycle"] + SLOT_SPACING in scrub_cycles
        command_cycles = [r["cycle"] for r in env.ctrl_reqs]
        for a, b in zip(scrub_cycles, scrub_cycles[1:]):
            between = any(a < c < b for c in command_cycles)
            assert b - a == (2 * SLOT_SPACING if between else 1), (a, b)

        # a scrub that meets a command slot is delayed, never dropped
        interval = 3 * SLOT_SPACING
        assert await env.write(SCRUB_INTERVAL, interval) == OKAY
        await env.cycles(3)
        env.scrubs.clear()
        for i in range(30):
            rsp = await env.command(desc(OP_REG_READ, tag=i, stage=1, index=i))
            assert rsp["status"] == ST_OK
        seen = list(env.scrubs)
        assert await env.write(SCRUB_INTERVAL, 1) == OKAY
        assert [s["index"] for s in seen] == list(range(seen[0]["index"],
                                                        seen[0]["index"] + len(seen)))
        gaps = [b["cycle"] - a["cycle"] for a, b in zip(seen, seen[1:])]
        assert min(gaps) >= interval - SLOT_SPACING, sorted(set(gaps))
        assert max(gaps) <= interval + SLOT_SPACING, sorted(set(gaps))
        assert max(gaps) > interval

        # the index wraps after the largest array depth, one scrub per cycle at interval 1
        await env.cycles(SCRUB_WRAP + 200)
        assert await env.write(SCRUB_INTERVAL, 0) == OKAY
        indices = [s["index"] for s in env.scrubs]
        first = indices[0]
        for i, value in enumerate(indices):
            assert value == (first + i) % SCRUB_WRAP
        assert len(indices) > SCRUB_WRAP
        steady = env.scrubs[len(seen) + 1:]
        gaps = {b["cycle"] - a["cycle"] for a, b in zip(steady, steady[1:])}
        assert gaps == {1}, sorted(gaps)

    await run(dut, body, 150000)


@cocotb.test()
async def test_slot_spacing(dut):
    async def body(env):
        def accepted():
            return sorted((r["cycle"], r["scrub"]) for r in env.ctrl_reqs + env.scrubs)

        # at an interval of 1 a scrub follows a scrub in the next cycle, every other request
        # comes 5 cycles later
        def expected(got):
            cycle, last = got[0]
            want = [(cycle, last)]
            for _, scrub in got[1:]:
                cycle += 1 if last and scrub else SLOT_SPACING
                want.append((cycle, scrub))
                last = scrub
            return want

        def kinds(got):
            return [scrub for _, scrub in got]

        async def stop_scrubs():
            assert await env.write(SCRUB_INTERVAL, 0) == OKAY
            await env.cycles(2 * SLOT_SPACING)

        def checked():
            assert not env.spacing_errors, env.spacing_errors[:10]

        # a command waits behind a held scrub, then goes ahead of the scrubs behind it
        async def command_behind_scrub():
            env.ctrl_hold = True
            assert await env.write(SCRUB_INTERVAL, 1) == OKAY
            await env.send(desc(OP_REG_READ, tag=1, stage=1, index=3))
            await env.cycles(10)
            env.clear_logs()
            env.ctrl_hold = False
            assert (await env.response())["tag"] == 1
            await env.cycles(4 * SLOT_SPACING)
            got = accepted()
            assert len(got) >= 10 and kinds(got) == [1, 0] + [1] * (len(got) - 2), got
            assert got == expected(got), got
            await stop_scrubs()
            checked()

        # a scrub waits behind a held command, then the scrubs run back to back
        async def scrub_behind_command():
            env.ctrl_hold = True
            await env.send(desc(OP_REG_READ, tag=2, stage=2, index=4))
            await env.cycles(10)
            assert await env.write(SCRUB_INTERVAL, 1) == OKAY
            await env.cycles(10)
            env.clear_logs()
            env.ctrl_hold = False
            assert (await env.response())["tag"] == 2
            await env.cycles(4 * SLOT_SPACING)
            got = accepted()
            assert len(got) >= 10 and kinds(got) == [0] + [1] * (len(got) - 1), got
            assert got == expected(got), got
            await stop_scrubs()
            checked()

        # commands issued while scrubs wait each break the chain for 10 cycles
        async def commands_between_scrubs():
            assert await env.write(SCRUB_INTERVAL, 1) == OKAY
            await env.cycles(2 * SLOT_SPACING)
            env.clear_logs()
            for tag in range(3, 8):
                rsp = await env.command(desc(OP_REG_READ, tag=tag, stage=0, index=tag))
                assert rsp["tag"] == tag
            got = accepted()
            assert kinds(got).count(0) == 5 and got == expected(got), got
            indices = [s["index"] for s in env.scrubs]
            assert indices == list(range(indices[0], indices[0] + len(indices)))
            await stop_scrubs()
            checked()

        # scrubs back to back at interval 1 until one command breaks the chain
        async def scrub_chain():
            assert await env.write(SCRUB_INTERVAL, 1) == OKAY
            await env.cycles(2 * SLOT_SPACING)
            env.clear_logs()
            await env.cycles(30)
            chain = [s["cycle"] for s in env.scrubs]
            assert len(chain) >= 29 and chain == list(range(chain[0], chain[0] + len(chain)))
            assert all(p["after"] == 1 for p in env.presented), env.presented
            rsp = await env.command(desc(OP_REG_READ, tag=8, stage=1, index=8))
            assert rsp["tag"] == 8
            await env.cycles(20)
            got = accepted()
            [command] = [cycle for cycle, scrub in got if not scrub]
            before = [cycle for cycle, scrub in got if scrub and cycle < command]
            after = [cycle for cycle, scrub in got if scrub and cycle > command]
            assert before[-1] == command - SLOT_SPACING, got
            assert after[0] == command + SLOT_SPACING, got
            assert before == list(range(before[0], command - SLOT_SPACING + 1)), got
            assert after == list(range(after[0], after[0] + len(after))) and len(after) >= 20, got
            await stop_scrubs()
            checked()

        # commands back to back, each slot answered in the cycle after it
        async def commands_back_to_back():
            env.slot_latency = (1, 1)
            env.ctrl_hold = True
            for tag in range(9, 15):
                await env.send(desc(OP_REG_READ, tag=tag, stage=3, index=tag))
            env.clear_logs()
            env.ctrl_hold = False
            for tag in range(9, 15):
                assert (await env.response())["tag"] == tag
            cycles = [r["cycle"] for r in env.ctrl_reqs]
            assert len(cycles) == 6 and not env.scrubs
            gaps = [b - a for a, b in zip(cycles, cycles[1:])]
            assert min(gaps) >= SLOT_SPACING, gaps
            checked()

            # the same with a scrub due in every cycle, which never follows a command at once
            env.ctrl_hold = True
            for tag in range(15, 19):
                await env.send(desc(OP_REG_READ, tag=tag, stage=3, index=tag))
            assert await env.write(SCRUB_INTERVAL, 1) == OKAY
            await env.cycles(10)
            env.clear_logs()
            env.ctrl_hold = False
            for tag in range(15, 19):
                assert (await env.response())["tag"] == tag
            got = accepted()
            assert kinds(got).count(0) == 4 and kinds(got)[-1] == 1, got
            assert got == expected(got), got
            await stop_scrubs()
            checked()

        # random readiness and slot latency with a short interval, checked by the monitor, and
        # scrubs closer than the slot spacing only at the interval
        async def random_ready():
            env.slot_latency = (1, 8)
            env.slot_ready_prob = 0.5
            env.clear_logs()
            assert await env.write(SCRUB_INTERVAL, 3) == OKAY
            for tag in range(40):
                op = env.rng.choice([OP_REG_READ, OP_REG_WRITE])
                rsp = await env.command(desc(op, tag=tag, stage=tag % env.stages, index=tag))
                assert rsp["status"] == ST_OK and rsp["tag"] == tag
            await stop_scrubs()
            assert len(env.ctrl_reqs) == 40 and len(env.scrubs) > 40
            assert len(env.presented) == len(env.ctrl_reqs) + len(env.scrubs)
            close = [p for p in env.presented if p["after"] and p["after"] < SLOT_SPACING]
            assert close and all(p["scrub"] and p["after"] >= 3 for p in close), close
            checked()

        for case in (command_behind_scrub, scrub_behind_command, commands_between_scrubs,
                     scrub_chain, commands_back_to_back, random_ready):
            await case()

    await run(dut, body, 100000)


@cocotb.test()
async def test_scrub_rate(dut):
    async def body(env):
        window = 640
        for interval in range(1, 9):
            assert await env.write(SCRUB_INTERVAL, 0) == OKAY
            await env.cycles(5)
            first_index = await env.read_ok(SCRUB_INDEX)
            env.clear_logs()
            assert await env.write(SCRUB_INTERVAL, interval) == OKAY
            start = env.w_handshakes[-1]
            while env.cycle < start + window:
                await RisingEdge(env.dut.clk)
            index = await env.read_ok(SCRUB_INDEX)
            cycles = [s["cycle"] for s in env.scrubs]
            counted = len([c for c in cycles if c <= start + window])
            least = (window - interval - SLOT_SPACING) // interval
            assert least <= counted <= window // interval, (interval, counted)
            assert counted <= (index - first_index) % SCRUB_WRAP <= len(cycles) + 1, \
                (interval, index - first_index, counted)

            # evenly spaced from the first one
            assert cycles[0] - start <= interval + SLOT_SPACING, (interval, cycles[0] - start)
            gaps = {b - a for a, b in zip(cycles, cycles[1:])}
            assert gaps == {interval}, (interval, sorted(gaps))
        assert await env.write(SCRUB_INTERVAL, 0) == OKAY
        await env.cycles(2 * SLOT_SPACING)

    await run(dut, body, 20000)


@cocotb.test()
async def test_command_among_scrubs(dut):
    async def body(env):
        def scrub_cycles(first, last):
            return [s["cycle"] for s in env.scrubs if first < s["cycle"] < last]

        def gaps(cycles):
            return {b - a for a, b in zip(cycles, cycles[1:])}

        # one command among scrubs below the slot spacing
        for interval in (2, 3):
            assert await env.write(SCRUB_INTERVAL, interval) == OKAY
            await env.cycles(4 * SLOT_SPACING)
            env.clear_logs()
            rsp = await env.command(desc(OP_REG_READ, tag=interval, stage=1, index=interval))
            assert rsp["status"] == ST_OK and rsp["tag"] == interval
            await env.cycles(20 * interval)
            assert await env.write(SCRUB_INTERVAL, 0) == OKAY
            await env.cycles(2 * SLOT_SPACING)

            [command] = [r["cycle"] for r in env.ctrl_reqs]
            before = scrub_cycles(0, command)
            after = scrub_cycles(command, env.cycle)
            assert len(before) >= 4 and len(after) >= 20, (before, command, after)
            assert command - before[-1] == SLOT_SPACING, (before[-3:], command)
            assert after[0] - command == SLOT_SPACING, (command, after[:3])
            assert gaps(before) == {interval}, (interval, before)
            assert gaps(after) == {interval}, (interval, after)
            indices = [s["index"] for s in env.scrubs]
            assert indices == list(range(indices[0], indices[0] + len(indices))), indices

        # at intervals of 5 or more any two slots are 5 cycles apart
        for interval in (5, 6):
            assert await env.write(SCRUB_INTERVAL, interval) == OKAY
            await env.cycles(4 * SLOT_SPACING)
            env.clear_logs()
            for tag in range(16):
                rsp = await env.command(desc(OP_REG_READ, tag=tag, stage=2, index=tag))
                assert rsp["status"] == ST_OK and rsp["tag"] == tag
            assert await env.write(SCRUB_INTERVAL, 0) == OKAY
            await env.cycles(2 * SLOT_SPACING)
            slots = sorted(r["cycle"] for r in env.ctrl_reqs + env.scrubs)
            assert len(env.ctrl_reqs) == 16 and len(env.scrubs) > 16
            assert min(gaps(slots)) >= SLOT_SPACING, (interval, slots)

    await run(dut, body, 40000)


@cocotb.test()
async def test_reset_mid_command(dut):
    async def body(env):
        d = env.dut
        # state to lose: an executing slot, queued descriptors, responses, a draining commit
        env.admit_queue += [("admit", 0)] * 2
        await env.cycles(5)
        rsp = await env.commit()
        assert rsp["status"] == ST_OK and rsp["data"] == 1
        await env.command(arg_desc(0, 5))
        assert await env.write(IRQ_ENABLE, 3) == OKAY
        env.ctrl_hold = True
        for tag in range(19):
            await env.send(desc(OP_REG_READ, tag=tag, index=tag))
        assert await env.read_ok(STATUS) & 0x6 == 0x6
        await env.cycles(2)
        assert int(d.irq.value) == 1

        await env.reset(sweep=40)
        env.ctrl_hold = False
        env.clear_logs()

        expect = {STATUS: 1, EPOCH: 0, CMD_LEVEL: 0, RSP_STATUS: 0, IRQ_STATUS: 0, IRQ_ENABLE: 0,
                  INFLIGHT: 0}
        for addr, value in expect.items():
            assert await env.read_ok(addr) == value, f"0x{addr:04x} after reset"
        assert int(d.irq.value) == 0
        await env.cycles(50)
        assert_quiet(env, "after reset")

        # the argument buffer is empty, the epoch starts again
        rsp = await env.command(desc(OP_CFG_WRITE, stage=0, target=7, count=1))
        assert rsp["status"] == ST_ARG_ERROR
        rsp = await env.commit()
        assert rsp["status"] == ST_OK and rsp["data"] == 1

        # reset in the middle of a configuration stream
        await env.args(env.rng.getrandbits(96 * 24), 24)
        env.clear_logs()
        words = desc(OP_CFG_WRITE, stage=1, target=8, index=3, count=24)
        for w in words:
            await env.write(CMD_DATA, w)
        while len(env.cfg_beats) < 3:
            await RisingEdge(d.clk)
        await env.reset(sweep=10)
        sent = len(env.cfg_beats)
        assert sent < 24
        await env.cycles(60)
        assert len(env.cfg_beats) == sent
        assert await env.read_ok(RSP_STATUS) == 0
        assert await env.read_ok(CMD_LEVEL) == 0

        # loaded arguments do not survive a reset
        assert (await env.command(arg_desc(0, 0x99)))["status"] == ST_OK
        await env.reset(sweep=10)
        rsp = await env.command(desc(OP_CFG_WRITE, stage=0, target=7, count=1))
        assert rsp["status"] == ST_ARG_ERROR

    await run(dut, body, 100000)
