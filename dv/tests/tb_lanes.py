import cocotb
import env  # noqa: F401, before the model imports
from lgsmodel import encoder as enc
from lgsmodel import phv as P
from lgsmodel import stage as S

import setups
from env import mac
from env.monitor import FRAME_SLOTS, SLOT_PKT
from env.top import Env
from env.traffic import FrameMaker
from tests.cases import basic_graph as graph

WATCHDOG = 200000
PORT = 2
FRAME_BYTES = 64
# idle cycles after a drained run, so that every frame of a case finds the pipeline empty
QUIET_CYCLES = 64

# actions of stage 0, chosen by TCAM on the IPv4 destination 10.0.<subnet>.0/24
ACT_PUSH_VLAN = 1
ACT_PUSH_IPV6 = 2
ACT_DROP = 3
DROP_SUBNET = 3
# A 64-byte IPv4/TCP frame leaves as 54 header bytes and 10 payload bytes in two beats. Two
# pushed VLAN tags make it 72 bytes (three beats) and a pushed IPv6 header 104 (four beats).
SHAPES = {2: (0, setups.ACT_NOP), 3: (1, ACT_PUSH_VLAN), 4: (2, ACT_PUSH_IPV6)}

# EOP of the second frame after the first one's, and the burst of the lane case
SPACINGS = (2, 3, 4, 5)
BURST_SENT = 20
BURST_DROPPED_AT = 10

# parser output to deparser slot_i, per stage, and deparser slot_i to first beat of an idle lane
STAGE_CYCLES = 16
SLOT_TO_BEAT = 13


def lane_program(fw, stages):
    fw.xbar_select(0, setups.five_tuple_select())
    fw.stage_policy(0, default_action=setups.ACT_NOP)
    fw.action_word(0, ACT_PUSH_VLAN, S.action_word(hdr_set=1 << graph.hid("vlan0") | 1 << graph.hid("vlan1")))
    fw.action_word(0, ACT_PUSH_IPV6, S.action_word(hdr_set=1 << graph.hid("ipv6")))
    fw.action_word(0, ACT_DROP, S.action_word([S.op(S.ALU_OR, P.B(P.B_EGRESS_FLAGS), src=P.FLAG_DROP)]))


def subnet_key(subnet):
    """TCAM value and mask of 10.0.<subnet>.0/24, the destination in key bits [63:32]."""
    return (0x0A000000 | subnet << 8) << 32, 0xFFFFFF00 << 32


def lane_schedule(slots, beats, stages):
    """First-beat and last-beat cycles of the frames of one lane with tready high, as the sink
    sees them, from the cycles of their parser slots. beats[n] is 0 for a frame that is not sent,
    whose first-beat cycle is its retire cycle. Also returns the frames held one cycle by the row
    memory's port.

    Every cycle here is one later than in the deparser, where a beat is loaded into the output
    register a cycle ahead of the port and a header row is written a cycle ahead of the first beat
    of an idle lane.
    """
    rows = [slot + STAGE_CYCLES * stages + SLOT_TO_BEAT for slot in slots]
    starts, ends, delayed = [], [], []
    last = None
    hold = 0
    for number, (row, count) in enumerate(zip(rows, beats)):
        start = (row if last is None else max(last + 1, row)) + hold
        hold = 0
        if count <= 1 and hold_next(rows, number, start, last):
            hold = 1
            delayed.append(number + 1)
        last = start + max(count, 1) - 1
        starts.append(start)
        ends.append(last)
    return starts, ends, delayed


def hold_next(rows, number, start, last):
    """Whether a frame that ends in its start cycle would hold up the next one: it starts from the
    row memory, the next row is still in the memory and another row is written in that cycle."""
    if last is None or rows[number] >= last or number + 1 == len(rows):
        return False
    following = rows[number + 1]
    # a next row written in the start cycle itself is a case the rule leaves open
    assert following != start, f"frame {number + 1}: row written in the start cycle of frame {number}"
    return following < start and start in rows[number + 2:]


async def bring_up(dut, seed):
    # The pushed headers hold zero bytes, which scapy cannot dissect, so every egress frame is
    # checked against the model alone.
    e = Env(dut, WATCHDOG, seed=seed, scapy_check=False)
    await e.start()
    await setups.load(e.lgs, setups.parse_graph)
    await setups.load(e.lgs, lane_program, e.params["NUM_STAGES"])
    assert await e.lgs.commit() == 1
    await e.lgs.wait_commit_done()
    entries = [(subnet, action) for subnet, action in SHAPES.values() if action != setups.ACT_NOP]
    for index, (subnet, action) in enumerate(entries + [(DROP_SUBNET, ACT_DROP)]):
        value, mask = subnet_key(subnet)
        assert await e.lgs.tcam_write(0, index, value, mask, action) == enc.ST_OK
    return e


