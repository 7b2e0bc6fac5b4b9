import random
import struct
import time

import cocotb
import env  # noqa: F401, before the model imports
from lgsmodel import phv as P
from lgsmodel.ingress import RX_FCS, RX_KEEP, RX_KEEP_LAST, RX_NO_EOP, RX_NO_SOP, RX_OVERSIZE, RX_RUNT
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether
from scapy.utils import checksum

import setups
from common import record_result
from env import mac
from env.top import Env
from env.traffic import BadHeaderMaker
from tests.cases import basic_graph as G
from tests.cases import perr_graph as PG

WATCHDOG = 600000
REPEATS = 2
GOOD_PER_PORT = 12
CPU_PORT = 0x2A
CPU_QUEUE = 5
M32 = 0xFFFFFFFF

POLICY_NAMES = {P.POLICY_DROP: "drop", P.POLICY_CONTINUE: "continue", P.POLICY_CPU: "cpu"}

# the policy of each state for the case that mixes them
PER_STATE = {G.VLAN: P.POLICY_CPU, G.MPLS: P.POLICY_CONTINUE, G.IPV4: P.POLICY_CONTINUE,
             G.TCP: P.POLICY_CPU, G.INNER_IPV4: P.POLICY_DROP, PG.PROBE: P.POLICY_CPU}

MAC_KINDS = ("runt", "oversize", "fcs", "keep_hole", "keep_gap_last", "keep_zero_last", "no_sop",
             "sop_inside")
MAC_REASON = {"runt": RX_RUNT, "oversize": RX_OVERSIZE, "fcs": RX_FCS, "keep_hole": RX_KEEP,
              "keep_gap_last": RX_KEEP_LAST, "keep_zero_last": RX_KEEP_LAST, "no_sop": RX_NO_SOP,
              "sop_inside": RX_NO_EOP}
LINE_RATE_CYCLES = 4
SHORT_KINDS = ("ipv4_tcp", "ipv4_udp", "vlan_ipv4", "qinq_ipv4", "mpls_ipv4", "ipv6_udp")


def uniform(policy):
    return {state: policy for state in PG.STATES}


def mixed():
    policies = uniform(P.POLICY_DROP)
    policies.update(PER_STATE)
    return policies


async def bring_up(dut, seed, policies, watchdog=WATCHDOG):
    e = Env(dut, watchdog, seed=seed)
    await e.start()
    await setups.load(e.lgs, PG.program, policies, e.params["NUM_STAGES"], CPU_PORT, CPU_QUEUE)
    assert await e.lgs.commit() == 1
    await e.lgs.wait_commit_done()
    return e


class Tally:
    """What the frames sent should leave behind, worked out from the frames alone."""

    def __init__(self, policies):
        self.policies = policies
        self.lanes = [[] for _ in range(4)]
        self.perr = [0] * (P.PERR_MISS + 1)
        self.parse_drops = [0] * 4
        self.rx = [[0] * 8 for _ in range(4)]
        self.flow_frames = {}
        self.good = 0

    def count_flow(self, flow, frame):
        packets, nbytes = self.flow_frames.get(flow, (0, 0))
        self.flow_frames[flow] = (packets + 1, nbytes + len(frame))

    def good_frame(self, port, flow, frame):
        self.lanes[port].append(("good", frame))
        self.count_flow(flow, frame)
        self.good += 1

    def bad_frame(self, port, flow, bad):
        policy = self.policies[bad.state]
        self.perr[bad.perr] += 1
        if policy == P.POLICY_CONTINUE:
            self.lanes[port].append(("continue", bad))
            self.count_flow(flow, bad.frame)
        elif policy == P.POLICY_CPU:
            self.lanes[port].append(("cpu", bad))
        else:
            self.parse_drops[port] += 1


