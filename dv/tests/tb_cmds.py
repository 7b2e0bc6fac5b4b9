import random
from collections import Counter

import cocotb
import env  # noqa: F401, before the model imports
from cocotb.triggers import FallingEdge, ReadOnly
from lgsmodel import encoder as enc
from lgsmodel import phv as P
from lgsmodel import stage as S
from lgsmodel.encoder import Descriptor

import setups
from env import mac, regs
from env.top import Env
from env.traffic import FrameMaker

WATCHDOG = 400000
KEY = bytes(range(0x10, 0x20))


async def expect_status(lgs, descriptors, status, what):
    """Run descriptors; the last must answer `status` and the ones before StOk."""
    responses = await lgs.run(descriptors)
    for rsp in responses[:-1]:
        assert rsp.status == enc.ST_OK, f"{what}: argument load answered {rsp.name}"
    last = responses[-1]
    assert last.status == status, f"{what}: answered {last.name}, expected {enc.STATUS_NAMES[status]}"
    assert last.data == 0 and last.moves == 0, f"{what}: failed operation returned data or moves"
    return last


async def registers_untouched(lgs, stages, indices):
    for stage in stages:
        for array in (0, 1):
            for index in indices:
                value = await lgs.reg_read(stage, array, index)
                assert value == 0, f"stage {stage} array {array} index {index} changed to {value:#x}"


@cocotb.test()
async def error_status_changes_nothing(dut):
    """Every check failure gives its status, in the documented order, and changes nothing."""
    e = Env(dut, WATCHDOG)
    await e.start()
    lgs, p = e.lgs, e.params
    stages, depth = p["NUM_STAGES"], p["SALU_DEPTH"]
    value = 0x1122334455667788

    for opcode in (0x00, 0x0D, 0x7F, 0xFF):
        await expect_status(lgs, [Descriptor(opcode)], enc.ST_BAD_OPCODE, f"opcode {opcode:#x}")
    await expect_status(lgs, [Descriptor(0x00, reserved0=1, stage=15)], enc.ST_BAD_OPCODE,
                        "bad opcode before reserved")

    # reserved fields
    reserved = [
        Descriptor(enc.OP_REG_WRITE, stage=0, index=3, reserved0=0x40, imm_lo=1),
        Descriptor(enc.OP_REG_WRITE, stage=0, index=3, reserved1=1 << 21, imm_lo=1),
        Descriptor(enc.OP_REG_WRITE, stage=0, index=3, clear=1, imm_lo=1),
        Descriptor(enc.OP_REG_WRITE, stage=0, index=3, target=1, imm_lo=1),
        Descriptor(enc.OP_REG_READ, stage=0, index=3, imm_lo=1),
        Descriptor(enc.OP_COMMIT, stage=1),
        Descriptor(enc.OP_COMMIT, index=1),
        Descriptor(enc.OP_EXACT_INSERT, stage=0, count=0, imm_lo=0x100),
        Descriptor(enc.OP_REG_WRITE, stage=stages % 16, index=depth, reserved0=1, imm_lo=1),
    ]
    for d in reserved:
        await expect_status(lgs, [d], enc.ST_RESERVED, f"reserved field in {d}")
    epoch = await lgs.read(regs.EPOCH)
    assert epoch == 0, f"EPOCH {epoch} after rejected commits"

    # stage, array and index checks, in order
    if stages < 16:
        await expect_status(lgs, enc.reg_write(stages, 0, 3, value), enc.ST_BAD_STAGE, "stage")
        await expect_status(lgs, [Descriptor(enc.OP_REG_WRITE, stage=15, array=2, index=depth,
                                             imm_lo=1)], enc.ST_BAD_STAGE, "stage before array")
        await expect_status(lgs, enc.exact_insert(stages, KEY, 1, 2), enc.ST_BAD_STAGE,
                            "insert into a missing stage")
        await expect_status(lgs, enc.cfg_write(enc.CFG_ACTION_WORD, 0, 0, stages), enc.ST_BAD_STAGE,
                            "action word of a missing stage")
    await expect_status(lgs, enc.reg_write(0, 2, 3, value), enc.ST_BAD_ARRAY, "array 2")
    await expect_status(lgs, enc.reg_read(0, 15, 3), enc.ST_BAD_ARRAY, "array 15")
    await expect_status(lgs, [Descriptor(enc.OP_REG_WRITE, stage=0, array=3, index=depth,
                                         imm_lo=1)], enc.ST_BAD_ARRAY, "array before index")
    await expect_status(lgs, [Descriptor(enc.OP_CFG_WRITE, count=1, target=10)], enc.ST_BAD_ARRAY,
                        "configuration target 10")
    await expect_status(lgs, enc.reg_write(0, 0, depth, value), enc.ST_BAD_INDEX, "register index")
    await expect_status(lgs, enc.reg_write(0, 1, 0xFFFF, value), enc.ST_BAD_INDEX, "register index")
    await expect_status(lgs, enc.counter_read(0, 1024, clear=True), enc.ST_BAD_INDEX, "counter index")
    await expect_status(lgs, enc.meter_cfg(0, 512, 1, 2, 3, 4), enc.ST_BAD_INDEX, "meter index")
    await expect_status(lgs, enc.meter_read(0, 512), enc.ST_BAD_INDEX, "meter read index")
    await expect_status(lgs, enc.tcam_write(0, p["TCAM_ENTRIES"], 1, 1, 1), enc.ST_BAD_INDEX,
                        "TCAM index")
    await expect_status(lgs, enc.cfg_write(enc.CFG_ACTION_WORD, 256, 0, 0), enc.ST_BAD_INDEX,
                        "action word index")
    await expect_status(lgs, enc.cfg_write(enc.CFG_PARSE_ENTRY, 128, 0), enc.ST_BAD_INDEX,
                        "parse entry index")
    await expect_status(lgs, enc.cfg_write(enc.CFG_DEPARSE_HDR_ID, 16, 0), enc.ST_BAD_INDEX,
                        "header id index")
    await expect_status(lgs, enc.args(1, 2)[:1] + [Descriptor(enc.OP_TCAM_WRITE, stage=0, count=2,
                                                              index=p["TCAM_ENTRIES"])],
                        enc.ST_BAD_INDEX, "index before argument error")

    # argument count and slot set
    await expect_status(lgs, enc.args(0, 1) + [Descriptor(enc.OP_EXACT_DELETE, stage=0, count=2)],
                        enc.ST_ARG_ERROR, "insert with one slot loaded")
    await expect_status(lgs, enc.args(0, 3) + [Descriptor(enc.OP_EXACT_DELETE, stage=0, count=2)],
                        enc.ST_ARG_ERROR, "delete with an extra slot loaded")
    await expect_status(lgs, enc.args(0, 2) + [Descriptor(enc.OP_EXACT_DELETE, stage=0, count=1)],
                        enc.ST_ARG_ERROR, "count below the opcode's")
    await expect_status(lgs, [Descriptor(enc.OP_REG_READ, stage=0, count=1, index=3)],
                        enc.ST_ARG_ERROR, "count on an operation without arguments")
    await expect_status(lgs, enc.args(0, 2) + enc.cfg_write(enc.CFG_PARSE_ENTRY, 0, 0)[-1:],
                        enc.ST_ARG_ERROR, "parse entry with two of three chunks")

    # nothing above reached a register, counter or table
    await registers_untouched(lgs, range(stages), (0, 3, depth - 1))
    for stage in range(stages):
        assert await lgs.counter_read(stage, 0) == (0, 0), "counter 0 changed"
        assert await lgs.exact_delete(stage, KEY) == enc.ST_MISSING, "key installed by a failed insert"
    await e.finish()


