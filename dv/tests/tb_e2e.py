import importlib
import random

import cocotb
import env  # noqa: F401, before the model imports
from cocotb.triggers import FallingEdge
from lgsmodel import encoder as enc
from lgsmodel import phv as P
from lgsmodel import stage as S
from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Ether

import setups
from common import record_result
from env import dissect, mac, regs
from env.backdoor import EXACT, Backdoor, decode_entry
from env.monitor import FRAME_SLOTS, SLOT_CTRL, SLOT_PKT
from env.top import Env
from env.traffic import KINDS, FrameMaker
from lgsmodel.exact import key_for_slots
from lgsmodel.ingress import RX_KEEP_LAST
from tb_targets import INSERT_LIMIT, INSERT_PATH, Handshakes, timed_insert
from tests.cases import odd_checksums, parse_budget, unsent_checksums, vxlan_checksums, vxlan_rewrite

WATCHDOG = 600000
# AXI4-Lite writes of one descriptor, with margin
COMMIT_PUSH_CYCLES = 24
# cycles a slot spends in one stage
STAGE_CYCLES = 16
# traffic cycles before the commit of the case with packets in the stages, frames per port
# in that case, and the kinds of one or two parse steps that it sends
COMMIT_AFTER = 250
SWITCH_FRAMES = 400
SHORT_PARSE_KINDS = ("eth_other", "ipv4_other")
STAGES_BUILT = int(cocotb.plusargs.get("NUM_STAGES", 8))
# exact key of setups.tcp_key_select in a frame of setups.tcp_frame_for_key
TCP_KEY_BYTES = slice(26, 42)


async def bring_up(dut, seed, programs=(), watchdog=WATCHDOG):
    e = Env(dut, watchdog, seed=seed)
    await e.start()
    await setups.load(e.lgs, setups.parse_graph)
    for program in programs:
        await setups.load(e.lgs, program, e.params["NUM_STAGES"])
    assert await e.lgs.commit() == 1
    await e.lgs.wait_commit_done()
    return e


PORTS = [0, 1, 2, 3]


def ports_of(e):
    return PORTS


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
    # two-beat frames with two idle cycles are line rate, one packet per cycle over four ports
    for i in range(600):
        port = ports[i % len(ports)]
        e.sources[port].send(mac.good(maker.sized(60 + i % 5)), gap=2)
        total += 1
    reads = 0
    while not all(source.idle() for source in e.sources):
        await e.lgs.reg_read(0, reads % 2, setups.REGISTER_INDEX)
        reads += 1
    await e.finish()

    # packets on consecutive cycles, and reads with packets on both sides
    slots = e.monitor.slots
    packet_cycles = {slot.cycle for slot in slots if slot.kind == SLOT_PKT}
    back_to_back = sum(1 for cycle in packet_cycles if cycle + 1 in packet_cycles)
    between = sum(1 for slot in slots if slot.kind == SLOT_CTRL and slot.cycle - 1 in packet_cycles
                  and slot.cycle + 1 in packet_cycles)
    dut._log.info("%d reads, %d of them between packets, %d back-to-back packet pairs", reads, between,
                  back_to_back)
    assert back_to_back > total // 2, f"only {back_to_back} packets followed another on the next cycle"
    assert between > 0, "no register read landed between two packets"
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

    # a slow traffic manager keeps old-epoch frames in the egress lanes across the switch
    for sink in e.sinks:
        sink.backpressure(0.15)
    for i in range(800):
        e.sources[ports[i % len(ports)]].send(mac.good(maker.sized(64)), gap=1)
    await e.harness.cycles(200)
    await e.lgs.call(e.lgs.calls.stage_policy(0, default_action=setups.ACT_QUEUE9))
    commit_start = e.harness.cycle
    assert await e.lgs.commit() == 2
    await e.lgs.call(e.lgs.calls.stage_policy(0, default_action=setups.ACT_NOP))
    await e.lgs.wait_commit_done()
    await e.harness.cycles(300)
    assert await e.lgs.commit() == 3
    await e.finish()
    # old-epoch packets leaving the parser after the commit descriptor was written ran through
    # the stages while the commit copied the shadow, and frames of both epochs shared the lanes
    first_new = min(slot.cycle for slot in e.monitor.slots if slot.kind == SLOT_PKT and slot.epoch == 0)
    during_copy = [sum(1 for slot in e.monitor.slots if slot.kind == SLOT_PKT and slot.port == port
                       and commit_start + COMMIT_PUSH_CYCLES < slot.cycle < first_new) for port in ports]
    both_in_lanes = [0] * len(ports)
    for port in ports:
        slots = [slot for slot in e.monitor.slots if slot.kind in FRAME_SLOTS and slot.port == port]
        admitted = dict(zip(e.model.egress[port], (slot.cycle for slot in slots)))
        sent = [i for i in e.model.egress[port] if e.model.packets[i].egress.sent]
        for pkt_id, frame in zip(sent, e.sinks[port].frames):
            if admitted[pkt_id] < first_new and frame.sof_cycle > first_new:
                both_in_lanes[port] += 1
    dut._log.info("commit written from cycle %d, first new-epoch slot in cycle %d", commit_start, first_new)
    dut._log.info("old-epoch slots per port after the commit was written: %s", during_copy)
    dut._log.info("old-epoch frames leaving after the first new-epoch slot, per port: %s", both_in_lanes)
    assert all(during_copy), f"ports without an old-epoch packet in flight during the commit: {during_copy}"
    queues = [pkt.egress.tuser.queue for pkt in e.model.packets.values()]
    assert 9 in queues and 0 in queues, "traffic did not span both configurations"
    epochs = {pkt.epoch for pkt in e.model.packets.values()}
    assert epochs == {0, 1}, f"packet epochs {epochs}"

    # along each port, the epoch changes once per commit and never goes back
    for port in ports:
        order = [slot.epoch for slot in e.monitor.slots if slot.kind == SLOT_PKT and slot.port == port]
        changes = sum(1 for a, b in zip(order, order[1:]) if a != b)
        assert changes <= 2, f"port {port}: the epoch bit changed {changes} times over two commits"
        assert 0 in order and 1 in order, f"port {port}: traffic did not span the first commit"


