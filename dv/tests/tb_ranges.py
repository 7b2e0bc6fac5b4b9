import random

import cocotb
import env  # noqa: F401, before the model imports
from lgsmodel import encoder as enc

import setups
from env import mac, regs
from env.top import Env
from env.traffic import KINDS, FrameMaker

WATCHDOG = 3000000


@cocotb.test()
async def range_ends(dut):
    """End-to-end traffic through every stage with the tables used at the ends of their ranges."""
    e = Env(dut, WATCHDOG, seed=51)
    sweep = await e.start()
    params = e.params
    stages = params["NUM_STAGES"]
    last_stage = stages - 1
    dut._log.info("build %s, table sweep %d cycles", params, sweep)
    assert await e.lgs.read(regs.BUILD) == regs.build_value(params), "BUILD does not match the build"

    await setups.load(e.lgs, setups.parse_graph)
    await setups.load(e.lgs, setups.lookup_program, stages)
    await setups.load(e.lgs, setups.busy_program, stages)
    last_register = params["SALU_DEPTH"] - 1
    await setups.load(e.lgs, setups.register_program, stage=last_stage, index=last_register)
    assert await e.lgs.commit() == 1
    await e.lgs.wait_commit_done()

    # the last index of every table, and the first index past it
    lgs = e.lgs
    last_tcam = params["TCAM_ENTRIES"] - 1
    tcam_stage = min(1, last_stage)
    rng = random.Random(51)
    maker = FrameMaker(51)
    flows = [maker.sized(64 + 4 * (i % 16)) for i in range(48)]
    tcam_flow = setups.flow_of(flows[30])
    value = int.from_bytes(tcam_flow[1], "big") << 32
    mask = 0xFFFFFFFF << 32
    assert await lgs.tcam_write(tcam_stage, last_tcam, value, mask, setups.ACT_SESSION, 0x33) == enc.ST_OK
    rsp = await lgs.call(enc.tcam_write(tcam_stage, last_tcam + 1, value, mask, setups.ACT_SESSION, 0x44))
    assert rsp.status == enc.ST_BAD_INDEX, f"TCAM write past the last entry answered {rsp.name}"
    rsp = await lgs.call(enc.reg_read(last_stage, 0, last_register + 1))
    assert rsp.status == enc.ST_BAD_INDEX, f"register read past the last index answered {rsp.name}"
    rsp = await lgs.call(enc.reg_read(stages, 0, 0))
    assert rsp.status == enc.ST_BAD_STAGE, f"register read of stage {stages} answered {rsp.name}"
    assert await lgs.reg_write(last_stage, 1, last_register, 1000) == 0

    # exact entries in stage 0
    capacity = 4 * params["EXACT_DEPTH"]
    hot = flows[:24]
    for i, frame in enumerate(hot):
        status, _ = await lgs.exact_insert(0, setups.exact_key(setups.flow_of(frame)), setups.ACT_EGRESS, 4 + i)
        assert status == enc.ST_OK
    filler = min(capacity // 4, 256) - len(hot)
    batch = []
    for i in range(filler):
        batch += enc.exact_insert(0, setups.exact_key(setups.flow_of(maker.sized(64))), setups.ACT_QUEUE9, i)
    for rsp in await lgs.run(batch):
        assert rsp.status == enc.ST_OK, f"filler insert answered {rsp.name}"

    # traffic on every port, hits, misses and other header stacks
    sent = 0
    for i in range(400):
        if i % 3 == 2:
            frame = maker.make(rng.choice(KINDS))
        else:
            frame = rng.choice(flows)
        e.sources[i % 4].send(mac.good(frame), gap=rng.randrange(4))
        sent += 1
    e.harness.extend(400000)
    await e.finish()
    assert sum(e.scoreboard.received) == sent, f"received {e.scoreboard.received} of {sent}"

    # per-stage counters and the registers at the last index, read between packets
    for stage in range(stages):
        await lgs.counter_read(stage, setups.COUNTER_INDEX)
    count = await lgs.reg_read(last_stage, 0, last_register)
    await lgs.reg_read(last_stage, 1, last_register)
    hits = sum(1 for p in e.model.packets.values() if p.egress.tuser.egress_port >= 4)
    sessions = sum(1 for p in e.model.packets.values() if p.egress.tuser.mirror_session == 0x33)
    dut._log.info("%d packets, %d exact hits, %d TCAM hits, register %d", sent, hits, sessions, count)
    assert hits and sessions and count, "traffic missed the exact table, the last TCAM entry or the register"
