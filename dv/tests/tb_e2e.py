import importlib
import random

import cocotb
import env  # noqa: F401, before the model imports
from cocotb.triggers import FallingEdge
from lgsmodel import encoder as enc

import setups
from env import mac, regs
from env.top import Env
from env.traffic import KINDS, FrameMaker

WATCHDOG = 600000
STAGES_BUILT = int(cocotb.plusargs.get("NUM_STAGES", 8))


async def bring_up(dut, seed, programs=(), watchdog=WATCHDOG):
    e = Env(dut, watchdog, seed=seed)
    await e.start()
    await setups.load(e.lgs, setups.parse_graph)
    for program in programs:
        await setups.load(e.lgs, program, e.params["NUM_STAGES"])
    assert await e.lgs.commit() == 1
    await e.lgs.wait_commit_done()
    return e


def ports_of(e):
    return [0] if e.params["NUM_STAGES"] == 1 else [0, 1, 2, 3]


@cocotb.test()
async def header_stacks(dut):
    """Every header stack of the basic graph, against the model and scapy."""
    e = await bring_up(dut, 11, [setups.busy_program])
    rng = random.Random(11)
    maker = FrameMaker(11)
    ports = ports_of(e)
    sent = {}
    for i in range(48 * len(ports)):
        kind = KINDS[i % len(KINDS)]
        port = rng.choice(ports)
        e.sources[port].send(mac.good(maker.make(kind)), gap=rng.randrange(4))
        sent[kind] = sent.get(kind, 0) + 1
    await e.finish()
    assert sum(e.scoreboard.received) == sum(sent.values()), f"received {e.scoreboard.received}"
    for stage in range(e.params["NUM_STAGES"]):
        packets, nbytes = await e.lgs.counter_read(stage, setups.COUNTER_INDEX)
        assert packets == sum(sent.values()), f"stage {stage} counted {packets}"


@cocotb.test()
async def exact_and_tcam(dut):
    """Exact hits and misses in stage 0, TCAM priority in stage 1."""
    e = await bring_up(dut, 12, [setups.lookup_program])
    rng = random.Random(12)
    maker = FrameMaker(12)
    lgs = e.lgs
    flows = [maker.sized(64 + 8 * i, proto="tcp") for i in range(16)]
    for i, frame in enumerate(flows[:10]):
        key = setups.exact_key(setups.flow_of(frame))
        action = setups.ACT_EGRESS if i % 2 else setups.ACT_QUEUE_TTL
        status, moves = await lgs.exact_insert(0, key, action, 4 + i)
        assert status == enc.ST_OK, f"insert {i}: {enc.STATUS_NAMES[status]}"

    tcam_rows = [(5, 0x0A000000, 0xFF000000, setups.ACT_QUEUE9, 0),
                 (2, 0x0A400000, 0xFFC00000, setups.ACT_SESSION, 0x21),
                 (9, 0x00000000, 0x00000000, setups.ACT_SESSION, 0x33)]
    if e.params["NUM_STAGES"] > 1:
        for index, value, mask, action, data in tcam_rows:
            assert await lgs.tcam_write(1, index, value << 32, mask << 32, action, data) == enc.ST_OK

    ports = ports_of(e)
    for round_number in range(6):
        for frame in rng.sample(flows, len(flows)):
            e.sources[rng.choice(ports)].send(mac.good(frame), gap=rng.randrange(3))
    await e.finish()
    hits = sum(1 for pkt in e.model.packets.values() if pkt.egress.tuser.egress_port > 3
               or pkt.egress.tuser.queue)
    assert hits > 0, "no packet took an exact or TCAM action"

    # a deleted key misses again
    key = setups.exact_key(setups.flow_of(flows[1]))
    assert await lgs.exact_delete(0, key) == enc.ST_OK
    e.sources[0].send(mac.good(flows[1]))
    await e.finish()
    last = e.model.packets[max(e.model.packets)]
    assert last.egress.tuser.egress_port == 0, "deleted key still hit in the model"