def queue_program(fw, stages, base, step):
    """Stage 0 sets the egress queue to base on a miss and every later stage adds step."""
    for stage in range(stages):
        opcode, value = (S.ALU_SET, base) if stage == 0 else (S.ALU_ADD, step)
        fw.stage_policy(stage, default_action=setups.ACT_QUEUE9)
        fw.action_word(stage, setups.ACT_QUEUE9, S.action_word(
            [S.op(opcode, P.B(P.B_EGRESS_QUEUE), width=4, src=value)]))


@cocotb.test()
async def commit_with_packets_in_stages(dut):
    """A commit under traffic whose first new-epoch packets enter the stages while old-epoch
    packets are still in them; no frame is lost and every frame is processed by one epoch from
    the parser to the egress.

    Admission goes on through the switch, and the packets around it are frames of one or two
    steps on every port, which leave the parser soonest after their admission, so that the
    epochs meet at the parser output as they do at admission. Each stage changes the egress
    queue with both epochs, so a packet that read one stage with each epoch leaves with a queue
    of neither.
    """
    e = Env(dut, WATCHDOG, seed=30)
    await e.start()
    stages = e.params["NUM_STAGES"]
    await setups.load(e.lgs, parse_budget.program)
    await e.lgs.wait_commit_done()
    await setups.load(e.lgs, queue_program, stages, 3, 1)
    assert await e.lgs.commit() == 2
    await e.lgs.wait_commit_done()
    await setups.load(e.lgs, queue_program, stages, 5, 2)
    # the queue field is four bits wide, so the sums wrap
    expected = {0: (3 + (stages - 1)) % 16, 1: (5 + 2 * (stages - 1)) % 16}

    rng = random.Random(30)
    maker = FrameMaker(30)
    for i in range(SWITCH_FRAMES):
        for port in PORTS:
            frame = maker.make(rng.choice(SHORT_PARSE_KINDS), payload=b"")
            e.sources[port].send(mac.good(frame), gap=2)
    sent = SWITCH_FRAMES * len(PORTS)

    await e.harness.cycles(COMMIT_AFTER)
    commit_start = e.harness.cycle
    assert await e.lgs.commit() == 3
    await e.finish()

    packets = [slot for slot in e.monitor.slots if slot.kind == SLOT_PKT]
    last_old = max(slot.cycle for slot in packets if slot.epoch == 0)
    first_new = min(slot.cycle for slot in packets if slot.epoch == 1)
    dut._log.info("commit written in cycle %d, last old-epoch slot in cycle %d, first new-epoch slot in "
                  "cycle %d, %d cycles apart against %d cycles of stages", commit_start, last_old, first_new,
                  first_new - last_old, STAGE_CYCLES * stages)
    assert sum(e.scoreboard.received) == sent, f"received {e.scoreboard.received} of {sent} frames"
    assert max(slot.cycle for slot in packets) > first_new + 200, "the traffic ended before the switch"

    # a packet's queue names exactly one epoch, the one it was admitted with
    epochs = {(slot.port, slot.ts_ingress): slot.epoch for slot in packets}
    seen = {0: 0, 1: 0}
    for sink in e.sinks:
        for frame in sink.frames:
            epoch = epochs[(frame.user["ingress_port"], frame.user["ts_ingress"])]
            assert frame.user["queue"] == expected[epoch], \
                f"lane {sink.lane}: queue {frame.user['queue']} on an epoch bit {epoch} packet"
            seen[epoch] += 1
    assert all(seen.values()), f"egress frames per epoch bit {seen}"

    # the corner itself: the first new-epoch packet enters stage 0 before the last old-epoch
    # packet has left the last stage
    assert first_new - last_old < STAGE_CYCLES * stages, \
        f"the first new-epoch packet left the parser {first_new - last_old} cycles after the last old-epoch " \
        f"one, so the stages never held both epochs"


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


async def case_program(dut, name, count=300):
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
    for port, frame in traffic(rng, count):
        e.sources[port].send(mac.good(frame), gap=rng.randrange(3))
    await e.finish()
    sent = sum(1 for pkt in e.model.packets.values() if pkt.egress.sent)
    dut._log.info("%s: %d packets, %d sent, %d without the scapy check", name, len(e.model.packets), sent,
                  e.scoreboard.scapy_skipped)
    assert e.model.packets, "no traffic reached the pipeline"
    return e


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


@cocotb.skipif(STAGES_BUILT < 2, reason="the program uses two stages")
@cocotb.test()
async def vxlan_checksums_both_levels(dut):
    """VXLAN with nonzero outer UDP checksums, outer and inner fields rewritten; scapy checks all."""
    e = await case_program(dut, "vxlan_rewrite", count=240)
    frames = [(pkt.frame, pkt.egress.data) for pkt in e.model.packets.values()]
    assert all(data == vxlan_rewrite.expected(frame) for frame, data in frames), \
        "the model differs from scapy's recomputation"
    assert e.scoreboard.scapy_skipped == 0 and sum(e.scoreboard.received) == len(frames)