class Lane:
    """One port's ingress, parser output and egress, run a group of frames at a time."""

    def __init__(self, e, seed):
        self.e = e
        self.maker = FrameMaker(seed)
        self.host = 0
        self.failures = []
        self.stages = e.params["NUM_STAGES"]

    def frame(self, subnet):
        self.host = self.host % 250 + 1
        return self.maker.sized(FRAME_BYTES, proto="tcp", dst=f"10.0.{subnet}.{self.host}")

    async def run(self, subnets, gaps):
        """Send frames back to back with the given idle cycles after each, wait until the
        block is empty, and return the EOP cycles, the parser slots and the egress frames."""
        e = self.e
        source, sink, monitor = e.sources[PORT], e.sinks[PORT], e.monitor
        marks = len(source.eop_cycles), len(monitor.slots), len(sink.frames)
        for subnet, gap in zip(subnets, gaps):
            source.send(mac.good(self.frame(subnet)), gap=gap)
        await e.scoreboard.drain()
        await e.harness.cycles(QUIET_CYCLES)
        eops = source.eop_cycles[marks[0]:]
        slots = [slot for slot in monitor.slots[marks[1]:] if slot.kind in FRAME_SLOTS and slot.port == PORT]
        frames = sink.frames[marks[2]:]
        assert len(eops) == len(subnets), f"{len(eops)} of {len(subnets)} frames accepted"
        assert len(slots) == len(subnets), f"{len(slots)} parser slots for {len(subnets)} frames"
        assert all(slot.kind == SLOT_PKT for slot in slots), f"slot kinds {[slot.kind for slot in slots]}"
        return eops, slots, frames

    def check_beats(self, frames, beats, name):
        for frame in frames:
            if frame.beats != beats:
                self.failures.append(f"{name}: a frame left as {frame.beats} beats, not {beats}")

    def check_schedule(self, slots, beats, frames, name):
        """Compare the first and last beat of every sent frame with the lane rule, and return
        the frames that the row memory's port holds up."""
        starts, ends, delayed = lane_schedule([slot.cycle for slot in slots], beats, self.stages)
        expected = [(start, end) for start, end, count in zip(starts, ends, beats) if count]
        for number, (frame, (start, end)) in enumerate(zip(frames, expected)):
            if (frame.sof_cycle, frame.eop_cycle) != (start, end):
                self.failures.append(f"{name}: sent frame {number} in cycles {frame.sof_cycle} to {frame.eop_cycle}, "
                                     f"expected {start} to {end}")
        return delayed

    async def lone(self, beats):
        """EOP to first beat, and parser slot to first beat, of a lone frame on an idle lane."""
        subnet = SHAPES[beats][0]
        latencies = set()
        offsets = set()
        for _ in range(2):
            eops, slots, frames = await self.run([subnet], [0])
            assert len(frames) == 1, f"lone {beats}-beat frame: {len(frames)} egress frames"
            self.check_beats(frames, beats, f"lone {beats}-beat frame")
            latencies.add(frames[0].sof_cycle - eops[0])
            offsets.add(frames[0].sof_cycle - slots[0].cycle)
        assert len(latencies) == 1 and len(offsets) == 1, \
            f"lone {beats}-beat frames: latencies {latencies}, slot to first beat {offsets}"
        latency, offset = latencies.pop(), offsets.pop()
        idle = STAGE_CYCLES * self.stages + SLOT_TO_BEAT
        if offset != idle:
            self.failures.append(f"lone {beats}-beat frame: parser slot to first beat {offset}, expected {idle}")
        return latency, offset


@cocotb.test()
async def frame_pairs(dut):
    """Two frames of one shape on one port, the second's EOP 2 to 5 cycles after the first's:
    the second frame's first beat comes max(EOP spacing, beats of the first frame) cycles after
    the first frame's first beat.

    The second frame's header row is written in the cycle in which an idle lane would send its
    first beat, so spacings of one and two cycles less than the beats of the first frame put it
    in the last beat of that frame or one cycle before.

    The path from the accepted EOP to the deparser has no wait for the second frame when the
    EOPs are 3 or more cycles apart, so its slot leaves the parser exactly that many cycles
    after the first one's. At 2 cycles it may wait one cycle for the first frame's release read
    of the reorder store, or for the rule that pops a port at most every other cycle, so there
    the bound is one cycle wider. Both frames are also checked against the lane rule from their
    parser slots. Every frame has two beats or more and is sent, so the row memory's port never
    holds up a frame here.
    """
    e = await bring_up(dut, 51)
    lane = Lane(e, 51)
    lone = {beats: await lane.lone(beats) for beats in SHAPES}
    for beats, (latency, offset) in lone.items():
        dut._log.info("lone %d-beat frame: EOP to first beat %d cycles, parser slot to first beat %d",
                      beats, latency, offset)

    rows = []
    for beats, (subnet, _) in SHAPES.items():
        latency, offset = lone[beats]
        for spacing in SPACINGS:
            eops, slots, frames = await lane.run([subnet, subnet], [spacing - 2, 0])
            name = f"{beats}-beat frames {spacing} cycles apart"
            assert eops[1] - eops[0] == spacing, f"{name}: EOPs {eops}"
            assert len(frames) == 2, f"{name}: {len(frames)} egress frames"
            lane.check_beats(frames, beats, name)
            first, second = frames[0].sof_cycle, frames[1].sof_cycle
            seen = second - first
            slot_spacing = slots[1].cycle - slots[0].cycle
            expected = max(spacing, beats)
            rows.append((beats, spacing, first - eops[0], second - eops[1], first, second, expected, seen,
                         slot_spacing))
            if first - eops[0] != latency:
                lane.failures.append(f"{name}: first frame {first - eops[0]} cycles from EOP to first beat, "
                                     f"alone {latency}")
            if spacing > 2 and seen != expected:
                lane.failures.append(f"{name}: first beats in cycles {first} and {second}, {seen} apart, "
                                     f"expected {expected}")
            if spacing == 2 and not expected <= seen <= max(3, beats):
                lane.failures.append(f"{name}: first beats in cycles {first} and {second}, {seen} apart, "
                                     f"expected {expected} to {max(3, beats)}")
            delayed = lane.check_schedule(slots, [beats, beats], frames, name)
            assert not delayed, f"{name}: frames {delayed} held by the row memory"

    await e.finish()
    dut._log.info("beats spacing | first frame EOP to beat | second frame EOP to beat | first beats "
                  "| expected apart | seen apart | slots apart")
    for row in rows:
        dut._log.info("%d %d | %d | %d | %d %d | %d | %d | %d", *row)
    assert not lane.failures, "\n".join(lane.failures)