def l4_problem(image, ip):
    """The TCP or UDP checksum of an IPv4 packet, checked over its whole segment, or None."""
    header = ip.ihl * 4
    segment = image[header:ip.len]
    if ip.proto == 17 and struct.unpack("!H", segment[6:8])[0] == 0:
        return None
    pseudo = image[12:20] + struct.pack("!BBH", 0, ip.proto, len(segment))
    return None if checksum(pseudo + segment) == 0 else f"L4 checksum 0x{checksum(pseudo + segment):04x} off"


def check_continued(data, bad):
    """Problems that scapy finds in the egress frame of a bad frame that continued.

    The layers that the frame kept are dissected by scapy, and the checksums are summed over
    the egress bytes, because scapy cannot rebuild the broken headers behind them.
    """
    problems = []
    packet = Ether(data)
    sent = Ether(bad.frame)
    if (packet.src, packet.dst, packet.type) != (sent.src, sent.dst, sent.type):
        problems.append("Ethernet header changed")
    if bad.ipv4_at is not None:
        ip = packet[IP]
        image = data[bad.ipv4_at:]
        if checksum(image[:ip.ihl * 4]) != 0:
            problems.append(f"IPv4 header checksum 0x{ip.chksum:04x} wrong")
        if ip.ttl != (sent[IP].ttl - 1) & 0xFF:
            problems.append(f"TTL {ip.ttl}, sent {sent[IP].ttl}")
        if bad.checked_l4:
            if UDP not in packet:
                problems.append("outer UDP header lost")
            else:
                problem = l4_problem(image, ip)
                if problem:
                    problems.append(problem)
    return problems


def check_lanes(e, tally):
    """Egress lane by lane against the tally: count, and the bytes and metadata of bad frames."""
    errors = []
    for port in range(4):
        frames = e.sinks[port].frames
        want = tally.lanes[port]
        if len(frames) != len(want):
            errors.append(f"lane {port}: {len(frames)} frames, expected {len(want)}")
            continue
        for number, (frame, (kind, item)) in enumerate(zip(frames, want)):
            where = f"lane {port} frame {number}"
            if kind == "good":
                if frame.user["perr"] != P.PERR_NONE:
                    errors.append(f"{where}: good frame with perr {frame.user['perr']}")
                continue
            if frame.user["perr"] != item.perr:
                errors.append(f"{where} ({item.kind}): perr {frame.user['perr']}, expected {item.perr}")
            if frame.user["ingress_port"] != port:
                errors.append(f"{where} ({item.kind}): ingress port {frame.user['ingress_port']}")
            if kind == "cpu":
                if frame.data != item.frame:
                    errors.append(f"{where} ({item.kind}): punt differs from the frame sent")
                if (frame.user["egress_port"], frame.user["queue"]) != (CPU_PORT, CPU_QUEUE):
                    errors.append(f"{where} ({item.kind}): punt to port {frame.user['egress_port']} "
                                  f"queue {frame.user['queue']}")
            else:
                if frame.data != PG.continued(item):
                    errors.append(f"{where} ({item.kind}): continued frame differs\n  got  "
                                  f"{frame.data.hex()}\n  want {PG.continued(item).hex()}")
                errors += [f"{where} ({item.kind}): scapy: {p}" for p in check_continued(frame.data, item)]
    return errors


async def check_counts(e, tally, rx_expected=None):
    """Drop and parse error counters against the tally."""
    errors = []
    rx, perr, tx = await e.lgs.drop_counters()
    for code in range(1, P.PERR_MISS + 1):
        if perr[code] != tally.perr[code]:
            errors.append(f"PERR[{code}] = {perr[code]}, {tally.perr[code]} frames sent with it")
    for port in range(4):
        if tx[(port, 0)] != tally.parse_drops[port]:
            errors.append(f"TX_DROP[{port}][0] = {tx[(port, 0)]}, {tally.parse_drops[port]} dropped by policy")
        if tx[(port, 1)] != 0:
            errors.append(f"TX_DROP[{port}][1] = {tx[(port, 1)]}")
        for reason in range(8):
            if rx[(port, reason)] != tally.rx[port][reason]:
                errors.append(f"RX_DROP[{port}][{reason}] = {rx[(port, reason)]}, "
                              f"expected {tally.rx[port][reason]}")
    return errors