@cocotb.test()
async def cuckoo_move_lookups(dut):
    """Lookups of the keys on the move path every cycle, from four ports, while inserts force moves.

    Deletes afterwards let stash entries move back into the ways under the same traffic.
    """
    e = await bring_up(dut, 19, [setups.cuckoo_program])
    rng = random.Random(19)
    depth = e.params["EXACT_DEPTH"]
    table = e.model.stages[0].exact

    # six clusters of eight keys, cluster c with its candidates in slots 2c and 2c + 1 of every
    # way, so the later inserts of a cluster find all four candidates taken
    clusters = []
    for cluster in range(6):
        members = []
        while len(members) < 8:
            slots = [2 * cluster + rng.randrange(2) for _ in range(4)]
            key = key_for_slots(slots, depth, table.seed_a, table.seed_b, rng)
            if key not in members:
                members.append(key)
        clusters.append(members)
    installed = []
    active = []
    done = False

    # the keys of the cluster under insert are looked up every cycle, which covers the moved ones
    async def feed(port):
        turn = port
        source = e.sources[port]
        while not done:
            pool = active or installed
            if pool and len(source.queue) < 2:
                key = pool[turn % len(pool)]
                turn += 3
                source.send(mac.good(setups.tcp_frame_for_key(key)), gap=2)
            await FallingEdge(dut.clk)

    feeders = [cocotb.start_soon(feed(port)) for port in PORTS]
    watch = MoveLookups(e, Backdoor(dut, e.params), sorted({2 * c + i for c in range(6) for i in range(2)}))
    watcher = cocotb.start_soon(watch.run())
    moves = []
    data = {}
    for members in clusters:
        active.clear()
        for key in members:
            data[key] = 4 + len(data)
            status, count = await e.lgs.exact_insert(0, key, setups.ACT_EGRESS, data[key])
            if status == enc.ST_OK:
                moves.append(count)
                installed.append(key)
                active.append(key)
            await e.harness.cycles(20)
    active.clear()

    # deletes free way slots, so that the table can bring stash entries back into the ways
    for key in rng.sample(installed, 8):
        installed.remove(key)
        # frames of the key already queued reach the stage before the delete does
        await e.harness.cycles(200)
        assert await e.lgs.exact_delete(0, key) == enc.ST_OK
    await e.harness.cycles(300)
    done = True
    for feeder in feeders:
        await feeder
    await e.finish()
    watch.running = False
    await watcher
    dut._log.info("moves per insert: %s, %d of %d keys installed", moves, len(moves), len(data))
    assert sum(moves) > 0, "no insert moved a key"

    # the stage presents the lookup of a slot 3 cycles after the slot leaves the parser
    near = watch.lookups_at_moves()
    dut._log.info("%d moved copies written, %d lookups of the moved key within a cycle of the write",
                  len(watch.moved), near)
    assert watch.moved, "no moved copy seen in the way RAMs"
    assert near > 0, "no lookup of a moved key in the cycle of its move"
    looked_up = sum(1 for pkt in e.model.packets.values() if pkt.egress.tuser.egress_port >= 4)
    assert looked_up == len(e.model.packets), "a packet of an installed key missed in the model"