@cocotb.test()
async def argument_poisoning(dut):
    """A rejected argument makes the next insert fail and change nothing; the buffer clears."""
    e = Env(dut, WATCHDOG)
    await e.start()
    lgs = e.lgs
    key = int.from_bytes(KEY, "little")
    args = enc.args(key, 2)

    bad_slot = enc.arg(24, key >> 96)
    await expect_status(lgs, [args[0], bad_slot], enc.ST_BAD_INDEX, "argument slot 24")
    insert = enc.exact_insert(0, key, 5, 0xAB)[-1]
    await expect_status(lgs, [args[1], insert], enc.ST_ARG_ERROR, "insert after a bad slot")

    reserved_arg = enc.arg(1, key >> 96)
    reserved_arg.stage = 1
    await expect_status(lgs, [args[0], reserved_arg], enc.ST_RESERVED, "argument with a stage")
    await expect_status(lgs, [args[1], enc.exact_insert(0, key, 5, 0xAB)[-1]], enc.ST_ARG_ERROR,
                        "insert after a reserved argument")

    # stale slots: a completed operation clears the buffer
    await expect_status(lgs, enc.exact_delete(0, key), enc.ST_MISSING, "delete of an absent key")
    await expect_status(lgs, [enc.exact_insert(0, key, 5, 0xAB)[-1]], enc.ST_ARG_ERROR,
                        "insert without arguments after a delete")
    await expect_status(lgs, [args[0], enc.exact_insert(0, key, 5, 0xAB)[-1]], enc.ST_ARG_ERROR,
                        "insert reusing a stale slot 1")

    # the key was never installed; now it goes in and out normally
    await expect_status(lgs, enc.exact_delete(0, key), enc.ST_MISSING, "delete after poisoned inserts")
    status, moves = await lgs.exact_insert(0, key, 5, 0xAB)
    assert (status, moves) == (enc.ST_OK, 0), f"insert into an empty table: {status} {moves}"
    assert (await lgs.exact_insert(0, key, 5, 0xAB))[0] == enc.ST_DUP, "second insert not DUP"
    assert await lgs.exact_delete(0, key) == enc.ST_OK, "delete of an installed key"
    await e.finish()