async def check_flow_state(e, tally):
    """Per-flow words of every stage hold the frames that reached the stages, and no others.

    Each read is also checked by the driver against the model at its place in the pipeline.
    """
    errors = []
    for stage in range(e.params["NUM_STAGES"]):
        for flow in range(PG.FLOWS):
            packets, nbytes = tally.flow_frames.get(flow, (0, 0))
            counter = await e.lgs.counter_read(stage, flow)
            count = await e.lgs.reg_read(stage, 0, flow)
            length = await e.lgs.reg_read(stage, 1, flow)
            await e.lgs.meter_read(stage, flow)
            if counter != (packets, nbytes):
                errors.append(f"stage {stage} flow {flow}: counter {counter}, expected {(packets, nbytes)}")
            if count != packets:
                errors.append(f"stage {stage} flow {flow}: array 0 holds {count}, expected {packets}")
            if length != (packets << 32 | (nbytes & M32)):
                errors.append(f"stage {stage} flow {flow}: array 1 holds {length:#x}, expected "
                              f"{packets << 32 | (nbytes & M32):#x}")
    return errors


async def policy_case(dut, seed, policies):
    """Every bad kind on every port, mixed with good frames of the same flows."""
    cpu = time.process_time()
    e = await bring_up(dut, seed, policies)
    rng = random.Random(seed)
    maker = BadHeaderMaker(seed)
    tally = Tally(policies)
    for port in range(4):
        items = [("bad", kind) for kind in PG.KINDS for _ in range(REPEATS)]
        items += [("good", None)] * GOOD_PER_PORT
        rng.shuffle(items)
        # a good frame of every flow first, so every flow's words are read back
        items = [("good", flow) for flow in range(PG.FLOWS)] + items
        for what, which in items:
            flow = which if what == "good" and which is not None else rng.randrange(PG.FLOWS)
            if what == "good":
                frame = maker.flow_frame(PG.macs(flow))
                tally.good_frame(port, flow, frame)
            else:
                bad = PG.bad_frame(which, maker, flow)
                tally.bad_frame(port, flow, bad)
                frame = bad.frame
            e.sources[port].send(mac.good(frame), gap=rng.randrange(3))
    await e.finish()
    errors = check_lanes(e, tally)
    errors += await check_counts(e, tally)
    errors += await check_flow_state(e, tally)
    e.scoreboard.assert_clean()
    outcome = {POLICY_NAMES[p]: sum(1 for s in PG.STATES if policies[s] == p) for p in POLICY_NAMES}
    dut._log.info("policies by state %s: %d good frames, PERR %s, parse drops %s, %d cycles in %.0f CPU "
                  "seconds", outcome, tally.good, tally.perr[1:], tally.parse_drops, e.harness.cycle,
                  time.process_time() - cpu)
    assert not errors, "\n".join(errors[:40])


@cocotb.test()
async def policy_drop(dut):
    """Every parse error code under the drop policy: counted once by code, nothing sent."""
    await policy_case(dut, 31, uniform(P.POLICY_DROP))


@cocotb.test()
async def policy_continue(dut):
    """Every parse error code under continue: headers so far, the code in tuser, checksums."""
    await policy_case(dut, 32, uniform(P.POLICY_CONTINUE))


@cocotb.test()
async def policy_cpu(dut):
    """Every parse error code under the CPU policy: the frame unchanged on the CPU port."""
    await policy_case(dut, 33, uniform(P.POLICY_CPU))


@cocotb.test()
async def policy_per_state(dut):
    """Different policies by state: each frame follows the policy of the state that failed."""
    await policy_case(dut, 34, mixed())


def short_flow_frames(maker, flow, count, length=64):
    """Frames of exactly `length` bytes of one flow whose stacks take at most 8 parse steps."""
    out = []
    while len(out) < count:
        frame = maker.flow_frame(PG.macs(flow), maker.rng.choice(SHORT_KINDS))
        if len(frame) <= length:
            out.append(frame + maker.rng.randbytes(length - len(frame)))
    return out