@cocotb.test()
async def parse_budget_edges(dut):
    """Frames accepted on step 31 and 32, one whose budget runs out on its last byte, one needing 33."""
    e = Env(dut, WATCHDOG, seed=20)
    await e.start()
    await setups.load(e.lgs, parse_budget.program)
    await e.lgs.wait_commit_done()
    rng = random.Random(20)
    maker = FrameMaker(20)
    names = sorted(parse_budget.CASES)
    for i in range(160):
        port = PORTS[i % 4]
        if i % 2:
            e.sources[port].send(mac.good(maker.make(rng.choice(KINDS))), gap=rng.randrange(3))
        else:
            e.sources[port].send(mac.good(parse_budget.CASES[names[(i // 2) % len(names)]][0]),
                                 gap=rng.randrange(3))
    await e.finish()
    seen = {}
    for pkt in e.model.packets.values():
        for name, (frame, perr) in parse_budget.CASES.items():
            if pkt.frame == frame:
                assert pkt.meta.perr == perr, f"{name}: model perr {pkt.meta.perr}"
                seen[name] = seen.get(name, 0) + 1
    assert set(seen) == set(names), f"cases seen {seen}"


@cocotb.test()
async def keep_zero_tlast(dut):
    """A tlast beat with tkeep all zero on every port, between good frames."""
    e = await bring_up(dut, 21, [setups.busy_program])
    rng = random.Random(21)
    maker = FrameMaker(21)
    for i in range(120):
        for port in PORTS:
            frame = maker.make(rng.choice(KINDS))
            beats = mac.keep_zero_last(frame) if i % 5 == 2 else mac.good(frame)
            e.sources[port].send(beats, gap=rng.randrange(3))
    await e.finish()
    for port in PORTS:
        assert e.model.rx_drops[port][RX_KEEP_LAST] == 24, f"port {port}: {e.model.rx_drops[port]}"
    assert sum(e.scoreboard.received) == 4 * 96, f"received {e.scoreboard.received}"


class MoveLookups:
    """Way words of some slots sampled every cycle, and the exact keys of the packet slots.

    A moved copy is a write of a key that was already held in another slot. Each packet
    slot is paired with the cycle its stage 0 lookup is presented, 3 cycles after the slot
    leaves the parser.
    """

    LOOKUP_DELAY = 3

    def __init__(self, e, backdoor, slots):
        self.e = e
        self.arrays = [backdoor.array(EXACT, 0, way) for way in range(4)]
        self.places = [(way, slot) for way in range(4) for slot in slots]
        self.moved = []
        self.lookups = {}
        self.running = True
        previous = e.monitor.on_slot

        def on_slot(slot):
            waiting = e.model.waiting[slot.port]
            if slot.kind == SLOT_PKT and waiting:
                frame = e.model.packets[waiting[0]].frame
                cycle = slot.cycle + self.LOOKUP_DELAY
                self.lookups.setdefault(frame[TCP_KEY_BYTES], []).append(cycle)
            previous(slot)

        e.monitor.on_slot = on_slot

    def _read(self):
        words = {}
        for way, slot in self.places:
            valid, key, _, _ = decode_entry(int(self.arrays[way][slot].value))
            if valid:
                words[(way, slot)] = key.to_bytes(16, "little")
        return words

    async def run(self):
        before = self._read()
        while self.running:
            await FallingEdge(self.e.dut.clk)
            now = self._read()
            for place, key in now.items():
                if before.get(place) != key and key in before.values():
                    self.moved.append((self.e.harness.cycle, key))
            before = now

    def lookups_at_moves(self):
        """Lookups of a moved key presented within one cycle of the write of its new copy."""
        count = 0
        for cycle, key in self.moved:
            count += sum(1 for at in self.lookups.get(key, []) if abs(at - cycle) <= 1)
        return count


STASH_ENTRIES = 8
INSERT_BOUND = INSERT_LIMIT + INSERT_PATH
# frames of a key taken out of the traffic have passed stage 0 after this many cycles
QUIET_CYCLES = 400
# idle cycles in which every marked stash key gets its drain search
DRAIN_WAIT = 2000
# The refill must reach the load of the first StFull less this many keys. A placement model of
# the insert and drain rules (8 moves, 8 stash entries, 256-entry ways) put the refill between
# 39 below and 37 above the first StFull over 2,000 random key sequences with a random link
# choice, and within 19 of it over 300 with a breadth-first search. Without drains the refill
# fell more than 40 below in about one run in ten.
REFILL_MARGIN = 40
ALTERNATE_PAIRS = 64
LINE_RATE_GAP = 2
LIGHT_GAP = 10


class ExactKeys:
    """Keys of the exact table of stage 0 by state, and the egress port expected for each frame.

    Only keys that no command is about to change are sent. Live keys hit and set the egress
    port from their action data. Deleted keys and keys never inserted miss and keep the ingress
    port that the parser writes there, which is recorded as None.
    """

    def __init__(self, rng):
        self.rng = rng
        self.used = set()
        self.data = {}
        self.installed = set()
        self.live = []
        self.live_set = set()
        self.stash = []
        self.deleted = []
        self.never = [self.fresh() for _ in range(16)]
        self.frames = {}
        self.sent = [[] for _ in PORTS]
        self.stash_share = 0.25
        self.miss_share = 0.1
        self.gap = LIGHT_GAP

    def fresh(self):
        while True:
            key = self.rng.randbytes(16)
            if key not in self.used:
                self.used.add(key)
                return key

    def install(self, key):
        self.installed.add(key)
        self.live.append(key)
        self.live_set.add(key)

    def retire(self, victims):
        """Take keys out of the traffic ahead of their delete."""
        gone = set(victims)
        self.live = [key for key in self.live if key not in gone]
        self.live_set -= gone
        self.stash = [key for key in self.stash if key not in gone]

    def removed(self, key):
        self.installed.discard(key)
        self.deleted.append(key)

    def frame(self, key):
        if key not in self.frames:
            self.frames[key] = mac.good(setups.tcp_frame_for_key(key))
        return self.frames[key]

    def pick(self):
        draw = self.rng.random()
        if self.stash and draw < self.stash_share:
            key = self.rng.choice(self.stash)
        elif self.live and draw < 1 - self.miss_share:
            key = self.rng.choice(self.live)
        else:
            key = self.rng.choice(self.never + self.deleted[-64:])
        return key, self.data[key] & 0xFF if key in self.live_set else None


async def feed_keys(e, keys, port, stop):
    source = e.sources[port]
    while not stop["now"]:
        if len(source.queue) < 2:
            key, want = keys.pick()
            source.send(keys.frame(key), gap=keys.gap)
            keys.sent[port].append((key, want))
        await FallingEdge(e.dut.clk)


def way_places(backdoor):
    """Every valid key in the way RAMs of stage 0, with the (way, slot) places that hold it."""
    places = {}
    for way in range(4):
        array = backdoor.array(EXACT, 0, way)
        for slot in range(backdoor.depth[EXACT]):
            valid, key, _, _ = decode_entry(int(array[slot].value))
            if valid:
                places.setdefault(key.to_bytes(16, "little"), []).append((way, slot))
    return places


def occupied(places):
    return {place for held in places.values() for place in held}


def empty_candidate(backdoor, key, taken):
    return any((way, slot) not in taken for way, slot in enumerate(backdoor.exact_slots(key)))


def check_full(backdoor, keys, rejected):
    """At StFull the stash holds 8 keys and every candidate slot of the rejected key is taken."""
    places = way_places(backdoor)
    stash = [key for key in keys.installed if key not in places]
    assert len(stash) == STASH_ENTRIES, f"StFull with {len(stash)} keys outside the ways"
    assert not empty_candidate(backdoor, rejected, occupied(places)), "StFull with an empty candidate slot"
    return stash


def check_at_rest(backdoor, keys):
    """Way contents after a drain window: installed keys only, each once in one of its own slots.

    A stash key with an empty candidate slot would have been placed by its drain search.
    """
    places = way_places(backdoor)
    stray = [key.hex() for key in places if key not in keys.installed]
    assert not stray, f"keys in the ways that are not installed: {stray[:4]}"
    doubled = [key.hex() for key, held in places.items() if len(held) > 1]
    assert not doubled, f"keys held in two slots at rest: {doubled[:4]}"
    misplaced = [key.hex() for key, held in places.items()
                 for way, slot in held if backdoor.exact_slots(key)[way] != slot]
    assert not misplaced, f"keys outside their candidate slots: {misplaced[:4]}"
    stash = [key for key in keys.installed if key not in places]
    assert len(stash) <= STASH_ENTRIES, f"{len(stash)} installed keys are not in the ways"
    taken = occupied(places)
    stuck = [key.hex() for key in stash if empty_candidate(backdoor, key, taken)]
    assert not stuck, f"stash keys with an empty candidate slot after {DRAIN_WAIT} idle cycles: {stuck}"
    return places, stash


def candidate_occupants(backdoor, places, stash, rng):
    """For each stash key, the key in one of its candidate slots."""
    by_place = {place: key for key, held in places.items() for place in held}
    out = []
    for key in stash:
        candidates = list(enumerate(backdoor.exact_slots(key)))
        rng.shuffle(candidates)
        for place in candidates:
            victim = by_place.get(place)
            if victim is not None and victim not in out:
                out.append(victim)
                break
    return out


class StashWatch:
    """Candidate slots of the keys in the stash, sampled every cycle.

    A watched key that shows up in one of its slots has been written into a way by a drain.
    """

    def __init__(self, e, backdoor):
        self.e = e
        self.backdoor = backdoor
        self.arrays = [backdoor.array(EXACT, 0, way) for way in range(4)]
        self.watched = {}
        self.drains = []
        self.running = False

    def watch(self, key):
        self.watched[key] = self.backdoor.exact_slots(key)

    def forget(self, key):
        self.watched.pop(key, None)

    async def run(self):
        self.running = True
        while self.running:
            await FallingEdge(self.e.dut.clk)
            for key, slots in list(self.watched.items()):
                value = int.from_bytes(key, "little")
                for way, slot in enumerate(slots):
                    valid, stored, _, _ = decode_entry(int(self.arrays[way][slot].value))
                    if valid and stored == value:
                        self.drains.append((self.e.harness.cycle, key))
                        del self.watched[key]
                        break


class LookupLog:
    """Cycle in which stage 0 is presented the lookup of each packet slot, by exact key."""

    LOOKUP_DELAY = MoveLookups.LOOKUP_DELAY

    def __init__(self, e):
        self.cycles = {}
        previous = e.monitor.on_slot

        def on_slot(slot):
            waiting = e.model.waiting[slot.port]
            if slot.kind == SLOT_PKT and waiting:
                frame = e.model.packets[waiting[0]].frame
                self.cycles.setdefault(frame[TCP_KEY_BYTES], []).append(slot.cycle + self.LOOKUP_DELAY)
            previous(slot)

        e.monitor.on_slot = on_slot

    def near(self, events, window=1):
        return sum(1 for cycle, key in events for at in self.cycles.get(key, []) if abs(at - cycle) <= window)


@cocotb.skipif(int(cocotb.plusargs.get("EXACT_DEPTH", 1024)) != 256, reason="REFILL_MARGIN is for 256-entry ways")
@cocotb.test()
async def exact_stash_drain(dut):
    """Stage 0 exact table filled to StFull under traffic, a quarter deleted, refilled to StFull.

    Then 64 deletes, each followed at once by an insert. Stash keys carry a large share of the
    traffic, every frame must hit or miss as its key stands, and every insert is timed.
    """
    e = Env(dut, 4000000, seed=41, scapy_check=False)
    await e.start()
    await setups.load(e.lgs, setups.parse_graph)
    await setups.load(e.lgs, setups.cuckoo_program, e.params["NUM_STAGES"])
    assert await e.lgs.commit() == 1
    await e.lgs.wait_commit_done()
    rng = random.Random(41)
    capacity = 4 * e.params["EXACT_DEPTH"]
    backdoor = Backdoor(dut, e.params)
    keys = ExactKeys(rng)
    handshakes = Handshakes(dut, e.harness)
    lookups = LookupLog(e)
    watch = StashWatch(e, backdoor)
    stop = {"now": False}
    feeders = [cocotb.start_soon(feed_keys(e, keys, port, stop)) for port in PORTS]
    timings = []
    table = e.model.stages[0].exact

    async def insert(phase):
        key = keys.fresh()
        keys.data[key] = 4 + len(keys.data) % 200
        rsp, cycles, not_seen, first_seen = await timed_insert(e.lgs, e.harness, handshakes, key,
                                                               setups.ACT_EGRESS, keys.data[key])
        timings.append((phase, cycles, not_seen, first_seen, rsp.moves))
        if rsp.status == enc.ST_OK:
            keys.install(key)
            if rsp.moves == 0 and backdoor.find_key(0, key) is None:
                keys.stash.append(key)
                watch.watch(key)
        else:
            assert rsp.status == enc.ST_FULL, f"{phase} insert answered {rsp.name}"
        assert len(table.entries) == len(keys.installed)
        return key, rsp

    async def delete(key):
        watch.forget(key)
        assert await e.lgs.exact_delete(0, key) == enc.ST_OK
        keys.removed(key)

    # fill to the first StFull; an insert can move a stash key back into a way before it answers
    watcher = cocotb.start_soon(watch.run())
    while True:
        key, rsp = await insert("fill")
        if rsp.status == enc.ST_FULL:
            break
    first_full = len(keys.installed)
    stash = check_full(backdoor, keys, key)
    drained_in_fill = {k for _, k in watch.drains}
    expected = [k for k in keys.stash if k not in drained_in_fill]
    assert sorted(stash) == sorted(expected), \
        "stash keys differ from the inserts that found no way slot, less the keys drained since"
    dut._log.info("%d stash keys drained during the fill", len(drained_in_fill))
    dut._log.info("first StFull at %d of %d entries", first_full, capacity)

    # a quarter deleted, with one occupant of a candidate slot of each stash key among them, so
    # that every stash key but the two deleted ones gets a free candidate
    places = way_places(backdoor)
    doomed_stash = rng.sample(stash, 2)
    kept_stash = [key for key in stash if key not in doomed_stash]
    victims = candidate_occupants(backdoor, places, kept_stash, rng)
    others = [key for key in places if key not in victims]
    victims += rng.sample(others, first_full // 4 - len(victims) - len(doomed_stash)) + doomed_stash
    rng.shuffle(victims)
    keys.retire(victims)
    keys.stash_share = 0.6
    keys.gap = LINE_RATE_GAP
    await e.harness.cycles(QUIET_CYCLES)
    drains_before = len(watch.drains)
    for key in victims:
        await delete(key)
    await e.harness.cycles(DRAIN_WAIT)
    drained_after_deletes = len(watch.drains) - drains_before
    places, stash = check_at_rest(backdoor, keys)
    dut._log.info("%d deletes, %d stash keys drained, %d left in the stash", len(victims),
                  drained_after_deletes, len(stash))
    assert drained_after_deletes > 0, "no stash key moved into a way after the deletes"

    # refill to StFull
    keys.gap = LIGHT_GAP
    keys.stash_share = 0.25
    while True:
        key, rsp = await insert("refill")
        if rsp.status == enc.ST_FULL:
            break
    second_full = len(keys.installed)
    check_full(backdoor, keys, key)
    dut._log.info("second StFull at %d of %d entries", second_full, capacity)

    # deletes each followed by an insert at once; half of them free a candidate of a stash key
    places = way_places(backdoor)
    stash = [key for key in keys.installed if key not in places]
    keys.stash = list(stash)
    victims = candidate_occupants(backdoor, places, stash, rng)
    others = [key for key in places if key not in victims]
    victims += rng.sample(others, ALTERNATE_PAIRS - len(victims))
    keys.retire(victims)
    keys.stash_share = 0.6
    keys.gap = LINE_RATE_GAP
    await e.harness.cycles(QUIET_CYCLES)
    drains_before = len(watch.drains)
    outcomes = {enc.ST_OK: 0, enc.ST_FULL: 0}
    for victim in victims:
        await delete(victim)
        pushed = e.harness.cycle
        key, rsp = await insert("alternate")
        outcomes[rsp.status] += 1
        if rsp.status == enc.ST_FULL:
            # drains after the response can have emptied stash entries since
            places = way_places(backdoor)
            outside = sum(1 for k in keys.installed if k not in places)
            later = sum(1 for cycle, _ in watch.drains if cycle >= pushed)
            assert outside + later >= STASH_ENTRIES, f"StFull with {outside} keys outside the ways"
    drained_alternating = len(watch.drains) - drains_before
    await e.harness.cycles(DRAIN_WAIT)
    check_at_rest(backdoor, keys)

    stop["now"] = True
    for feeder in feeders:
        await feeder
    await e.finish(read_back=False)
    watch.running = False
    await watcher

    # every frame against the state of its key when it was sent
    hits = misses = stash_hits = deleted_misses = 0
    stash_keys = {key for _, key in watch.drains}
    deleted = set(keys.deleted)
    for port in PORTS:
        frames = e.sinks[port].frames
        assert len(frames) == len(keys.sent[port]), \
            f"lane {port}: {len(frames)} frames for {len(keys.sent[port])} sent"
        for frame, (key, want) in zip(frames, keys.sent[port]):
            got = frame.user["egress_port"]
            expect = port if want is None else want
            assert got == expect, f"lane {port} key {key.hex()}: egress port {got}, expected {expect}"
            hits += want is not None
            misses += want is None
            stash_hits += want is not None and key in stash_keys
            deleted_misses += want is None and key in deleted

    over = [t for t in timings if t[1] > INSERT_BOUND]
    late = [t for t in timings if t[2] is not None and t[2] >= INSERT_BOUND]
    near = lookups.near(watch.drains)
    result = {"exact_depth": e.params["EXACT_DEPTH"], "first_full": first_full, "second_full": second_full,
              "refill_margin": REFILL_MARGIN, "inserts": len(timings),
              "max_insert_cycles": max(t[1] for t in timings),
              "max_first_seen_read": max(t[3] for t in timings), "limit": INSERT_BOUND,
              "drains_after_deletes": drained_after_deletes, "drains_alternating": drained_alternating,
              "alternate_ok": outcomes[enc.ST_OK], "alternate_full": outcomes[enc.ST_FULL],
              "lookups_at_drains": near, "hits": hits, "misses": misses, "deleted_key_misses": deleted_misses,
              "drained_key_hits": stash_hits}
    dut._log.info("exact stash drain: %s", result)
    record_result("exact_stash_drain", result)
    assert not over, f"{len(over)} inserts answered after {INSERT_BOUND} cycles: {over[:4]}"
    assert not late, f"{len(late)} inserts not visible to a read {INSERT_BOUND} cycles after the push"
    assert second_full >= first_full - REFILL_MARGIN, \
        f"refill reached {second_full} keys, first StFull was at {first_full}"
    assert drained_alternating > 0, "no stash key drained between alternating commands"
    assert near > 0, "no lookup of a stash key in the cycle of its drain"
    assert deleted_misses and stash_hits, "traffic did not cover deleted keys and drained keys"


def l4_checksums(frame):
    """(outer UDP, inner L4) checksum fields of a VXLAN frame."""
    _, outer_udp, _, _, inner_l4 = vxlan_checksums.layers(Ether(frame))
    return outer_udp.chksum, inner_l4.chksum


@cocotb.skipif(STAGES_BUILT < 2, reason="the program uses two stages")
@cocotb.test()
async def vxlan_checksum_rewrites(dut):
    """Outer, inner and checksum fields rewritten in one stage or two, over IPv4 with and without
    options and IPv6; every egress frame equals scapy's rebuild with all checksums recomputed.
    """
    e = await case_program(dut, "vxlan_checksums", count=480)
    seen = {}
    zero_kept = [0, 0]
    zero_sent_ffff = [0, 0]
    tcp_zero = 0
    ipv6 = options = 0
    for port in PORTS:
        sent = [i for i in e.model.egress[port] if e.model.packets[i].egress.sent]
        frames = e.sinks[port].frames
        assert len(frames) == len(sent), f"lane {port}: {len(frames)} frames, model sent {len(sent)}"
        for pkt_id, frame in zip(sent, frames):
            original = e.model.packets[pkt_id].frame
            want = vxlan_checksums.expected(original)
            assert frame.data == want, (f"lane {port} packet {pkt_id}: egress differs from scapy's rebuild\n"
                                        f"  got  {frame.data.hex()}\n  want {want.hex()}")
            _, problems = dissect.check_frame(frame.data)
            mode = vxlan_checksums.mode_of(original)
            seen[mode] = seen.get(mode, 0) + 1
            packet = Ether(original)
            ipv6 += IPv6 in packet
            options += IP in packet and packet[IP].ihl > 5
            before = l4_checksums(original)
            after = l4_checksums(frame.data)
            zeroed = {vxlan_checksums.MODE_ZERO_OUTER_UDP: 0, vxlan_checksums.MODE_ZERO_INNER_UDP: 1}.get(mode)
            for level in (0, 1):
                udp = level == 0 or isinstance(vxlan_checksums.layers(packet)[4], UDP)
                if level == zeroed:
                    continue
                if udp and before[level] == 0:
                    assert after[level] == 0, f"packet {pkt_id}: zero UDP checksum of level {level} changed"
                    zero_kept[level] += 1
                elif vxlan_checksums.fresh_checksum(frame.data, level) == 0:
                    if udp:
                        assert after[level] == 0xFFFF, f"packet {pkt_id}: computed zero sent as {after[level]:#x}"
                        zero_sent_ffff[level] += 1
                    else:
                        assert after[level] == 0, f"packet {pkt_id}: TCP zero sent as {after[level]:#x}"
                        tcp_zero += 1
            if mode == vxlan_checksums.MODE_ZERO_OUTER_UDP:
                assert after[0] == 0, f"packet {pkt_id}: outer UDP checksum set to zero came out {after[0]:#x}"
            if mode == vxlan_checksums.MODE_ZERO_INNER_UDP:
                assert after[1] == 0, f"packet {pkt_id}: inner UDP checksum set to zero came out {after[1]:#x}"
            assert not problems, f"packet {pkt_id}: scapy: {problems}"
    dut._log.info("modes %s, zero UDP kept %s, computed zero sent as 0xFFFF %s, TCP zero %d, "
                  "IPv6 outer %d, IPv4 options %d", seen, zero_kept, zero_sent_ffff, tcp_zero, ipv6, options)
    assert set(seen) == set(vxlan_checksums.MODES), f"modes seen {sorted(seen)}"
    assert min(seen.values()) >= 10, f"modes seen {seen}"
    assert all(zero_kept) and all(zero_sent_ffff) and tcp_zero, "zero checksum rules not all exercised"
    assert ipv6 and options, "no IPv6 outer header or no IPv4 options"


# frames of each run of the checksum cases over unsent image bytes
UNSENT_FRAMES = 160


def l4_checks(original, data):
    """Problems of the TCP or UDP checksum of an egress frame, dissected by scapy."""
    packet = Ether(data)
    layer = unsent_checksums.l4_layer(packet)
    arrived = unsent_checksums.l4_layer(Ether(original))
    if layer is None or type(layer) is not type(arrived):
        return ["the TCP or UDP header of the arriving frame is missing"], None
    name = type(layer).__name__
    rebuilt = unsent_checksums.l4_rebuilt_checksum(packet)
    problems = []
    if layer.chksum != rebuilt:
        problems.append(f"{name} checksum {layer.chksum:#06x} does not verify, scapy computes {rebuilt:#06x}")
    if layer.chksum != arrived.chksum:
        problems.append(f"{name} checksum {layer.chksum:#06x}, the frame arrived with {arrived.chksum:#06x}")
    return problems, (name, IP in packet)


async def unsent_checksum_case(dut, absent_headers, seed):
    """Every stage writes a tail word that no sent header holds; every egress frame must be the
    arriving frame, its checksum verified by scapy, and equal to the model's."""
    e = Env(dut, WATCHDOG, seed=seed)
    await e.start()
    stages = e.params["NUM_STAGES"]
    await setups.load(e.lgs, unsent_checksums.program, stages, absent_headers)
    await e.lgs.wait_commit_done()
    rng = random.Random(seed)
    for port, frame in unsent_checksums.traffic(rng, UNSENT_FRAMES):
        e.sources[port].send(mac.good(frame), gap=rng.randrange(3))
    await e.scoreboard.drain()

    failures = []
    checked = not_verified = not_kept = changed = 0
    kinds = {}
    for port in PORTS:
        sent = [i for i in e.model.egress[port] if e.model.packets[i].egress.sent]
        frames = e.sinks[port].frames
        if len(frames) != len(sent):
            failures.append(f"lane {port}: {len(frames)} frames, model sent {len(sent)}")
        for pkt_id, frame in zip(sent, frames):
            original = e.model.packets[pkt_id].frame
            problems, kind = l4_checks(original, frame.data)
            checked += 1
            kinds[kind] = kinds.get(kind, 0) + 1
            not_verified += any("does not verify" in text for text in problems)
            not_kept += any("arrived with" in text for text in problems)
            if frame.data != original:
                changed += 1
                problems.append("bytes differ from the arriving frame")
            if problems and len(failures) < 10:
                failures.append(f"lane {port} packet {pkt_id}: " + "; ".join(problems))
    dut._log.info("%d stages, absent headers %s: %d egress frames by kind %s, %d with a TCP or UDP checksum "
                  "that does not verify, %d with one unlike the arriving frame's, %d changed", stages,
                  absent_headers, checked, kinds, not_verified, not_kept, changed)
    if not_verified or not_kept or changed:
        failures.insert(0, f"{not_verified} of {checked} egress frames with a TCP or UDP checksum that does not "
                           f"verify, {not_kept} unlike the arriving frame's, {changed} changed")
    try:
        await e.finish()
    except AssertionError as failure:
        failures.append(f"scoreboard: {str(failure)[:3000]}")
    if checked != UNSENT_FRAMES:
        failures.append(f"{checked} of {UNSENT_FRAMES} frames checked")
    if len(kinds) != 4:
        failures.append(f"egress frames by kind {kinds}, the traffic needs TCP and UDP over IPv4 and IPv6")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def checksums_over_unsent_bytes(dut):
    """Each stage sets one of W59 to W63, image bytes under a header that no parse entry marks
    valid; TCP and UDP checksums over IPv4 and IPv6 leave unchanged."""
    await unsent_checksum_case(dut, absent_headers=False, seed=71)


@cocotb.test()
async def checksums_over_absent_headers(dut):
    """Besides the tail words, stage 0 writes the image bytes of the L4 and IP headers that the
    frame does not have (the UDP bytes of a TCP frame inside its checksum region)."""
    await unsent_checksum_case(dut, absent_headers=True, seed=72)


ODD_FRAMES = 400


@cocotb.skipif(STAGES_BUILT < 2, reason="the program uses two stages")
@cocotb.test()
async def checksums_at_odd_offsets(dut):
    """Every header at an odd image byte, so that L4 words pair an odd image byte with the next
    one and several fields straddle two containers: rewrites of addresses, TTL and port, an
    L4 checksum written by an action, and a shim pushed or popped behind the L4 header. Every
    egress frame equals the rebuild of odd_checksums.expected, and scapy verifies each
    checksum that the deparser rules leave valid."""
    # a pushed or popped shim leaves the L4 checksum with the arriving pseudo-header length,
    # so the scoreboard's own scapy check is off and the case checks by mode
    e = Env(dut, WATCHDOG, seed=73, scapy_check=False)
    await e.start()
    await setups.load(e.lgs, odd_checksums.program)
    await e.lgs.wait_commit_done()
    rng = random.Random(73)
    for port, frame in odd_checksums.traffic(rng, ODD_FRAMES):
        e.sources[port].send(mac.good(frame), gap=rng.randrange(3))
    await e.scoreboard.drain()

    failures = []
    kinds = {}
    for port in PORTS:
        sent = [i for i in e.model.egress[port] if e.model.packets[i].egress.sent]
        frames = e.sinks[port].frames
        if len(frames) != len(sent):
            failures.append(f"lane {port}: {len(frames)} frames, model sent {len(sent)}")
        for pkt_id, frame in zip(sent, frames):
            original = e.model.packets[pkt_id].frame
            kind = odd_checksums.kind_of(original)
            kinds[kind] = kinds.get(kind, 0) + 1
            problems = []
            want = odd_checksums.expected(original)
            if frame.data != want:
                problems.append(f"egress differs from the rebuild\n  got  {frame.data.hex()}\n  want {want.hex()}")
            _, scapy_problems = dissect.check_frame(frame.data)
            if kind[0] in (odd_checksums.MODE_PUSH, odd_checksums.MODE_POP):
                scapy_problems = [text for text in scapy_problems if "IPv4" in text and "header" in text]
            problems += [f"scapy: {text}" for text in scapy_problems]
            if problems and len(failures) < 10:
                failures.append(f"lane {port} packet {pkt_id} {kind}: " + "; ".join(problems))
    dut._log.info("egress frames by (mode, protocol, IP version, checksum kind): %s", sorted(kinds.items()))
    try:
        await e.finish()
    except AssertionError as failure:
        failures.append(f"scoreboard: {str(failure)[:3000]}")
    if sum(kinds.values()) != ODD_FRAMES:
        failures.append(f"{sum(kinds.values())} of {ODD_FRAMES} frames checked")
    combos = {kind[:3] for kind in kinds}
    if len(combos) != 4 * len(odd_checksums.MODES):
        failures.append(f"(mode, protocol, IP version) seen {sorted(combos)}")
    csums = {(kind[1], kind[3]) for kind in kinds}
    for needed in ((17, "zero"), (17, "computes to zero"), (6, "computes to zero"), (17, "written over zero")):
        if needed not in csums:
            failures.append(f"no frame of (protocol, checksum kind) {needed}")
    assert not failures, "\n".join(failures)
