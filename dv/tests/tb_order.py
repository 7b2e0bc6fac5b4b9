import math
import random

import cocotb
import env  # noqa: F401, before the model imports
from lgsmodel import phv as P
from lgsmodel import stage as S
from lgsmodel.parser import parse
from scapy.layers.l2 import Ether

import setups
from common import record_result
from env import mac, regs
from env.monitor import FRAME_SLOTS, SLOT_CTRL, SLOT_DROP, SLOT_PKT, SLOT_PUNT, SLOT_SCRUB
from env.top import Env
from env.traffic import KINDS, BadHeaderMaker, FrameMaker
from tests.cases import basic_graph as graph

CPU_PORT = 12
STORE_DEPTH = 64
SEQUENCE_MODULO = 256
PARSE_BUDGET = 32

# probe headers: one parse step per two-byte word, in three states that differ in their error
# policy only
WORD_MORE = 0xAAAA
WORD_LAST = 0xACCE
WORD_UNKNOWN = 0x5555
PROBE_DROP, PROBE_CPU, PROBE_CONTINUE = 40, 41, 42
PROBES = {0x88B6: (PROBE_DROP, P.POLICY_DROP), 0x88B7: (PROBE_CPU, P.POLICY_CPU),
          0x88B9: (PROBE_CONTINUE, P.POLICY_CONTINUE)}
PROBE_TYPES = tuple(PROBES)
DROP_PROBE = 0x88B6
CPU_PROBE = 0x88B7
CONTINUE_PROBE = 0x88B9

# 100 Gb/s at 600 MHz, and the preamble, start and gap bytes of each frame on the line
LINE_BYTES_PER_CYCLE = 100e9 / 8 / 600e6
LINE_OVERHEAD = 20
BEAT_BYTES = 32

# the parser admits a port at most once in three cycles
ADMIT_CYCLES = 3

ACT_QUEUE9 = setups.ACT_QUEUE9
TCAM_INDEX = 3

SLOT_NAMES = {SLOT_PKT: "packet", SLOT_DROP: "drop token", SLOT_PUNT: "punt"}


def order_graph(fw, last_shift=2, drop_probe_policy=P.POLICY_DROP):
    """The basic graph behind three probe headers, with IPv4 errors punted to the CPU port.

    Stack overflows of VLAN and MPLS and a cut TCP header become drop tokens, a low IHL, a
    length mismatch and a non-IPv4 header behind the IPv4 type become punts.
    """
    eth = dict(run_len=14, run_dst=graph.IMAGE["eth"][0], marks=[graph.hid("eth")], shift=14)
    index = 0
    for ethertype, (state, _) in PROBES.items():
        fw.parser_entry(index, value_state=graph.ETH, value_la=ethertype << 16, mask_la=0xFFFF_0000,
                        next_state=state, next_off0=0, next_off1=2, **eth)
        index += 1
    index += graph.program(fw, cpu_port=CPU_PORT, first_entry=index)
    for state, policy in PROBES.values():
        fw.parser_entry(index, value_state=state, value_la=WORD_MORE << 16, mask_la=0xFFFF_0000,
                        next_state=state, next_off0=0, next_off1=2, shift=2)
        fw.parser_entry(index + 1, value_state=state, value_la=WORD_LAST << 16, mask_la=0xFFFF_0000,
                        accept=1, shift=last_shift)
        fw.parser_policy(state, drop_probe_policy if state == PROBE_DROP else policy)
        index += 2
    fw.parser_policy(graph.IPV4, P.POLICY_CPU)
    assert index <= 128


def second_graph(fw):
    """The order graph as the second configuration of the commit case: an accepted probe skips
    two more bytes, and the drop probe punts its errors."""
    order_graph(fw, last_shift=4, drop_probe_policy=P.POLICY_CPU)


def marked_program(fw, stages, queue):
    """Every stage counts every packet, and stage 0 also sets the egress queue."""
    setups.busy_program(fw, stages)
    fw.action_word(0, setups.ACT_COUNT, S.action_word(
        [S.op(S.ALU_ADD, P.H(20), src=1), S.op(S.ALU_SET, P.B(P.B_EGRESS_QUEUE), width=4, src=queue)],
        cntmtr=S.cntmtr_ctl(cnt_index=S.index_sel(S.IDX_ACTION_DATA))))