@cocotb.test()
async def malformed_line_rate(dut):
    """One frame in ten malformed at the MAC or the parse level, line rate on four ports.

    Kinds are drawn uniformly from both lists, parse errors are dropped, and every stage
    keeps per-flow state.
    """
    frames_per_port = int(cocotb.plusargs.get("PERR_FRAMES", 2500))
    seed = 35
    e = await bring_up(dut, seed, uniform(P.POLICY_DROP), watchdog=400000)
    rng = random.Random(seed)
    maker = BadHeaderMaker(seed)
    templates = {flow: short_flow_frames(maker, flow, 8) for flow in range(PG.FLOWS)}
    kinds = MAC_KINDS + PG.KINDS
    tally = Tally(uniform(P.POLICY_DROP))
    drawn = {kind: 0 for kind in kinds}
    bad_frames = 0
    for port in range(4):
        for _ in range(frames_per_port):
            flow = rng.randrange(PG.FLOWS)
            frame = rng.choice(templates[flow])
            if rng.random() < 0.1:
                kind = rng.choice(kinds)
                drawn[kind] += 1
                bad_frames += 1
                if kind in MAC_KINDS:
                    beats = mac.malformed(kind, frame, rng)
                    tally.rx[port][MAC_REASON[kind]] += 1
                    if kind == "sop_inside":
                        tally.good_frame(port, flow, frame)
                else:
                    bad = PG.bad_frame(kind, maker, flow)
                    tally.bad_frame(port, flow, bad)
                    beats = mac.good(bad.frame)
            else:
                beats = mac.good(frame)
                tally.good_frame(port, flow, frame)
            slots = -(-len(beats) // 2)
            e.sources[port].send(beats, gap=LINE_RATE_CYCLES * slots - len(beats))
    e.harness.extend(60 * frames_per_port * 4 + 100000)
    await e.scoreboard.drain(limit=60 * frames_per_port * 4)
    sops = sorted(c for s in e.sources for c in s.sop_cycles)
    eops = sorted(c for s in e.sources for c in s.eop_cycles)
    frames = sorted((f.sof_cycle, f.eop_cycle) for sink in e.sinks for f in sink.frames)
    await e.finish()
    errors = check_lanes(e, tally)
    errors += await check_counts(e, tally)
    errors += await check_flow_state(e, tally)

    ingress_window = eops[-1] - sops[0] + 1
    egress_window = frames[-1][1] - frames[0][0] + 1
    offered = tally.good / ingress_window
    result = {
        "frames_per_port": frames_per_port,
        "good_frames": tally.good,
        "bad_frames": bad_frames,
        "kinds_drawn": drawn,
        "egress_frames": len(frames),
        "ingress_window_cycles": ingress_window,
        "egress_window_cycles": egress_window,
        "offered_good_per_cycle": round(offered, 4),
        "egress_good_per_cycle": round(len(frames) / egress_window, 4),
        "good_throughput_ratio": round(len(frames) / egress_window / offered, 4),
        "ingress_stalls": sum(s.stalls for s in e.sources),
        "rx_drops": sum(map(sum, tally.rx)),
        "parse_drops": sum(tally.parse_drops),
        "scoreboard_errors": len(e.scoreboard.errors),
        "check_errors": len(errors),
    }
    dut._log.info("malformed line rate: %s", result)
    record_result(f"malformed_line_rate_{e.params['NUM_STAGES']}_stages", result)
    for text in errors[:40]:
        dut._log.warning("%s", text)
    e.scoreboard.assert_clean()
    assert not errors, f"{len(errors)} check errors"
    assert result["egress_frames"] == tally.good, "good frames lost"
    assert result["ingress_stalls"] == 0, "ingress tready withdrawn"
    assert result["good_throughput_ratio"] >= 0.99, f"good throughput {result['good_throughput_ratio']} of offered"