@cocotb.test()
async def command_fifo_overflow(dut):
    """The fourth word into a full FIFO gets SLVERR and the sticky flag; later descriptors work."""
    e = Env(dut, WATCHDOG)
    await e.start()
    lgs = e.lgs
    await lgs.write(regs.IRQ_ENABLE, regs.IRQ_CMD_OVF)

    pushed = []
    resp = regs.RESP_OKAY
    while resp == regs.RESP_OKAY and len(pushed) < 40:
        d = enc.arg(len(pushed) % 24, len(pushed))
        d.tag = len(pushed) + 1
        resp = await lgs.push(d)
        pushed.append(d)
    assert resp == regs.RESP_SLVERR, "no SLVERR with both FIFOs full"
    assert len(pushed) == 33, f"SLVERR on descriptor {len(pushed)}, expected 33 (16 responses, 16 waiting)"
    status = await lgs.read(regs.STATUS)
    assert status & regs.STATUS_CMD_OVF, f"STATUS.CMD_OVF not set: {status:#x}"
    assert await lgs.read(regs.IRQ_STATUS) & regs.IRQ_CMD_OVF, "IRQ_STATUS.CMD_OVF not set"
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 1, "irq not raised"
    level = await lgs.read(regs.CMD_LEVEL)
    assert level & 0x1F == 16 and (level >> 16) & 0x1F == 16 and (level >> 8) & 3 == 0, \
        f"CMD_LEVEL {level:#x}"

    # every accepted descriptor is answered once, in order; the discarded one never
    for d in pushed[:-1]:
        rsp = await lgs.pop()
        assert (rsp.status, rsp.opcode, rsp.tag) == (enc.ST_OK, enc.OP_ARG, d.tag), \
            f"response {rsp} for tag {d.tag}"
    assert not await lgs.read(regs.RSP_STATUS) & (1 << 31), "response for the discarded descriptor"

    # sticky until cleared; the block keeps working
    assert await lgs.read(regs.STATUS) & regs.STATUS_CMD_OVF, "CMD_OVF not sticky"
    # the accepted arguments filled every slot, so the next operation fails and clears them
    e.model.execute(pushed[:-1])
    await expect_status(lgs, enc.reg_read(0, 0, 1), enc.ST_ARG_ERROR, "operation after 32 arguments")
    assert await lgs.reg_read(0, 0, 1) == 0
    await lgs.write(regs.STATUS, regs.STATUS_CMD_OVF)
    await lgs.write(regs.IRQ_STATUS, regs.IRQ_CMD_OVF)
    assert not await lgs.read(regs.STATUS) & regs.STATUS_CMD_OVF, "CMD_OVF not cleared"
    assert await lgs.read(regs.IRQ_STATUS) == 0, "IRQ_STATUS not cleared"
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 0, "irq still high"
    await e.finish()


@cocotb.test()
async def commit_epochs(dut):
    """Idle commits return consecutive epochs; EPOCH follows."""
    e = Env(dut, WATCHDOG)
    await e.start()
    for expected in range(1, 6):
        epoch = await e.lgs.commit()
        assert epoch == expected, f"commit returned {epoch}, expected {expected}"
        assert await e.lgs.read(regs.EPOCH) == expected
        await e.lgs.wait_commit_done()
    await e.finish()


@cocotb.test()
async def commit_during_commit(dut):
    """A commit pushed right behind another under traffic: StBusy while the first drains."""
    e = Env(dut, WATCHDOG)
    await e.start()
    rng = mac.rng_for(7)
    frame = bytes(rng.randbytes(64))
    for _ in range(400):
        e.sources[0].send(mac.good(frame), gap=2)
    await e.harness.cycles(300)

    # both descriptors sit in the FIFO, so the second starts as soon as the first answers
    first, second = await e.lgs.run(enc.commit() + enc.commit())
    assert first.status == enc.ST_OK and first.data == 1, f"first commit {first}"
    epoch = await e.lgs.read(regs.EPOCH)
    if second.status == enc.ST_BUSY:
        assert second.data == 0 and epoch == 1, f"rejected commit changed EPOCH to {epoch}"
        await e.lgs.wait_commit_done()
        assert await e.lgs.commit() == 2, "commit after the drain"
    else:
        dut._log.warning("the first commit had drained before the second started")
        assert second.status == enc.ST_OK and second.data == 2 and epoch == 2, f"second commit {second}"
    await e.lgs.wait_commit_done()
    await e.finish()
    assert second.status == enc.ST_BUSY, "no commit was ever seen in progress at the ports"