@cocotb.test()
async def register_back_to_back(dut):
    """Every packet hits one register index on consecutive cycles; reads land between packets."""
    e = await bring_up(dut, 13)
    await setups.load(e.lgs, setups.register_program)
    assert await e.lgs.commit() == 2
    await e.lgs.wait_commit_done()
    maker = FrameMaker(13)
    ports = ports_of(e)
    total = 0
    for i in range(600):
        port = ports[i % len(ports)]
        e.sources[port].send(mac.good(maker.sized(64 + (i % 3) * 4)), gap=2)
        total += 1
    for _ in range(6):
        await e.harness.cycles(97)
        await e.lgs.reg_read(0, 0, setups.REGISTER_INDEX)
        await e.lgs.reg_read(0, 1, setups.REGISTER_INDEX)
    await e.finish()
    count = await e.lgs.reg_read(0, 0, setups.REGISTER_INDEX)
    assert count == total, f"register counted {count} of {total} packets"
    lengths = sum(len(pkt.frame) for pkt in e.model.packets.values())
    assert await e.lgs.reg_read(0, 1, setups.REGISTER_INDEX) & 0xFFFFFFFF == lengths & 0xFFFFFFFF
    assert await e.lgs.reg_read(0, 0, setups.REGISTER_INDEX + 1) == 0, "neighbour index changed"


@cocotb.test()
async def counter_clear_between_packets(dut):
    """Counter read-and-clear between packets: every packet is counted in exactly one read."""
    e = await bring_up(dut, 14, [setups.busy_program])
    maker = FrameMaker(14)
    ports = ports_of(e)
    stages = e.params["NUM_STAGES"]
    for i in range(400):
        e.sources[ports[i % len(ports)]].send(mac.good(maker.sized(60 + i % 40)), gap=3)
    totals = [[0, 0] for _ in range(stages)]
    for _ in range(8):
        await e.harness.cycles(61)
        for stage in range(stages):
            packets, nbytes = await e.lgs.counter_read(stage, setups.COUNTER_INDEX, clear=True)
            totals[stage][0] += packets
            totals[stage][1] += nbytes
    await e.finish()
    for stage in range(stages):
        packets, nbytes = await e.lgs.counter_read(stage, setups.COUNTER_INDEX, clear=True)
        totals[stage][0] += packets
        totals[stage][1] += nbytes
    want = [400, sum(len(p.frame) for p in e.model.packets.values())]
    for stage in range(stages):
        assert totals[stage] == want, f"stage {stage}: read {totals[stage]}, sent {want}"


@cocotb.test()
async def commit_in_flight(dut):
    """A commit while old-epoch packets are in flight; each packet keeps its own epoch."""
    e = await bring_up(dut, 15, [setups.lookup_program])
    maker = FrameMaker(15)
    ports = ports_of(e)
    for i in range(500):
        e.sources[ports[i % len(ports)]].send(mac.good(maker.sized(64)), gap=1)
    await e.harness.cycles(200)
    await e.lgs.call(e.lgs.calls.stage_policy(0, default_action=setups.ACT_QUEUE9))
    assert await e.lgs.commit() == 2
    await e.lgs.call(e.lgs.calls.stage_policy(0, default_action=setups.ACT_NOP))
    await e.lgs.wait_commit_done()
    await e.harness.cycles(300)
    assert await e.lgs.commit() == 3
    await e.finish()
    queues = [pkt.egress.tuser.queue for pkt in e.model.packets.values()]
    assert 9 in queues and 0 in queues, "traffic did not span both configurations"
    epochs = {pkt.epoch for pkt in e.model.packets.values()}
    assert epochs == {0, 1}, f"packet epochs {epochs}"


@cocotb.test()
async def malformed_mixed(dut):
    """One frame in ten is malformed; every drop is counted once and good frames come out."""
    e = await bring_up(dut, 16, [setups.busy_program])
    rng = random.Random(16)
    maker = FrameMaker(16)
    ports = ports_of(e)
    kinds = {}
    for i in range(500):
        frame = maker.make(rng.choice(KINDS))
        port = rng.choice(ports)
        if rng.random() < 0.1:
            kind = rng.choice(mac.MALFORMED_KINDS + ("oversize",) if i % 50 == 0 else mac.MALFORMED_KINDS)
            kinds[kind] = kinds.get(kind, 0) + 1
            e.sources[port].send(mac.malformed(kind, frame, rng), gap=rng.randrange(3))
        else:
            e.sources[port].send(mac.good(frame), gap=rng.randrange(3))
    await e.finish()
    dut._log.info("malformed kinds sent: %s", kinds)
    dut._log.info("model rx drops: %s", e.model.rx_drops)
    assert sum(map(sum, e.model.rx_drops)) > 0