@cocotb.test()
async def burst_with_drop(dut):
    """One port sends 21 two-beat frames back to back, the eleventh dropped by an action and the
    others pushed to three beats. After the first frame the lane sends the frames in order with
    no idle cycle between them, except that the dropped frame takes one cycle of the lane, and one
    more when the row memory's port holds up the frame after it.

    Every frame is checked against the lane rule from its parser slot. The frames arrive faster
    than the lane sends them, so the dropped frame starts from the row memory with the next row
    already there, and the parser slot cycles decide whether another row is written in the cycle
    it is retired.
    """
    e = await bring_up(dut, 52)
    lane = Lane(e, 52)
    latency, offset = await lane.lone(3)
    dut._log.info("lone 3-beat frame: EOP to first beat %d cycles, parser slot to first beat %d",
                  latency, offset)

    push = SHAPES[3][0]
    subnets = [push] * BURST_DROPPED_AT + [DROP_SUBNET] + [push] * (BURST_SENT - BURST_DROPPED_AT)
    eops, slots, frames = await lane.run(subnets, [0] * len(subnets))
    assert len(frames) == BURST_SENT, f"{len(frames)} egress frames, {BURST_SENT} sent"
    lane.check_beats(frames, 3, "burst")
    slots_sent = slots[:BURST_DROPPED_AT] + slots[BURST_DROPPED_AT + 1:]
    stamps = [frame.user["ts_ingress"] for frame in frames]
    if stamps != [slot.ts_ingress for slot in slots_sent]:
        lane.failures.append(f"egress order {stamps}, parser order {[slot.ts_ingress for slot in slots_sent]}")
    if slots[BURST_DROPPED_AT].ts_ingress in stamps:
        lane.failures.append("the dropped frame was sent")

    if frames[0].sof_cycle - eops[0] != latency:
        lane.failures.append(f"first frame {frames[0].sof_cycle - eops[0]} cycles from EOP to first beat, "
                             f"alone {latency}")
    beats = [3] * len(subnets)
    beats[BURST_DROPPED_AT] = 0
    delayed = lane.check_schedule(slots, beats, frames, "burst")
    assert delayed in ([], [BURST_DROPPED_AT + 1]), f"frames {delayed} held by the row memory"
    held = bool(delayed)

    # the conditions of the row memory's port, from the parser slots and the lane rule
    rows = [slot.cycle + STAGE_CYCLES * lane.stages + SLOT_TO_BEAT for slot in slots]
    starts, ends, _ = lane_schedule([slot.cycle for slot in slots], beats, lane.stages)
    retire = starts[BURST_DROPPED_AT]
    assert rows[BURST_DROPPED_AT] < ends[BURST_DROPPED_AT - 1], "the dropped frame does not start from the row memory"
    assert rows[BURST_DROPPED_AT + 1] < retire, "the row after the dropped frame is not in the row memory"
    written = [number for number, row in enumerate(rows) if row == retire]
    expected_idle = [0] * (BURST_SENT - 1)
    expected_idle[BURST_DROPPED_AT - 1] = 1 + held
    idle = [frame.sof_cycle - before.eop_cycle - 1 for before, frame in zip(frames, frames[1:])]
    if idle != expected_idle:
        lane.failures.append(f"idle cycles between sent frames {idle}, expected {expected_idle}")

    await e.finish()
    dut._log.info("parser slots apart: %s", [b.cycle - a.cycle for a, b in zip(slots, slots[1:])])
    dut._log.info("dropped frame retired in cycle %d, rows of frames %s written then, next frame held: %s",
                  retire, written, held)
    dut._log.info("idle cycles between sent frames: %s, expected %s", idle, expected_idle)
    assert not lane.failures, "\n".join(lane.failures)