def control_program(fw, stages):
    """Stage 0 counts every packet in a register, a second register and a counter; a TCAM hit
    in stage 1 sets queue 9 in place of the count."""
    setups.busy_program(fw, stages)
    setups.register_program(fw)
    if stages > 1:
        fw.action_word(1, ACT_QUEUE9, S.action_word([S.op(S.ALU_SET, P.B(P.B_EGRESS_QUEUE), width=4, src=9)]))


async def bring_up(dut, seed, watchdog, program, *args):
    e = Env(dut, watchdog, seed=seed)
    await e.start()
    await setups.load(e.lgs, order_graph)
    await setups.load(e.lgs, program, e.params["NUM_STAGES"], *args)
    assert await e.lgs.commit() == 1
    await e.lgs.wait_commit_done()
    return e


# traffic

class Frames:
    """Frames of every parse outcome, with random lengths."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.maker = FrameMaker(seed)
        self.bad = BadHeaderMaker(seed + 1)

    def length(self, short=0.85):
        draw = self.rng.random()
        if draw < short:
            return self.rng.randrange(60, 101)
        if draw < short + (1 - short) * 0.8:
            return self.rng.randrange(101, 513)
        return self.rng.randrange(513, 1519)

    def probe(self, ethertype, words, length=None):
        head = bytes(Ether(**graph.MAC, type=ethertype)) + b"".join(w.to_bytes(2, "big") for w in words)
        length = max(length or self.length(), len(head) + 4, 60)
        return head + self.rng.randbytes(length - len(head))

    def accepted(self, steps, ethertype=None, length=None):
        """A probe frame accepted on step `steps` (2 or more)."""
        ethertype = ethertype or self.rng.choice(PROBE_TYPES)
        return self.probe(ethertype, [WORD_MORE] * (steps - 2) + [WORD_LAST], length)

    def budget(self, ethertype=None, length=None):
        """A probe frame whose 32nd step does not accept."""
        ethertype = ethertype or self.rng.choice(PROBE_TYPES)
        return self.probe(ethertype, [WORD_MORE] * PARSE_BUDGET + [WORD_LAST], length)

    def missed(self, steps, ethertype=None, length=None):
        """A probe frame whose step `steps` finds no entry."""
        ethertype = ethertype or self.rng.choice(PROBE_TYPES)
        return self.probe(ethertype, [WORD_MORE] * (steps - 2) + [WORD_UNKNOWN], length)

    def basic(self, length=None):
        """A well-formed frame of the basic graph, of one to seven parse steps."""
        kind = self.rng.choice(KINDS)
        length = length or self.length()
        frame = self.maker.make(kind, payload=b"")
        if kind != "vxlan" and len(frame) < length:
            frame = self.maker.make(kind, payload=self.rng.randbytes(length - len(frame)))
        return frame

    def bad_header(self):
        macs = (graph.MAC["src"], graph.MAC["dst"])
        return self.rng.choice([
            lambda: self.bad.ihl_low(macs, vlan=self.rng.random() < 0.5),
            lambda: self.bad.length_mismatch(macs),
            lambda: self.bad.vlan_deep(macs),
            lambda: self.bad.mpls_deep(macs),
            lambda: self.bad.not_ipv4(macs),
            lambda: self.bad.tcp_cut(macs),
        ])()

    def mixed(self, budget=0.03):
        """One frame of the mixed traffic."""
        draw = self.rng.random()
        if draw < budget:
            return self.budget()
        draw = (draw - budget) / (1 - budget)
        if draw < 0.45:
            return self.basic()
        if draw < 0.75:
            return self.accepted(self.rng.randint(2, 8))
        if draw < 0.87:
            return self.missed(self.rng.randint(2, 8))
        return self.bad_header()


class Pacer:
    """Start cycles of the frames of one port at line rate, plus the idle cycles asked for."""

    def __init__(self):
        self.clock = 0.0

    def gap(self, frame, idle=0, line=True):
        beats = -(-len(frame) // BEAT_BYTES)
        start = math.ceil(self.clock)
        span = (len(frame) + LINE_OVERHEAD) / LINE_BYTES_PER_CYCLE if line else beats
        self.clock += span + idle
        return max(0, math.ceil(self.clock) - start - beats)


class Sender:
    """The frames sent on each port, in order, for the order checks."""

    def __init__(self, e):
        self.e = e
        self.sent = [[] for _ in range(4)]
        self.pacers = [Pacer() for _ in range(4)]

    def send(self, port, frame, idle=0, line=True, gap=None):
        gap = self.pacers[port].gap(frame, idle, line) if gap is None else gap
        self.e.sources[port].send(mac.good(frame), gap=gap)
        self.sent[port].append(frame)


def send_burst(sender, frames, port, head_type, count, rest):
    """A budget-exhausting head frame, then `count` probe frames of 64 bytes at the admission
    rate of one port, mostly of eight steps, then `rest` idle cycles."""
    sender.send(port, frames.budget(head_type, length=96), gap=0)
    for k in range(count):
        frame = frames.accepted(8, CONTINUE_PROBE, length=64) if k % 4 else frames.accepted(
            frames.rng.randint(2, 7), length=64)
        sender.send(port, frame, gap=rest if k == count - 1 else ADMIT_CYCLES - 2)


def random_idle(rng):
    return 0 if rng.random() < 0.7 else rng.randrange(1, 9)


# checks

async def finish(e):
    """The checks of Env.finish, with the errors returned rather than raised."""
    scoreboard = e.scoreboard
    await scoreboard.drain()
    scoreboard.check_accounting()
    try:
        await scoreboard.read_back_state(e.lgs)
    except AssertionError as failure:
        scoreboard.error(f"state read back: {failure}")
    rx, perr, tx = await scoreboard.check_counters(e.lgs)
    scoreboard.check_sinks()
    return rx, perr, tx


def in_flight_peak(slots):
    """Most frames of one port admitted and not yet released, with the cycle of the peak."""
    events = sorted([(slot.ts_ingress, 1) for slot in slots] + [(slot.ts_pipe, -1) for slot in slots])
    count = peak = 0
    at = None
    for stamp, step in events:
        count += step
        if count > peak:
            peak, at = count, stamp
    return peak, at


def order_check(e, sender, configs):
    """Pipeline order and egress order against the ordering rules; returns (figures, failures).

    configs maps an epoch bit to the model's parser configuration of that epoch, which gives
    the kind of slot that each frame must leave the parser as.
    """
    failures = []
    slots = e.monitor.slots
    frames = [slot for slot in slots if slot.kind in FRAME_SLOTS]

    # one pipeline order, time stamps rising
    offsets = sorted({slot.cycle - slot.ts_pipe for slot in slots})
    if len(offsets) != 1:
        failures.append(f"ts_pipe runs apart from the slot cycles by {offsets}")
    for before, after in zip(slots, slots[1:]):
        if after.ts_pipe <= before.ts_pipe:
            failures.append(f"cycle {after.cycle}: ts_pipe {after.ts_pipe} after {before.ts_pipe}")
            break

    # never one port in consecutive cycles
    last = {}
    twice = []
    for slot in frames:
        if last.get(slot.port) == slot.cycle - 1:
            twice.append((slot.cycle, slot.port))
        last[slot.port] = slot.cycle
    if twice:
        failures.append(f"{len(twice)} releases of a port in the cycle after its previous one, first in cycle "
                        f"{twice[0][0]} on port {twice[0][1]}")

    figures = {"slots": len(slots), "control_slots": sum(1 for s in slots if s.kind == SLOT_CTRL),
               "scrub_slots": sum(1 for s in slots if s.kind == SLOT_SCRUB), "ports": {}}
    for port in range(4):
        mine = [slot for slot in frames if slot.port == port]
        want = sender.sent[port]
        kinds = {SLOT_PKT: 0, SLOT_DROP: 0, SLOT_PUNT: 0}
        wrong = []
        for seq, (slot, frame) in enumerate(zip(mine, want)):
            kinds[slot.kind] = kinds.get(slot.kind, 0) + 1
            expected = parse(configs[slot.epoch & 1], frame, port).kind
            if slot.frame_len != len(frame) or slot.kind != expected:
                wrong.append(f"cycle {slot.cycle}, sequence number {seq % SEQUENCE_MODULO} (frame {seq}): "
                             f"{SLOT_NAMES.get(slot.kind, slot.kind)} of {slot.frame_len} bytes, sent as "
                             f"{SLOT_NAMES[expected]} of {len(frame)} bytes")
            if seq and not slot.ts_ingress > mine[seq - 1].ts_ingress:
                wrong.append(f"cycle {slot.cycle}, sequence number {seq % SEQUENCE_MODULO} (frame {seq}): "
                             f"ts_ingress {slot.ts_ingress} after {mine[seq - 1].ts_ingress}")
        if wrong:
            failures.append(f"port {port}: {len(wrong)} slots out of the port's order, first at {wrong[0]}")
        if len(mine) != len(want):
            failures.append(f"port {port}: {len(mine)} frame slots for {len(want)} frames sent")
        peak, at = in_flight_peak(mine)
        if peak > STORE_DEPTH:
            failures.append(f"port {port}: {peak} frames in flight at ts {at}, above the store depth {STORE_DEPTH}")

        # egress order is the release order of the frames that the model sends
        stamps = [frame.user["ts_ingress"] for frame in e.sinks[port].frames]
        released = [e.model.packets[i].ts_ingress for i in e.model.egress[port] if e.model.packets[i].egress.sent]
        if stamps != released:
            first = next((k for k, (a, b) in enumerate(zip(stamps, released)) if a != b),
                         min(len(stamps), len(released)))
            failures.append(f"lane {port}: egress frame {first} of {len(stamps)} differs from the release order "
                            f"of the {len(released)} frames the model sends")
        punts_out = sum(1 for frame in e.sinks[port].frames if frame.user["egress_port"] == CPU_PORT)
        if punts_out != kinds[SLOT_PUNT]:
            failures.append(f"lane {port}: {punts_out} frames to the CPU port for {kinds[SLOT_PUNT]} punts")
        figures["ports"][port] = {"frames": len(want), "packets": kinds[SLOT_PKT], "drop_tokens": kinds[SLOT_DROP],
                                  "punts": kinds[SLOT_PUNT], "in_flight_peak": peak,
                                  "sequence_wraps": len(mine) // SEQUENCE_MODULO}
    return figures, failures


def step_counts(config, sender):
    counts = {}
    for port, frames in enumerate(sender.sent):
        for frame in frames:
            result = parse(config, frame, port)
            key = "budget" if result.perr == P.PERR_BUDGET else result.steps
            counts[key] = counts.get(key, 0) + 1
    return {str(k): v for k, v in sorted(counts.items(), key=lambda item: str(item[0]))}


def report(e, name, figures, failures, started):
    figures["cycles"] = e.harness.cycle - started
    e.dut._log.info("%s: %s", name, figures)
    record_result(f"order_{name}_{e.params['NUM_STAGES']}_stages", figures)
    failures = list(e.scoreboard.errors[:10]) + failures
    assert not failures, "\n".join(failures)


# cases

MIXED_FRAMES = 1500


@cocotb.test()
async def mixed_line_rate(dut):
    """Four ports at line rate with frames of every parse outcome and random lengths and gaps:
    each port's frames leave the parser in their arrival order, one port never twice in a row,
    and the egress, drops, punts and counters match the model."""
    e = await bring_up(dut, 41, 400000, setups.busy_program)
    rng = random.Random(41)
    frames = Frames(41)
    sender = Sender(e)
    config = e.model.config.parser(1)
    started = e.harness.cycle
    for _ in range(MIXED_FRAMES):
        for port in range(4):
            sender.send(port, frames.mixed(), idle=random_idle(rng))
    rx, perr, tx = await finish(e)
    figures, failures = order_check(e, sender, {1: config})
    figures.update(steps=step_counts(config, sender), budget_errors=perr[P.PERR_BUDGET],
                   tx_drops=sum(tx.values()), rx_drops=sum(rx.values()))
    report(e, "mixed_line_rate", figures, failures, started)


# port 0 bursts at the parser's admission rate for one port, a budget frame at the head of each
# burst, while ports 1 to 3 send eight-step frames at line rate
WRAP_BURSTS = 8
WRAP_BURST_FRAMES = 80
WRAP_REST_CYCLES = 500
WRAP_NEIGHBOUR_FRAMES = 1400
NEAR_DEPTH = STORE_DEPTH - 8


@cocotb.test()
async def sequence_wrap_held_store(dut):
    """Port 0 sends bursts behind a budget-exhausting head frame that fill its reorder store to
    the in-flight limit, over several wraps of the sequence number, while ports 1 to 3 run at
    line rate: nothing is lost, duplicated or reordered."""
    e = await bring_up(dut, 42, 600000, setups.busy_program)
    frames = Frames(42)
    sender = Sender(e)
    config = e.model.config.parser(1)
    started = e.harness.cycle
    for port in (1, 2, 3):
        for _ in range(WRAP_NEIGHBOUR_FRAMES):
            sender.send(port, frames.accepted(8, CONTINUE_PROBE, length=64))
    for burst in range(WRAP_BURSTS):
        send_burst(sender, frames, 0, DROP_PROBE if burst % 2 else CPU_PROBE, WRAP_BURST_FRAMES, WRAP_REST_CYCLES)
    rx, perr, tx = await finish(e)
    figures, failures = order_check(e, sender, {1: config})
    figures.update(budget_errors=perr[P.PERR_BUDGET], rx_drops=sum(rx.values()), tx_drops=sum(tx.values()))
    peak = figures["ports"][0]["in_flight_peak"]
    if peak < NEAR_DEPTH:
        failures.append(f"port 0 held at most {peak} frames in flight, the case needs {NEAR_DEPTH} or more")
    if len(sender.sent[0]) <= 2 * SEQUENCE_MODULO:
        failures.append(f"port 0 sent {len(sender.sent[0])} frames, too few to wrap the sequence number twice")
    report(e, "sequence_wrap_held_store", figures, failures, started)


# ports 1 to 3 send mixed traffic at line rate without budget frames, and port 0 sends frames
# at the admission rate of one port with a budget frame every 40, so that at any time a long
# frame of port 0 is parsed with finished frames behind it
COMMIT_FRAMES = 700
COMMIT_BURSTS = 45
COMMIT_BURST_FRAMES = 39
COMMIT_REST_CYCLES = ADMIT_CYCLES - 2
COMMIT_AFTER_CYCLES = 1500
# old-epoch frames that the case needs to leave after the first new-epoch admission
STORE_BACKLOG = 8
OLD_QUEUE = 3
NEW_QUEUE = 5
LONG_PARSE_CYCLES = 3 * 24
# old-epoch admissions ahead of the switch whose gaps bound the gap at the switch, in cycles
GAP_WINDOW = 1000


@cocotb.test()
async def commit_with_store_backlog(dut):
    """A commit while budget-exhausting old-epoch frames are parsed and finished ones wait in
    the reorder stores: admission goes on through the switch, every frame is parsed, processed
    and sent with the configuration of its own epoch, and none is lost.

    The two configurations differ in the parser (an accepted probe skips two more bytes, and
    the drop probe's errors are punted) and in stage 0 (the egress queue).
    """
    e = await bring_up(dut, 43, 600000, marked_program, OLD_QUEUE)
    stages = e.params["NUM_STAGES"]
    await setups.load(e.lgs, second_graph)
    await setups.load(e.lgs, marked_program, stages, NEW_QUEUE)
    rng = random.Random(43)
    frames = Frames(43)
    sender = Sender(e)
    started = e.harness.cycle
    for burst in range(COMMIT_BURSTS):
        send_burst(sender, frames, 0, DROP_PROBE, COMMIT_BURST_FRAMES, COMMIT_REST_CYCLES)
    for k in range(COMMIT_FRAMES):
        for port in (1, 2, 3):
            sender.send(port, frames.mixed(budget=0), idle=random_idle(rng))
    await e.harness.cycles(COMMIT_AFTER_CYCLES)
    commit_cycle = e.harness.cycle
    assert await e.lgs.commit() == 2
    rx, perr, tx = await finish(e)
    await e.lgs.wait_commit_done()
    configs = {1: e.model.config.parser(1), 0: e.model.config.parser(0)}
    figures, failures = order_check(e, sender, configs)

    frames_out = [slot for slot in e.monitor.slots if slot.kind in FRAME_SLOTS]
    old = [slot for slot in frames_out if slot.epoch == 1]
    new = [slot for slot in frames_out if slot.epoch == 0]
    if not old or not new:
        failures.append(f"{len(old)} old-epoch and {len(new)} new-epoch frames, the traffic missed the commit")
        report(e, "commit_with_store_backlog", figures, failures, started)
    last_old = max(slot.ts_ingress for slot in old)
    first_new = min(slot.ts_ingress for slot in new)
    in_flight = [slot for slot in old if slot.ts_pipe >= last_old]
    admitted = sorted(slot.ts_ingress for slot in old if slot.ts_ingress >= last_old - GAP_WINDOW)
    usual_gap = max(b - a for a, b in zip(admitted, admitted[1:]))
    parsing = [slot for slot in in_flight if slot.ts_pipe + 1 - slot.ts_ingress > LONG_PARSE_CYCLES]
    waiting = [slot for slot in old if slot.ts_pipe > first_new]
    longest = max(slot.ts_pipe + 1 - slot.ts_ingress for slot in in_flight)
    slowest = max(in_flight, key=lambda slot: slot.ts_pipe + 1 - slot.ts_ingress)
    last_old_out = max(slot.ts_pipe for slot in old)
    offset = frames_out[0].cycle - frames_out[0].ts_pipe
    figures.update(commit_written_cycle=commit_cycle, last_old_admitted=last_old + offset,
                   first_new_admitted=first_new + offset, switch_gap_cycles=first_new - last_old,
                   longest_gap_before_cycles=usual_gap, longest_in_flight_parse_cycles=longest,
                   old_in_flight_at_switch=len(in_flight), old_long_frames_at_switch=len(parsing),
                   old_released_after_first_new=len(waiting),
                   slowest_port=slowest.port, slowest_released=slowest.ts_pipe + offset,
                   old_released_after_slowest=sum(1 for slot in old if slot.ts_pipe > slowest.ts_pipe),
                   last_old_released=last_old_out + offset,
                   budget_errors=perr[P.PERR_BUDGET], rx_drops=sum(rx.values()), tx_drops=sum(tx.values()))

    # epochs split the admission order once
    if last_old >= first_new:
        failures.append(f"an old-epoch frame admitted at ts {last_old}, after the first new-epoch one at {first_new}")
    for port in range(4):
        order = [slot.epoch for slot in frames_out if slot.port == port]
        if sum(1 for a, b in zip(order, order[1:]) if a != b) != 1:
            failures.append(f"port {port}: the epoch bit does not change exactly once along the port")
    if not parsing:
        failures.append("no long old-epoch frame was being parsed when the epoch switched")
    if len(waiting) < STORE_BACKLOG:
        failures.append(f"{len(waiting)} old-epoch frames left the parser after the first new-epoch admission, "
                        f"the case needs {STORE_BACKLOG} or more")
    # the parser keeps a bank of its configuration per epoch, so the switch adds no gap to admission
    if first_new - last_old > usual_gap:
        failures.append(f"{first_new - last_old} cycles from the last old-epoch admission to the first new-epoch "
                        f"one, above the longest gap of {usual_gap} between old-epoch admissions in the "
                        f"{GAP_WINDOW} cycles before")

    # each egress frame carries the queue of its own epoch
    epochs = {(slot.port, slot.ts_ingress): slot.epoch for slot in frames_out}
    queues = {1: OLD_QUEUE, 0: NEW_QUEUE}
    seen = {0: 0, 1: 0}
    for sink in e.sinks:
        for frame in sink.frames:
            epoch = epochs[(frame.user["ingress_port"], frame.user["ts_ingress"])]
            if frame.user["egress_port"] == CPU_PORT:
                continue
            seen[epoch] += 1
            if frame.user["queue"] != queues[epoch]:
                failures.append(f"lane {sink.lane}: queue {frame.user['queue']} on a frame of epoch bit {epoch}")
                break
    figures["egress_packets_per_epoch_bit"] = seen
    report(e, "commit_with_store_backlog", figures, failures, started)


CONTROL_FRAMES = 600
SCRUB_INTERVAL = 29


@cocotb.test()
async def control_between_releases(dut):
    """Register reads and writes, counter reads with clear and TCAM writes over AXI4-Lite, with
    scrub slots, while four ports send mixed traffic: control and scrub slots go between
    released frames, every response matches the model in its pipeline position, and the
    stage-0 counter reads add up to the packets."""
    e = await bring_up(dut, 44, 600000, control_program)
    stages = e.params["NUM_STAGES"]
    rng = random.Random(44)
    frames = Frames(44)
    sender = Sender(e)
    config = e.model.config.parser(1)
    started = e.harness.cycle
    await e.lgs.write(regs.SCRUB_INTERVAL, SCRUB_INTERVAL)
    for _ in range(CONTROL_FRAMES):
        for port in range(4):
            frame = frames.mixed(budget=0.02)
            sender.send(port, frame, idle=random_idle(rng))

    counted = 0
    operations = {"counter_read": 0, "reg_read": 0, "reg_write": 0, "tcam_write": 0}
    tcam_valid = False
    while not all(source.idle() for source in e.sources):
        draw = rng.random()
        if draw < 0.35:
            packets, _ = await e.lgs.counter_read(0, setups.REGISTER_INDEX, clear=True)
            counted += packets
            operations["counter_read"] += 1
        elif draw < 0.7:
            await e.lgs.reg_read(0, rng.randrange(2), setups.REGISTER_INDEX)
            operations["reg_read"] += 1
        elif draw < 0.8:
            await e.lgs.reg_write(0, 0, setups.REGISTER_INDEX, rng.randrange(2**40))
            operations["reg_write"] += 1
        elif stages > 1:
            tcam_valid = not tcam_valid
            await e.lgs.tcam_write(1, TCAM_INDEX, 0, 0, ACT_QUEUE9, valid=tcam_valid)
            operations["tcam_write"] += 1
    await e.lgs.write(regs.SCRUB_INTERVAL, 0)
    rx, perr, tx = await finish(e)
    packets, _ = await e.lgs.counter_read(0, setups.REGISTER_INDEX, clear=True)
    counted += packets
    figures, failures = order_check(e, sender, {1: config})

    slots = e.monitor.slots
    frame_cycles = {slot.cycle for slot in slots if slot.kind in FRAME_SLOTS}
    between = {kind: sum(1 for slot in slots if slot.kind == kind and slot.cycle - 1 in frame_cycles
                         and slot.cycle + 1 in frame_cycles) for kind in (SLOT_CTRL, SLOT_SCRUB)}
    pkt_slots = sum(1 for slot in slots if slot.kind == SLOT_PKT)
    figures.update(operations=operations, control_between_frames=between[SLOT_CTRL],
                   scrub_between_frames=between[SLOT_SCRUB], stage0_counted=counted, packet_slots=pkt_slots,
                   rx_drops=sum(rx.values()), tx_drops=sum(tx.values()))
    if not between[SLOT_CTRL]:
        failures.append("no control slot was placed between two released frames")
    if not between[SLOT_SCRUB]:
        failures.append("no scrub slot was placed between two released frames")
    if counted != pkt_slots:
        failures.append(f"stage 0 counter reads add up to {counted} packets, {pkt_slots} packet slots passed")
    report(e, "control_between_releases", figures, failures, started)
