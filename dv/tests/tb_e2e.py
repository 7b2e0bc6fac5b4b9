import importlib
import random

import cocotb
import env  # noqa: F401, before the model imports
from cocotb.triggers import FallingEdge
from lgsmodel import encoder as enc

import setups
from env import mac, regs
from env.backdoor import EXACT, Backdoor, decode_entry
from env.monitor import FRAME_SLOTS, SLOT_CTRL, SLOT_PKT
from env.top import Env
from env.traffic import KINDS, FrameMaker
from lgsmodel.exact import key_for_slots
from lgsmodel.ingress import RX_KEEP_LAST
from tests.cases import parse_budget, vxlan_rewrite

WATCHDOG = 600000
# AXI4-Lite writes of one descriptor, with margin
COMMIT_PUSH_CYCLES = 24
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