class ChannelActivity:
    """Cycles in which the AXI4-Lite write and read address channels carry a valid request."""

    def __init__(self, dut):
        self.dut = dut
        self.running = True
        self.both = 0
        self.cycles = 0
        self.longest = {"aw": 0, "ar": 0}
        self.handshakes = {"aw": 0, "ar": 0}
        cocotb.start_soon(self._run())

    async def _run(self):
        run = {"aw": 0, "ar": 0}
        while self.running:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            self.cycles += 1
            valid = {name: int(getattr(self.dut, f"s_axil_{name}valid").value) for name in run}
            for name in run:
                run[name] = run[name] + 1 if valid[name] else 0
                self.longest[name] = max(self.longest[name], run[name])
                self.handshakes[name] += valid[name] and int(getattr(self.dut, f"s_axil_{name}ready").value)
            self.both += valid["aw"] and valid["ar"]


@cocotb.test()
async def firmware_traffic_at_full_rate(dut):
    """Descriptor words and response reads back to back on both channels, under traffic on every
    port: exact inserts and deletes, register and counter reads, shadow writes and a commit."""
    e = Env(dut, WATCHDOG)
    await e.start()
    lgs, calls = e.lgs, e.lgs.calls
    rng = random.Random(61)
    await setups.load(lgs, setups.parse_graph)
    await setups.load(lgs, setups.lookup_program, 1)
    await setups.load(lgs, setups.register_program, 1)
    maker = FrameMaker(61)
    frames = [maker.sized(64 + 8 * i) for i in range(12)]
    for number, frame in enumerate(frames[:8]):
        key = setups.exact_key(setups.flow_of(frame))
        assert (await lgs.exact_insert(0, key, setups.ACT_EGRESS, number % 4))[0] == enc.ST_OK
    assert await lgs.commit() == 1
    await lgs.wait_commit_done()
    await lgs.write(regs.SCRUB_INTERVAL, 5)

    # traffic on every port for the whole stream
    running = True

    async def traffic():
        while running:
            await FallingEdge(dut.clk)
            for source in e.sources:
                if len(source.queue) < 2:
                    source.send(mac.good(rng.choice(frames)), gap=rng.randrange(2, 8))

    cocotb.start_soon(traffic())
    await e.harness.cycles(200)

    # new-epoch hits also set the queue
    egress_queue = S.action_word([
        S.op(S.ALU_SET, P.B(P.B_EGRESS_PORT), src_kind=S.SRC_ACTION_DATA),
        S.op(S.ALU_SET, P.B(P.B_EGRESS_QUEUE), width=4, src=5)])
    keys = [rng.getrandbits(128) for _ in range(24)]
    descriptors = []
    for number, key in enumerate(keys[:12]):
        descriptors += calls.exact_insert(0, key, setups.ACT_EGRESS, number % 4)
        descriptors += calls.reg_read(1, number % 2, setups.REGISTER_INDEX)
    descriptors += calls.counter_read(1, setups.REGISTER_INDEX)
    descriptors += calls.action_word(0, setups.ACT_EGRESS, egress_queue)
    descriptors += calls.commit()
    for number, key in enumerate(keys[12:]):
        descriptors += calls.exact_insert(0, key, setups.ACT_EGRESS, number % 4)
        descriptors += calls.exact_delete(0, keys[number])
        descriptors += calls.reg_read(1, 0, setups.REGISTER_INDEX)
    descriptors += calls.counter_read(1, setups.REGISTER_INDEX, clear=True)
    activity = ChannelActivity(dut)
    responses = await lgs.stream(descriptors)
    activity.running = False
    running = False

    answers = Counter((rsp.opcode, rsp.name) for rsp in responses)
    moves = sum(rsp.moves for rsp in responses if rsp.opcode == enc.OP_EXACT_INSERT)
    dut._log.info("%d descriptors in %d cycles, answers by opcode %s, %d cuckoo moves",
                  len(responses), activity.cycles, dict(answers), moves)
    dut._log.info("longest runs of valid requests %s cycles, both channels valid in %d cycles, "
                  "handshakes %s", activity.longest, activity.both, activity.handshakes)
    commit = [rsp for rsp in responses if rsp.opcode == enc.OP_COMMIT]
    assert len(commit) == 1 and commit[0].data == 2, f"commit in the stream answered {commit}"
    assert activity.longest["aw"] >= 8, "no two descriptors written back to back"
    assert activity.longest["ar"] >= 5, "no response read with its five reads back to back"
    assert activity.both > 0, "descriptor writes and response reads never overlapped"
    await lgs.write(regs.SCRUB_INTERVAL, 0)
    await e.finish()