@cocotb.test()
async def tm_backpressure(dut):
    """Random backpressure on every lane; lane 1 nearly stopped must cost frames of port 1 only."""
    e = await bring_up(dut, 17, [setups.busy_program])
    rng = random.Random(17)
    maker = FrameMaker(17)
    ports = ports_of(e)
    for sink in e.sinks:
        sink.backpressure(0.9)
    e.sinks[1].backpressure(0.1)
    e.scoreboard.allow_buffer_drops = True
    for i in range(600):
        port = ports[i % len(ports)]
        e.sources[port].send(mac.good(maker.sized(60 + (7 * i) % 300)), gap=2)
    e.harness.extend(400000)
    await e.finish()
    dut._log.info("buffer drops per port: %s", [d[7] for d in e.model.rx_drops])
    for port in ports:
        if port != 1:
            assert e.model.rx_drops[port][7] == 0, f"port {port} dropped frames for buffer room"

    # the stalled lane recovers once the traffic manager takes frames again
    for sink in e.sinks:
        sink.backpressure(1.0)
    e.scoreboard.allow_buffer_drops = False
    for i in range(40):
        e.sources[ports[i % len(ports)]].send(mac.good(maker.sized(64)), gap=2)
    await e.finish()


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset of the block in mid-traffic; the TM drops the cut frame and traffic passes again."""
    e = await bring_up(dut, 18, [setups.busy_program])
    rng = random.Random(18)
    maker = FrameMaker(18)
    ports = ports_of(e)
    for i in range(300):
        e.sources[ports[i % len(ports)]].send(mac.good(maker.sized(rng.randrange(60, 700))), gap=2)
    cut = False
    for _ in range(3000):
        await FallingEdge(dut.clk)
        if any(sink.open is not None for sink in e.sinks) and e.harness.cycle > e.harness.ready_cycle + 400:
            cut = True
            break
    assert cut, "no egress frame open to cut"
    open_lanes = [sink.lane for sink in e.sinks if sink.open is not None]
    await e.reset()
    assert await e.lgs.read(regs.EPOCH) == 0, "epoch survived the reset"
    await setups.load(e.lgs, setups.parse_graph)
    await setups.load(e.lgs, setups.busy_program, e.params["NUM_STAGES"])
    assert await e.lgs.commit() == 1
    await e.lgs.wait_commit_done()
    for i in range(120):
        e.sources[ports[i % len(ports)]].send(mac.good(maker.make(rng.choice(KINDS))), gap=1)
    await e.finish(discards_allowed=1)
    for lane in open_lanes:
        assert e.sinks[lane].discarded, f"lane {lane}: the cut frame was completed"
    assert sum(e.scoreboard.received) == 120, f"after reset received {e.scoreboard.received}"


async def case_program(dut, name):
    """A test program with its own traffic; stateful words and counters read back at the end."""
    case = importlib.import_module(f"tests.cases.{name}")
    e = Env(dut, WATCHDOG, seed=31)
    await e.start()
    stages = e.params["NUM_STAGES"]
    rng = random.Random(31)
    if name == "random_program":
        await setups.load(e.lgs, case.program, 31, stages)
    else:
        await setups.load(e.lgs, case.program)
    await e.lgs.wait_commit_done()
    traffic = getattr(case, "traffic", None)
    if traffic is None:
        from tests.cases import basic_graph
        traffic = basic_graph.traffic
    for port, frame in traffic(rng, 300):
        if port < 4 and (stages > 1 or port == 0):
            e.sources[port].send(mac.good(frame), gap=rng.randrange(3))
    await e.finish()

    # every stateful word and counter the traffic touched, read back between packets
    for number, stage in enumerate(e.model.stages):
        for array in (0, 1):
            for index in sorted(stage.regs[array])[:24]:
                await e.lgs.reg_read(number, array, index)
        for index in sorted(stage.counters)[:16]:
            await e.lgs.counter_read(number, index)
    e.scoreboard.assert_clean()
    sent = sum(1 for pkt in e.model.packets.values() if pkt.egress.sent)
    dut._log.info("%s: %d packets, %d sent", name, len(e.model.packets), sent)
    assert e.model.packets, "no traffic reached the pipeline"


@cocotb.test()
async def syn_counter_program(dut):
    await case_program(dut, "syn_counter")


@cocotb.test()
async def ecmp_program(dut):
    await case_program(dut, "ecmp")


@cocotb.skipif(STAGES_BUILT < 2, reason="the program uses two stages")
@cocotb.test()
async def vxlan_acl_program(dut):
    await case_program(dut, "vxlan_acl")


@cocotb.skipif(STAGES_BUILT < 2, reason="the program uses two stages")
@cocotb.test()
async def meter_classes_program(dut):
    await case_program(dut, "meter_classes")


@cocotb.test()
async def random_program(dut):
    await case_program(dut, "random_program")
