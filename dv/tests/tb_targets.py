import random
import time

import cocotb
import env  # noqa: F401, before the model imports
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from lgsmodel import encoder as enc
from lgsmodel import phv as P
from lgsmodel import stage as S
from lgsmodel.parser import parse
from scapy.layers.inet import IP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

import setups
from common import record_result
from env import mac, regs
from env.lgs import RSP_VALID, CommandFailed
from env.monitor import FRAME_SLOTS
from env.top import Env
from env.traffic import FrameMaker
from tests.cases import basic_graph as graph

LATENCY_LIMIT = 200
INSERT_LIMIT = 64
# AXI4-Lite writes of one descriptor, with margin, and the stages' copy of a commit, during
# which the parser keeps admitting old-epoch frames
COMMIT_WRITE_CYCLES = 24
COPY_CYCLES = 258

# the request reaches the stage 4 cycles after the fourth descriptor write and the
# response is readable one cycle after the stage answers
INSERT_PATH = 5
LINE_RATE_CYCLES = 4
SHORT_KINDS = ("ipv4_tcp", "ipv4_udp", "vlan_ipv4", "qinq_ipv4", "mpls_ipv4", "ipv6_udp")
PARSE_BUDGET = 32
STEPS_PER_CYCLE = 8
STEP_CYCLES = 3
LOOP_STATE = 40
LOOP_ETHERTYPE = 0x88B6
RX_DROP_BUF_FULL = 7

# every frame of a port carries its serial number in the last two bytes, which lie in the
# Ethernet padding behind the IP packet, so no checksum covers them and the block passes them
TAG_BYTES = 2


async def bring_up(dut, seed, watchdog, programs, parse_graph=setups.parse_graph):
    e = Env(dut, watchdog, seed=seed)
    await e.start()
    await setups.load(e.lgs, parse_graph)
    for program in programs:
        await setups.load(e.lgs, program, e.params["NUM_STAGES"])
    assert await e.lgs.commit() == 1
    await e.lgs.wait_commit_done()
    return e


def short_frames(maker, count, length=64):
    """Frames of exactly `length` bytes whose header stacks take at most 8 parse steps.

    Each ends in at least TAG_BYTES bytes of padding.
    """
    out = []
    while len(out) < count:
        frame = maker.make(maker.rng.choice(SHORT_KINDS), payload=b"")
        if len(frame) <= length - TAG_BYTES:
            out.append(frame + maker.rng.randbytes(length - len(frame)))
    return out


def frame_tag(frame):
    return bytes(frame[-TAG_BYTES:])


def tagged(frame, serial):
    return frame[:-TAG_BYTES] + serial.to_bytes(TAG_BYTES, "big")


def use_tags(e):
    """Frames are told apart by their tags, so the ports may drop frames for buffer space."""
    e.scoreboard.tag = frame_tag
    e.scoreboard.allow_buffer_drops = True


@cocotb.test()
async def latency(dut):
    """EOP accepted to first egress beat, for hits and misses, one frame at a time."""
    e = await bring_up(dut, 21, 400000, [setups.lookup_program, setups.busy_program])
    maker = FrameMaker(21)
    stages = e.params["NUM_STAGES"]
    flows = [maker.sized(length) for length in (64, 64, 128, 128, 512, 512, 1500, 1500)]
    for i, frame in enumerate(flows):
        if i % 2 == 0:
            key = setups.exact_key(setups.flow_of(frame))
            status, _ = await e.lgs.exact_insert(0, key, setups.ACT_QUEUE_TTL, 5)
            assert status == enc.ST_OK
    samples = {"hit": [], "miss": []}
    for round_number in range(4):
        for i, frame in enumerate(flows):
            before = len(e.scoreboard.latency)
            e.sources[0].send(mac.good(frame))
            await e.scoreboard.drain()
            assert len(e.scoreboard.latency) == before + 1, "frame did not come out"
            samples["hit" if i % 2 == 0 else "miss"].append((len(frame), e.scoreboard.latency[-1][2]))
    await e.finish()
    values = [v for kind in samples.values() for _, v in kind]
    result = {"stages": stages, "max": max(values), "min": min(values),
              "hit_max": max(v for _, v in samples["hit"]), "miss_max": max(v for _, v in samples["miss"]),
              "limit": LATENCY_LIMIT}
    dut._log.info("EOP to first egress beat at %d stages: %s", stages, result)
    record_result(f"latency_{stages}_stages", result)
    for length in sorted({n for n, _ in samples["hit"]}):
        hit = sorted({v for n, v in samples["hit"] if n == length})
        miss = sorted({v for n, v in samples["miss"] if n == length})
        assert hit == miss, f"{length}-byte frames: hit latency {hit}, miss latency {miss}"
    if stages <= 8:
        assert result["max"] <= LATENCY_LIMIT, f"latency {result['max']} cycles over {LATENCY_LIMIT}"


def budget_frame(rng):
    """A 64-byte frame that runs the loop state to the end of the parse budget."""
    return bytes(Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02", type=LOOP_ETHERTYPE)
                 / Raw(rng.randbytes(50)))


def eight_step_frame(rng, length=64):
    """Ethernet, two VLAN tags, four MPLS labels and IPv4 without a transport header: 8 steps."""
    labels = b"".join(((rng.randrange(16, 2**20) << 12) | (bottom << 8) | 64).to_bytes(4, "big")
                      for bottom in (0, 0, 0, 1))
    ip = bytes(IP(src="10.1.%d.%d" % (rng.randrange(256), rng.randrange(1, 255)), dst="10.2.0.1",
                  proto=47, ttl=rng.randrange(2, 255)))
    tags = b"".join(rng.randrange(1, 4095).to_bytes(2, "big") + ethertype.to_bytes(2, "big")
                    for ethertype in (0x8100, 0x8847))
    head = bytes(Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02", type=0x88A8)) + tags + labels + ip
    return head + bytes(length - len(head))


def budget_graph(fw):
    """The basic graph behind two entries that loop one byte per step on a private ethertype."""
    eth = dict(run_len=14, run_dst=graph.IMAGE["eth"][0], marks=[graph.hid("eth")], shift=14)
    fw.parser_entry(0, value_state=graph.ETH, value_la=LOOP_ETHERTYPE << 16, mask_la=0xFFFF0000,
                    next_state=LOOP_STATE, **eth)
    fw.parser_entry(1, value_state=LOOP_STATE, shift=1, next_state=LOOP_STATE)
    graph.program(fw, first_entry=2)
    fw.parser_policy(LOOP_STATE, P.POLICY_DROP)


async def line_rate(e, frames_per_port, bad_fraction, seed, budget=False, templates=None):
    """Four ports, one 64-byte slot every four cycles each; returns per-run figures.

    Bad frames are malformed at the MAC level, or with `budget` well-formed frames that
    exhaust the parse budget. With `budget` every frame is tagged, so the scoreboard stays
    exact when ports drop frames for buffer space. The scoreboard is checked by the caller
    after the figures are recorded.
    """
    rng = random.Random(seed)
    maker = FrameMaker(seed)
    templates = templates or short_frames(maker, 64)
    good = 0
    bad = 0
    if budget:
        use_tags(e)
    for port in range(4):
        for i in range(frames_per_port):
            frame = rng.choice(templates)
            if budget:
                frame = tagged(frame, i)
            if budget and rng.random() < bad_fraction:
                beats = mac.good(tagged(budget_frame(rng), i))
                slots = 1
                bad += 1
            elif not budget and rng.random() < bad_fraction:
                kind = rng.choice(mac.MALFORMED_KINDS)
                beats = mac.malformed(kind, frame, rng)
                slots = -(-len(beats) // 2)
                bad += 1
                if kind == "sop_inside":
                    good += 1
            else:
                beats = mac.good(frame)
                slots = 1
                good += 1
            e.sources[port].send(beats, gap=LINE_RATE_CYCLES * slots - len(beats))
    e.harness.extend(40 * frames_per_port * 4 + 100000)
    await e.scoreboard.drain()
    if budget:
        await e.scoreboard.settle_buffer_drops(e.lgs)
    e.scoreboard.check_accounting()

    # the counter of every stage against the model, so a dropped frame that reached a stage shows
    try:
        await e.scoreboard.read_back_state(e.lgs)
    except CommandFailed as failure:
        e.scoreboard.error(f"state read back: {failure}")
    rx, perr, tx = await e.scoreboard.check_counters(e.lgs)
    e.scoreboard.check_sinks()
    sops = sorted(c for s in e.sources for c in s.sop_cycles)
    eops = sorted(c for s in e.sources for c in s.eop_cycles)
    frames = sorted((f.sof_cycle, f.eop_cycle) for sink in e.sinks for f in sink.frames)
    for text in e.scoreboard.errors[:20]:
        e.dut._log.warning("scoreboard: %s", text)

    # dispatch stamps rise along a lane unless frames of one port passed each other
    order_errors = [0] * 4
    for sink in e.sinks:
        stamps = [f.user["ts_ingress"] for f in sink.frames]
        order_errors[sink.lane] = sum(1 for a, b in zip(stamps, stamps[1:]) if not 0 < (b - a) % 2**32 < 2**31)
    ingress_window = eops[-1] - sops[0] + 1
    egress_window = frames[-1][1] - frames[0][0] + 1
    return {
        "good_frames": good,
        "bad_items": bad,
        "egress_per_lane": [len(sink.frames) for sink in e.sinks],
        "buffer_drops_per_port": [rx[(port, RX_DROP_BUF_FULL)] for port in range(4)],
        "egress_frames": len(frames),
        "ingress_window_cycles": ingress_window,
        "egress_window_cycles": egress_window,
        "offered_good_per_cycle": round(good / ingress_window, 4),
        "egress_per_cycle": round(len(frames) / egress_window, 4),
        "ingress_stalls": sum(s.stalls for s in e.sources),
        "rx_drops": sum(rx.values()),
        "buffer_drops": sum(rx[(port, RX_DROP_BUF_FULL)] for port in range(4)),
        "tx_drops": sum(tx.values()),
        "budget_errors": perr[P.PERR_BUDGET],
        "scoreboard_errors": len(e.scoreboard.errors),
        "lane_order_errors": order_errors,
    }


@cocotb.test()
async def line_rate_64(dut):
    """10,000 back-to-back 64-byte frames on four ports, all stages active, zero drops."""
    e = await bring_up(dut, 22, 200000, [setups.lookup_program, setups.busy_program])
    result = await line_rate(e, 2500, 0.0, 22)
    dut._log.info("line rate: %s", result)
    record_result(f"line_rate_{e.params['NUM_STAGES']}_stages", result)
    assert not any(result["lane_order_errors"]), f"frames out of port order: {result['lane_order_errors']}"
    e.scoreboard.assert_clean()
    assert result["egress_frames"] == 10000, f"{result['egress_frames']} of 10000 frames came out"
    assert result["rx_drops"] == 0 and result["tx_drops"] == 0, "frames dropped"
    assert result["ingress_stalls"] == 0, "ingress tready withdrawn"
    assert result["egress_per_cycle"] >= 0.99, f"egress {result['egress_per_cycle']} packets per cycle"


@cocotb.test()
async def line_rate_eight_steps(dut):
    """As line_rate_64 with frames that take exactly eight parse steps each."""
    e = await bring_up(dut, 32, 200000, [setups.lookup_program, setups.busy_program])
    rng = random.Random(32)
    config = e.model.config.parser(1)
    templates = [eight_step_frame(rng) for _ in range(64)]
    for frame in templates:
        steps = parse(config, frame, 0)
        assert (steps.steps, steps.perr) == (8, P.PERR_NONE), f"frame takes {steps.steps} steps"
    result = await line_rate(e, 2500, 0.0, 32, templates=templates)
    dut._log.info("line rate at eight steps: %s", result)
    record_result(f"line_rate_eight_steps_{e.params['NUM_STAGES']}_stages", result)
    assert not any(result["lane_order_errors"]), f"frames out of port order: {result['lane_order_errors']}"
    e.scoreboard.assert_clean()
    assert result["egress_frames"] == 10000, f"{result['egress_frames']} of 10000 frames came out"
    assert result["rx_drops"] == 0 and result["tx_drops"] == 0, "frames dropped"
    assert result["ingress_stalls"] == 0, "ingress tready withdrawn"
    assert result["egress_per_cycle"] >= 0.99, f"egress {result['egress_per_cycle']} packets per cycle"


@cocotb.test()
async def line_rate_budget(dut):
    """One frame in ten exhausts the parse budget: good frames all come out, the loss is reported."""
    e = await bring_up(dut, 25, 200000, [setups.lookup_program, setups.busy_program], budget_graph)
    result = await line_rate(e, 2500, 0.1, 25, budget=True)
    good, bad, out = result["good_frames"], result["bad_items"], result["egress_frames"]
    offered_window, out_window = result["ingress_window_cycles"], result["egress_window_cycles"]

    # the good frames would leave in the offered window; a budget frame costs the parse time
    # of four eight-step frames, one of which is its own slot in that window, so the good
    # frames may take 3 cycles more per bad frame, counted at the rate they reached, which
    # also charges good frames that never came out
    allowed = (PARSE_BUDGET // STEPS_PER_CYCLE - 1) * bad
    result["loss_allowed_cycles"] = allowed
    result["loss_cycles"] = round(out_window * good / out - offered_window, 1) if out else None
    result["good_throughput_ratio"] = round(out * offered_window / (out_window * good), 4)
    result["loss_bound_ratio"] = round(offered_window / (offered_window + allowed), 4)
    dut._log.info("line rate with budget-exhausting frames: %s", result)
    record_result(f"line_rate_budget_{e.params['NUM_STAGES']}_stages", result)

    failures = list(e.scoreboard.errors[:10])
    if any(result["lane_order_errors"]):
        failures.append(f"frames out of port order: {result['lane_order_errors']}")
    if result["buffer_drops"]:
        failures.append(f"{result['buffer_drops']} frames dropped for buffer space "
                        f"(per port {result['buffer_drops_per_port']})")
    if out != good:
        failures.append(f"{good - out} of {good} good frames lost")
    if result["budget_errors"] + result["buffer_drops"] < bad:
        failures.append(f"{result['budget_errors']} budget errors and {result['buffer_drops']} buffer drops "
                        f"for {bad} bad frames")
    if out * (offered_window + allowed) < out_window * good:
        failures.append(f"good frames took {result['loss_cycles']} cycles beyond the offered window, "
                        f"the bad frames' parse time allows {allowed} (throughput {result['good_throughput_ratio']} "
                        f"of offered, bound {result['loss_bound_ratio']})")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def line_rate_malformed(dut):
    """One slot in ten malformed: no good frame is lost and good throughput keeps up."""
    e = await bring_up(dut, 23, 200000, [setups.lookup_program, setups.busy_program])
    result = await line_rate(e, 2500, 0.1, 23)
    dut._log.info("line rate with malformed frames: %s", result)
    record_result(f"line_rate_malformed_{e.params['NUM_STAGES']}_stages", result)
    assert not any(result["lane_order_errors"]), f"frames out of port order: {result['lane_order_errors']}"
    e.scoreboard.assert_clean()
    assert result["egress_frames"] == result["good_frames"], "good frames lost"
    assert result["buffer_drops"] == 0, "good frames dropped for buffer space"
    assert result["ingress_stalls"] == 0, "ingress tready withdrawn"
    ratio = result["egress_frames"] / result["egress_window_cycles"] / result["offered_good_per_cycle"]
    assert ratio >= 0.99, f"good throughput {ratio:.4f} of offered"


def latency_figures(values):
    values = sorted(values)
    return {"frames": len(values), "min": values[0], "max": values[-1],
            "mean": round(sum(values) / len(values), 1), "over_limit": sum(1 for v in values if v > LATENCY_LIMIT)}


async def budget_neighbour(dut, budget_gap, seed):
    """Eight-step frames at line rate on ports 0 to 2 and a budget-exhausting frame every
    `budget_gap` cycles on port 3 (none if zero); returns the figures and the failures of the
    200-cycle limit.

    A frame waits for the older frames of its own port, so only ports 0 to 2 are measured.
    """
    e = await bring_up(dut, seed, 400000, [setups.lookup_program, setups.busy_program], budget_graph)
    use_tags(e)
    rng = random.Random(seed)
    config = e.model.config.parser(1)
    count = 600
    for i in range(count):
        for port in range(3):
            frame = tagged(eight_step_frame(rng), i)
            result = parse(config, frame, port)
            assert (result.steps, result.perr) == (8, P.PERR_NONE), f"frame takes {result.steps} steps"
            e.sources[port].send(mac.good(frame), gap=LINE_RATE_CYCLES - 2)
        if budget_gap and i % (budget_gap // LINE_RATE_CYCLES) == 0:
            e.sources[3].send(mac.good(tagged(budget_frame(rng), i)), gap=budget_gap - 2)
    e.harness.extend(100000)
    await e.scoreboard.drain()
    await e.scoreboard.settle_buffer_drops(e.lgs)
    e.scoreboard.check_accounting()
    rx, perr, _ = await e.scoreboard.check_counters(e.lgs)
    e.scoreboard.check_sinks()
    lanes = {lane: [v for _, l, v in e.scoreboard.latency if l == lane] for lane in range(3)}
    result = {"stages": e.params["NUM_STAGES"], "limit": LATENCY_LIMIT, "budget_gap_cycles": budget_gap,
              "egress_per_lane": [len(sink.frames) for sink in e.sinks],
              "buffer_drops_per_port": [rx[(port, RX_DROP_BUF_FULL)] for port in range(4)],
              "budget_errors": perr[P.PERR_BUDGET],
              "lanes": {lane: latency_figures(values) for lane, values in lanes.items() if values}}
    failures = list(e.scoreboard.errors[:10])
    for lane in range(3):
        if len(lanes[lane]) != count:
            failures.append(f"lane {lane}: {len(lanes[lane])} of {count} eight-step frames measured")
        elif result["lanes"][lane]["over_limit"]:
            failures.append(f"lane {lane}: {result['lanes'][lane]['over_limit']} frames over {LATENCY_LIMIT} "
                            f"cycles, at most {result['lanes'][lane]['max']}")
    return result, failures


@cocotb.test()
async def latency_budget_neighbour(dut):
    """Port 3 sends budget-exhausting frames back to back beside eight-step frames at line rate
    on ports 0 to 2: each eight-step frame leaves within 200 cycles of its accepted EOP."""
    result, failures = await budget_neighbour(dut, LINE_RATE_CYCLES, 27)
    dut._log.info("eight-step latency beside a budget port: %s", result)
    record_result(f"latency_budget_neighbour_{result['stages']}_stages", result)
    assert not failures, "\n".join(failures)


@cocotb.test()
async def latency_budget_neighbour_paced(dut):
    """As latency_budget_neighbour with one budget frame every 32 cycles, so that the steps
    offered (7 per cycle) stay within the parser's eight per cycle."""
    result, failures = await budget_neighbour(dut, 8 * LINE_RATE_CYCLES, 29)
    dut._log.info("eight-step latency beside a paced budget port: %s", result)
    record_result(f"latency_budget_neighbour_paced_{result['stages']}_stages", result)
    assert not failures, "\n".join(failures)


@cocotb.test()
async def latency_eight_step_three_ports(dut):
    """The reference of the budget port cases: eight-step frames at line rate on ports 0 to 2
    alone, each within 200 cycles of its accepted EOP."""
    result, failures = await budget_neighbour(dut, 0, 31)
    dut._log.info("eight-step latency on three ports: %s", result)
    record_result(f"latency_eight_step_three_ports_{result['stages']}_stages", result)
    assert not failures, "\n".join(failures)


# One budget frame in 200 on port 3, and eight-step frames on ports 0 to 2 that go on after
# port 3 ends, so that every frame of port 3 leaves while the other ports are at line rate. The
# tail covers about twice the stated cost of the eight long frames (29 extra steps of three
# cycles each, about 22 slots a frame).
SPARSE_BUDGET_SPACING = 200
SPARSE_BUDGET_FRAMES = 8
NEIGHBOUR_TAIL = 400
LAG_SPAN = 40
LAG_SETTLE = 10
WARM_UP = 20

# A long frame's loss is read from the lag of its port's frames before and after it, and its
# cost from its parse time against the median parse of the port's other frames. Any one frame
# may stand off from those medians by the step-slot wait (8 cycles) and the store line (10
# cycles) of the latency budget, so the two may differ by that much per long frame.
STEP_SLOT_WAIT = 8
STORE_LINE = 10
LOSS_TOLERANCE_SLOTS = (STEP_SLOT_WAIT + STORE_LINE) / LINE_RATE_CYCLES


def median(values):
    values = sorted(values)
    return values[len(values) // 2]


# One idle cycle after every 32 frames of a port brings a frame every four cycles (1.0 frames
# per cycle on four ports) down to the rate of a 100GbE port at 64 bytes with its preamble and
# interframe gap (84 bytes in 4.03 cycles), 0.992 frames per cycle on four ports.
ETHERNET_PACE_FRAMES = 32


@cocotb.test()
async def line_rate_sparse_budget(dut):
    """One budget-exhausting frame in 200 on port 3 among three-step frames, and eight-step
    frames on ports 0 to 2, all 64 bytes, a frame every four cycles on every port (1.0 frames
    per cycle, above the 0.992 of four 100GbE ports)."""
    await sparse_budget(dut, "line_rate_sparse_budget", pace=None)


@cocotb.test()
async def ethernet_rate_sparse_budget(dut):
    """As line_rate_sparse_budget at the rate of four 100GbE ports at 64 bytes (0.992 frames
    per cycle), the load that the design review's cost of a long head frame assumes."""
    await sparse_budget(dut, "ethernet_rate_sparse_budget", pace=ETHERNET_PACE_FRAMES)


async def sparse_budget(dut, name, pace):
    """One budget-exhausting frame in 200 on port 3 among three-step frames, and eight-step
    frames on ports 0 to 2, all 64 bytes at full load; each port idles one cycle after every
    `pace` frames (never if None).

    While a long frame is parsed at the head of port 3, the port releases nothing, and at
    full load the slots it misses are not given back. The loss of port 3 is measured from the
    lag of its frames (release at the parser output minus accepted EOP) and must match a
    quarter of the long frame's extra parse cycles, in slots. Only the first long frame finds
    the port without a backlog. The later ones start while older frames of the port still
    wait, which hides part of their parse, so for them the stated cost is an upper bound. The
    eight-step frames of ports 0 to 2 must stay within 200 cycles.
    """
    e = await bring_up(dut, 35, 400000, [setups.lookup_program, setups.busy_program], budget_graph)
    use_tags(e)
    rng = random.Random(35)
    maker = FrameMaker(35)
    config = e.model.config.parser(1)

    # traffic
    templates = []
    for _ in range(16):
        frame = maker.make("ipv4_udp", payload=b"")
        templates.append(frame + maker.rng.randbytes(64 - len(frame)))
    short_steps = {parse(config, frame, 3).steps for frame in templates}
    assert len(short_steps) == 1, f"port 3 frames take {sorted(short_steps)} steps"
    count = SPARSE_BUDGET_SPACING * SPARSE_BUDGET_FRAMES
    long_frames = [SPARSE_BUDGET_SPACING // 2 + SPARSE_BUDGET_SPACING * k for k in range(SPARSE_BUDGET_FRAMES)]
    for i in range(count + NEIGHBOUR_TAIL):
        gap = LINE_RATE_CYCLES - 2 + int(pace is not None and i % pace == pace - 1)
        for port in range(3):
            frame = tagged(eight_step_frame(rng), i)
            result = parse(config, frame, port)
            assert (result.steps, result.perr) == (8, P.PERR_NONE), f"frame takes {result.steps} steps"
            e.sources[port].send(mac.good(frame), gap=gap)
        if i < count:
            frame = budget_frame(rng) if i in long_frames else rng.choice(templates)
            e.sources[3].send(mac.good(tagged(frame, i)), gap=gap)
    e.harness.extend(100000)
    await e.scoreboard.drain()
    await e.scoreboard.settle_buffer_drops(e.lgs)
    e.scoreboard.check_accounting()
    rx, perr, tx = await e.scoreboard.check_counters(e.lgs)
    e.scoreboard.check_sinks()
    failures = list(e.scoreboard.errors[:10])

    # eight-step latency of ports 0 to 2
    lanes = {lane: [v for _, l, v in e.scoreboard.latency if l == lane] for lane in range(3)}
    for lane in range(3):
        if len(lanes[lane]) != count + NEIGHBOUR_TAIL:
            failures.append(f"lane {lane}: {len(lanes[lane])} of {count + NEIGHBOUR_TAIL} eight-step frames measured")
        elif max(lanes[lane]) > LATENCY_LIMIT:
            over = sum(1 for v in lanes[lane] if v > LATENCY_LIMIT)
            failures.append(f"lane {lane}: {over} frames over {LATENCY_LIMIT} cycles, at most {max(lanes[lane])}")
    order_errors = [0] * 4
    for sink in e.sinks:
        stamps = [f.user["ts_ingress"] for f in sink.frames]
        order_errors[sink.lane] = sum(1 for a, b in zip(stamps, stamps[1:]) if not 0 < (b - a) % 2**32 < 2**31)
    if any(order_errors):
        failures.append(f"frames out of port order: {order_errors}")
    buffer_drops = [rx[(port, RX_DROP_BUF_FULL)] for port in range(4)]
    if any(buffer_drops):
        failures.append(f"frames dropped for buffer space, per port {buffer_drops}")
    if perr[P.PERR_BUDGET] != len(long_frames):
        failures.append(f"{perr[P.PERR_BUDGET]} budget errors for {len(long_frames)} budget frames")
    if len(e.sinks[3].frames) != count - len(long_frames):
        failures.append(f"lane 3: {len(e.sinks[3].frames)} of {count - len(long_frames)} good frames out")

    # port 3, frame by frame: accepted EOP, release at the parser output, parse time
    eops = e.sources[3].eop_cycles
    slots = [slot for slot in e.monitor.slots if slot.port == 3 and slot.kind in FRAME_SLOTS]
    kinds = [P.SLOT_DROP if i in long_frames else P.SLOT_PKT for i in range(count)]
    result = {"stages": e.params["NUM_STAGES"], "limit": LATENCY_LIMIT, "budget_spacing": SPARSE_BUDGET_SPACING,
              "idle_cycle_every_frames": pace, "port3_frames": count, "port3_short_steps": short_steps.pop(),
              "neighbour_frames": count + NEIGHBOUR_TAIL,
              "buffer_drops_per_port": buffer_drops, "budget_errors": perr[P.PERR_BUDGET], "tx_drops": sum(tx.values()),
              "lanes": {lane: latency_figures(values) for lane, values in lanes.items() if values},
              "tolerance_slots_per_long_frame": LOSS_TOLERANCE_SLOTS}

    # neighbour frames over the limit, by the last long frame whose EOP came before theirs
    over = sorted((e.scoreboard.eop_cycle[pkt_id], v) for pkt_id, lane, v in e.scoreboard.latency
                  if lane < 3 and v > LATENCY_LIMIT)
    if over and len(eops) == count:
        groups = {}
        for eop, value in over:
            behind = [i for i in long_frames if eops[i] < eop]
            key = behind[-1] if behind else None
            group = groups.setdefault(key, {"frame": key, "long_eop": eops[key] if behind else None,
                                            "over": 0, "eop_cycles": [eop, eop], "max": value})
            group["over"] += 1
            group["eop_cycles"][1] = eop
            group["max"] = max(group["max"], value)
        result["over_limit_by_long_frame"] = list(groups.values())
    if len(eops) != count or [slot.kind for slot in slots] != kinds:
        failures.append(f"port 3: {len(eops)} EOPs and {len(slots)} slots for {count} frames, or slots out of "
                        "their kinds, so the loss cannot be measured")
        dut._log.info("%s: %s", name, result)
        record_result(f"{name}_{result['stages']}_stages", result)
        assert not failures, "\n".join(failures)
    last_neighbour_eop = min(e.sources[port].eop_cycles[-1] for port in range(3))
    if slots[-1].cycle >= last_neighbour_eop:
        failures.append(f"port 3 released its last frame in cycle {slots[-1].cycle}, after the other ports "
                        f"stopped in cycle {last_neighbour_eop}, so part of its backlog drained without load")

    lag = [slot.cycle - eop for slot, eop in zip(slots, eops)]
    parse_cycles = [slot.ts_pipe + 1 - slot.ts_ingress for slot in slots]
    reference = median(parse_cycles[WARM_UP:long_frames[0]])
    events = []
    for i in long_frames:
        before = median(lag[i - LAG_SPAN:i])
        after = median(lag[i + LAG_SETTLE:i + LAG_SETTLE + LAG_SPAN])
        events.append({"frame": i, "parse_cycles": parse_cycles[i], "extra_parse_cycles": parse_cycles[i] - reference,
                       "stated_cost_slots": round((parse_cycles[i] - reference) / LINE_RATE_CYCLES, 2),
                       "loss_slots": round((after - before) / LINE_RATE_CYCLES, 2)})
    loss = (median(lag[-LAG_SPAN:]) - median(lag[WARM_UP:long_frames[0]])) / LINE_RATE_CYCLES
    cost = round(sum(event["stated_cost_slots"] for event in events), 2)
    window = slots[-1].cycle - slots[0].cycle + 1
    egress = [(f.sof_cycle, f.eop_cycle) for f in e.sinks[3].frames]
    result.update({
        "reference_parse_cycles": reference, "long_frames": events,
        "lag_cycles": {"before_first_long": median(lag[WARM_UP:long_frames[0]]), "end": median(lag[-LAG_SPAN:])},
        "loss_slots": loss, "stated_cost_slots": cost,
        "offered_per_cycle": round(count / (eops[-1] - eops[0] + LINE_RATE_CYCLES), 4),
        "delivered_per_cycle": round(count / window, 4),
        "egress_good_per_cycle": round(len(egress) / (egress[-1][1] - egress[0][0] + 1), 4) if egress else None})
    dut._log.info("%s: %s", name, result)
    record_result(f"{name}_{result['stages']}_stages", result)

    # loss against the stated cost
    first = events[0]
    if abs(first["loss_slots"] - first["stated_cost_slots"]) > LOSS_TOLERANCE_SLOTS:
        failures.append(f"the first long frame cost port 3 {first['loss_slots']} slots, a quarter of its "
                        f"{first['extra_parse_cycles']} extra parse cycles is {first['stated_cost_slots']} "
                        f"(tolerance {LOSS_TOLERANCE_SLOTS})")
    if loss > cost + LOSS_TOLERANCE_SLOTS * len(events):
        failures.append(f"port 3 lost {loss} slots over {len(events)} long frames, above the stated cost of "
                        f"{cost} and its tolerance of {LOSS_TOLERANCE_SLOTS * len(events)}")
    assert not failures, "\n".join(failures)


# scratch containers that the last stage copies into the egress queue and mirror session
MARK_FIRST_STEP = 10
MARK_LAST_STEP = 11


def mark_copy(fw, stages):
    """The busy program's action of the last stage, also copying the two mark containers."""
    stage = stages - 1
    fw.action_word(stage, setups.ACT_COUNT, S.action_word(
        [S.op(S.ALU_ADD, P.H(20), src=stage + 1),
         S.op(S.ALU_SET, P.B(P.B_EGRESS_QUEUE), width=4, src_kind=S.SRC_CONTAINER, src=P.B(MARK_FIRST_STEP)),
         S.op(S.ALU_SET, P.B(P.B_MIRROR_SESSION), src_kind=S.SRC_CONTAINER, src=P.B(MARK_LAST_STEP))],
        cntmtr=S.cntmtr_ctl(cnt_index=S.index_sel(S.IDX_ACTION_DATA))))


def marked_graph(fw):
    """The basic graph's Ethernet, TCP and UDP entries again, with one more extract each: the
    last byte of the destination MAC and the low byte of the source port into the marks."""
    for index, fields in enumerate(graph.entries()):
        if fields["value_state"] == graph.ETH:
            mark = (5, 1, P.B(MARK_FIRST_STEP))
        elif fields["value_state"] in (graph.TCP, graph.UDP):
            mark = (1, 1, P.B(MARK_LAST_STEP))
        else:
            continue
        fw.parser_entry(index, **{**fields, "extracts": fields.get("extracts", []) + [mark]})


@cocotb.test()
async def latency_commit(dut):
    """A commit under line-rate traffic on four ports: no frame is lost, admission goes on
    while the stages copy the action words, and the parser pauses only for the frames it is
    still parsing.

    The pause runs from the ts_ingress of the last old-epoch frame to that of the first
    new-epoch frame. It may last the parse time (ts_pipe + 1 - ts_ingress) of the longest frame
    in flight, a frame whose ts_pipe is not below the pause's start. Parsed old-epoch frames
    that wait for older frames of their port may leave after the first new-epoch admission.
    The commit adds extracts to the first step of every frame and to the last step of the TCP
    and UDP frames, which the last stage copies into the egress queue and mirror session, so an
    old-epoch frame that is still parsed when the parser takes the new configuration reaches
    the egress with the wrong queue or mirror session.
    """
    e = await bring_up(dut, 28, 400000, [setups.lookup_program, setups.busy_program, mark_copy])
    use_tags(e)
    rng = random.Random(28)
    templates = short_frames(FrameMaker(28), 64)
    count = 800
    for i in range(count):
        for port in range(4):
            e.sources[port].send(mac.good(tagged(rng.choice(templates), i)), gap=LINE_RATE_CYCLES - 2)
    start = e.harness.cycle
    await setups.load(e.lgs, marked_graph)
    await e.harness.cycles(max(0, start + count - e.harness.cycle))
    commit_cycle = e.harness.cycle
    assert await e.lgs.commit() == 2
    answered = e.harness.cycle - commit_cycle
    e.harness.extend(100000)
    await e.scoreboard.drain()
    await e.lgs.wait_commit_done()
    await e.scoreboard.settle_buffer_drops(e.lgs)
    e.scoreboard.check_accounting()
    rx, _, tx = await e.scoreboard.check_counters(e.lgs)
    e.scoreboard.check_sinks()

    frames = [slot for slot in e.monitor.slots if slot.kind in FRAME_SLOTS and slot.cycle > commit_cycle - 400]
    old = [slot for slot in frames if slot.epoch == 1]
    new = [slot for slot in frames if slot.epoch == 0]
    last_old = max(slot.ts_ingress for slot in old)
    first_new = min(slot.ts_ingress for slot in new)
    last_old_out = max(slot.ts_pipe for slot in old)
    in_flight = [slot for slot in old if slot.ts_pipe >= last_old]
    longest = max(slot.ts_pipe + 1 - slot.ts_ingress for slot in in_flight)
    pause = first_new - last_old
    old_out_after_resume = sum(1 for slot in old if slot.ts_pipe >= first_new)
    marked = [frame.user for sink in e.sinks for frame in sink.frames]
    marked = [sum(1 for user in marked if user[name]) for name in ("queue", "mirror_session")]
    offset = old[-1].cycle - old[-1].ts_pipe
    during_copy = sum(1 for slot in old if slot.ts_ingress + offset > commit_cycle + COMMIT_WRITE_CYCLES)
    latencies = [v for _, _, v in e.scoreboard.latency]
    result = {"stages": e.params["NUM_STAGES"], "frames": 4 * count, "egress_frames": sum(e.scoreboard.received),
              "rx_drops": sum(rx.values()), "tx_drops": sum(tx.values()),
              "commit_answered_cycles": answered, "pause_cycles": pause,
              "longest_in_flight_parse_cycles": longest, "frames_in_flight": len(in_flight),
              "drain_cycles": last_old_out + 1 - last_old, "resume_after_last_old_out": first_new - last_old_out,
              "old_out_after_resume": old_out_after_resume, "frames_marked_queue_session": marked,
              "old_admitted_after_commit_write": during_copy,
              "last_old_admitted_after_commit_cycles": last_old + offset - commit_cycle,
              "latency": latency_figures(latencies)}
    dut._log.info("commit under traffic: %s", result)
    record_result(f"latency_commit_{e.params['NUM_STAGES']}_stages", result)
    failures = list(e.scoreboard.errors[:10])
    if result["egress_frames"] != 4 * count or result["rx_drops"] or result["tx_drops"]:
        failures.append(f"{result['egress_frames']} of {4 * count} frames out, {result['rx_drops']} dropped at "
                        f"the ports, {result['tx_drops']} at the egress")
    if last_old + offset - commit_cycle < COPY_CYCLES:
        failures.append(f"the last old-epoch frame was admitted {last_old + offset - commit_cycle} cycles after "
                        f"the commit started, before the {COPY_CYCLES}-cycle copy of the stages could end")
    if pause <= 0:
        failures.append(f"an old-epoch frame was admitted {-pause} cycles after the first new-epoch frame")
    if pause > longest:
        failures.append(f"admission paused {pause} cycles at the commit, the longest frame in flight "
                        f"took {longest} cycles to parse")
    if not all(marked):
        failures.append(f"frames with a queue and with a mirror session from the new parse configuration: "
                        f"{marked}, so the parse of the frames around the commit went partly unchecked")
    assert not failures, "\n".join(failures)


# 100 Gb/s at 600 MHz, and the preamble, start and gap bytes that each frame adds on the line
LINE_BYTES_PER_CYCLE = 100e9 / 8 / 600e6
LINE_OVERHEAD = 20
JUMBO_LENGTHS = (9000, 9216)
# cycles that the egress lane may leave between two frames, with margin, and the cycles after
# its admission in which a frame's window is fetched, for the figures
LANE_SLACK = 2
FETCH_WINDOW = 8


def beats(frame):
    return -(-len(frame) // mac.BEAT_BYTES)


def line_cycles(length):
    """Cycles that a frame of `length` bytes takes on a 100 Gb/s line; 64 bytes give 4."""
    return round((length + LINE_OVERHEAD) / LINE_BYTES_PER_CYCLE)


def sized_kind(maker, kind, length):
    """A frame of SHORT_KINDS `kind` with a payload that makes it exactly `length` bytes."""
    header = len(maker.make(kind, payload=bytes(128))) - 128
    frame = maker.make(kind, payload=maker.rng.randbytes(length - header))
    assert len(frame) == length, f"{kind}: {len(frame)} bytes for {length}"
    return frame


def bank_wait_schedule(rng, maker, config, port, jumbos):
    """Frames of one port with their start cycles: runs of 64-byte frames between jumbo frames.

    Each frame starts one line time after the one before. A frame is held back when it would
    end before the egress lane has sent the frame ahead of it, because its latency would then
    measure the lane and not the block. That happens only behind a jumbo, so a jumbo is
    followed by idle cycles and then a run of up to twelve 64-byte frames whose window fetches
    meet the jumbo's payload reads. The run ends in the next jumbo, whose writes meet the
    fetches of the last 64-byte frames. A jumbo right behind a jumbo is fetched while the first
    one is sent.
    """
    frames = []
    start = rng.randrange(400)
    previous = None
    for _ in range(jumbos):
        run = [short_frames(maker, 1)[0] for _ in range(rng.randrange(13))]
        jumbo = sized_kind(maker, rng.choice(SHORT_KINDS), rng.randint(*JUMBO_LENGTHS))
        for frame in run + [jumbo]:
            result = parse(config, frame, port)
            assert result.steps <= 8 and result.perr == P.PERR_NONE, f"frame takes {result.steps} steps"
            if previous is not None:
                last_start, last_beats = previous
                start = max(last_start + line_cycles(len(frames[-1][1])),
                            last_start + 2 * last_beats + LANE_SLACK - beats(frame))
            frames.append((start, frame))
            previous = (start, beats(frame))
    return frames


@cocotb.test()
async def latency_bank_wait(dut):
    """Jumbo and 64-byte frames at line rate on four ports with the traffic manager always
    ready: every frame leaves within 200 cycles of its accepted EOP, also when its window
    fetch meets the ingress writes and the egress payload reads of its own port buffer.
    """
    e = await bring_up(dut, 33, 400000, [setups.lookup_program, setups.busy_program])
    rng = random.Random(33)
    maker = FrameMaker(33)
    config = e.model.config.parser(1)
    for sink in e.sinks:
        sink.backpressure(1.0)
    schedules = [bank_wait_schedule(rng, maker, config, port, 24) for port in range(4)]

    async def feed(port, schedule):
        await e.harness.cycles(schedule[0][0])
        for (start, frame), (next_start, _) in zip(schedule, schedule[1:] + [(None, None)]):
            gap = 0 if next_start is None else next_start - start - beats(frame)
            assert gap >= 0
            e.sources[port].send(mac.good(frame), gap=gap)

    feeds = [cocotb.start_soon(feed(port, schedule)) for port, schedule in enumerate(schedules)]
    for task in feeds:
        await task
    span = max(schedule[-1][0] for schedule in schedules)
    e.harness.extend(span + 100000)
    await e.finish()

    # per frame: EOP accepted, admission and parser output from the slot, first egress beat
    offsets = {slot.cycle - slot.ts_pipe for slot in e.monitor.slots}
    slots = {(slot.port, slot.ts_ingress): slot for slot in e.monitor.slots if slot.kind == P.SLOT_PKT}
    rows = []
    for port, schedule in enumerate(schedules):
        source, sink = e.sources[port], e.sinks[port]
        assert len(source.eop_cycles) == len(schedule) == len(sink.frames), \
            f"port {port}: {len(schedule)} frames sent, {len(source.eop_cycles)} EOPs, {len(sink.frames)} out"
        streams = [(f.sof_cycle, f.eop_cycle) for f in sink.frames if f.eop_cycle - f.sof_cycle > 100]
        jumbo_writes = [(first, last) for first, last in zip(source.sop_cycles, source.eop_cycles)
                        if last - first > 100]
        for (_, frame), eop, out in zip(schedule, source.eop_cycles, sink.frames):
            slot = slots[(port, out.user["ts_ingress"])]
            admitted = slot.ts_ingress + (slot.cycle - slot.ts_pipe)
            steps = parse(config, frame, port).steps
            rows.append({"jumbo": len(frame) > 64, "latency": out.sof_cycle - eop,
                         "to_admission": admitted - eop, "parse": slot.ts_pipe + 1 - slot.ts_ingress,
                         "beyond_steps": slot.ts_pipe + 1 - slot.ts_ingress - STEP_CYCLES * steps,
                         "behind_stream": any(first <= admitted + FETCH_WINDOW and admitted <= last
                                              for first, last in streams),
                         "beside_jumbo_writes": any(first <= admitted + FETCH_WINDOW and admitted <= last
                                                    for first, last in jumbo_writes)})
    measured = [v for _, _, v in e.scoreboard.latency]
    assert sorted(measured) == sorted(row["latency"] for row in rows), "scoreboard and sinks disagree on latency"

    def figures(selected):
        values = sorted(row["latency"] for row in selected)
        if not values:
            return None
        return {"frames": len(values), "min": values[0], "median": values[len(values) // 2],
                "p99": values[min(len(values) - 1, len(values) * 99 // 100)], "max": values[-1],
                "mean": round(sum(values) / len(values), 1),
                "over_limit": sum(1 for v in values if v > LATENCY_LIMIT),
                "max_to_admission": max(row["to_admission"] for row in selected),
                "max_parse": max(row["parse"] for row in selected),
                "parse_beyond_steps": [min(row["beyond_steps"] for row in selected),
                                       max(row["beyond_steps"] for row in selected)]}

    histogram = {}
    for row in rows:
        low = row["latency"] // 8 * 8
        histogram[f"{low}-{low + 7}"] = histogram.get(f"{low}-{low + 7}", 0) + 1
    result = {"stages": e.params["NUM_STAGES"], "limit": LATENCY_LIMIT, "frames": len(rows),
              "cycles": span, "clock_offsets": sorted(offsets),
              "all": figures(rows),
              "jumbo": figures([row for row in rows if row["jumbo"]]),
              "short": figures([row for row in rows if not row["jumbo"]]),
              "short_behind_stream": figures([row for row in rows if not row["jumbo"] and row["behind_stream"]]),
              "jumbo_behind_stream": figures([row for row in rows if row["jumbo"] and row["behind_stream"]]),
              "behind_stream_beside_jumbo_writes": figures([row for row in rows
                                                            if row["behind_stream"] and row["beside_jumbo_writes"]]),
              "histogram": dict(sorted(histogram.items(), key=lambda item: int(item[0].split("-")[0])))}
    dut._log.info("latency with window fetches beside jumbo writes and reads: %s", result)
    record_result(f"latency_bank_wait_{result['stages']}_stages", result)
    over = result["all"]["over_limit"]
    assert not over, f"{over} of {len(rows)} frames over {LATENCY_LIMIT} cycles, at most {result['all']['max']}"


class FlowPool:
    """Keys by state: hot keys are installed and in traffic, cold keys are installed only."""

    def __init__(self, maker, miss_frames):
        self.maker = maker
        self.hot = []
        self.cold = []
        self.miss_frames = miss_frames

    def new_flow(self):
        frame = self.maker.sized(64)
        return setups.exact_key(setups.flow_of(frame)), frame


async def feed_traffic(e, pool, stop, rng):
    """Keep every port at line rate with hot keys and misses."""
    while not stop["now"]:
        await FallingEdge(e.dut.clk)
        for source in e.sources:
            if len(source.queue) < 4:
                if pool.hot and rng.random() < 0.8:
                    frame = rng.choice(pool.hot)[1]
                else:
                    frame = rng.choice(pool.miss_frames)
                source.send(mac.good(frame), gap=LINE_RATE_CYCLES - 2)


class Handshakes:
    """Cycles of the W and AR handshakes on the AXI4-Lite port, sampled before each edge."""

    def __init__(self, dut, harness):
        self.dut = dut
        self.harness = harness
        self.writes = []
        self.reads = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                self.writes.append(self.harness.cycle)
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                self.reads.append(self.harness.cycle)


async def timed_insert(lgs, harness, handshakes, key, action, data):
    """Insert, timed from the data handshake of the last descriptor write.

    Returns the response, the cycles from the push to the data of the first read that saw
    it, and the address handshakes of the last read that did not see it and of the first
    read that did, each counted from that write handshake.
    """
    responses = await lgs.run(enc.args(enc.exact_key(key), 2))
    assert all(r.status == enc.ST_OK for r in responses)
    words = enc.exact_insert(0, key, action, data)[-1]
    lgs._tagged([words])
    expect = lgs.model.execute([words])[0]
    writes_before = len(handshakes.writes)
    resp = await lgs.push(words)
    assert resp == regs.RESP_OKAY
    assert len(handshakes.writes) == writes_before + 4, "descriptor write handshakes not seen"
    write_cycle = handshakes.writes[-1]
    start = harness.cycle
    not_seen = None
    while True:
        status = await lgs.read(regs.RSP_STATUS)
        address_cycle = handshakes.reads[-1] - write_cycle
        if status & RSP_VALID:
            break
        not_seen = address_cycle
    cycles = harness.cycle - start
    rsp = await lgs.pop()
    assert expect.check(rsp), f"insert answered {rsp.name} moves {rsp.moves}, model {expect.response}"
    expect.accept(rsp)
    return rsp, cycles, not_seen, address_cycle


@cocotb.test()
async def cuckoo_inserts(dut):
    """1,000 timed inserts under line-rate traffic on four ports, from the starting load up to 90%."""
    e = await bring_up(dut, 24, 8000000, [setups.lookup_program, setups.busy_program])
    rng = random.Random(24)
    maker = FrameMaker(24)
    capacity = 4 * e.params["EXACT_DEPTH"]
    timed = 1000
    target = int(0.9 * capacity)
    start_load = target - timed
    pool = FlowPool(maker, [maker.sized(64) for _ in range(32)])

    # fill to the starting load without traffic, descriptors pipelined
    installed = 0
    full = 0
    while installed < start_load:
        flows = [pool.new_flow() for _ in range(min(64, start_load - installed))]
        descriptors = []
        for number, (key, _) in enumerate(flows):
            descriptors += enc.exact_insert(0, key, setups.ACT_EGRESS, 4 + number % 200)
        responses = [r for r in await e.lgs.run(descriptors) if r.opcode == enc.OP_EXACT_INSERT]
        for flow, rsp in zip(flows, responses):
            if rsp.status == enc.ST_OK:
                installed += 1
                (pool.hot if installed % 16 == 0 else pool.cold).append(flow)
            else:
                full += 1
    dut._log.info("filled to %d of %d entries, %d FULL", installed, capacity, full)

    stop = {"now": False}
    handshakes = Handshakes(dut, e.harness)
    cocotb.start_soon(feed_traffic(e, pool, stop, rng))
    await e.harness.cycles(200)
    timings = []
    not_seen = []
    seen = []
    moves_seen = []
    for number in range(timed):
        key, frame = pool.new_flow()
        rsp, cycles, last_miss, first_hit = await timed_insert(e.lgs, e.harness, handshakes, key,
                                                               setups.ACT_EGRESS, 4 + number % 200)
        timings.append(cycles)
        seen.append(first_hit)
        if last_miss is not None:
            not_seen.append(last_miss)
        if rsp.status == enc.ST_FULL:
            full += 1
            continue
        assert rsp.status == enc.ST_OK, f"insert {number} at load {installed / capacity:.3f}: {rsp.name}"
        installed += 1
        moves_seen.append(rsp.moves)
        (pool.hot if number % 3 == 0 else pool.cold).append((key, frame))
    stop["now"] = True
    await e.finish()
    limit = INSERT_LIMIT + INSERT_PATH
    # a response is certainly late when a read whose address handshake came `limit` or more
    # cycles after the write handshake did not see it
    result = {"inserts": len(timings), "max_cycles": max(timings), "mean_cycles": round(sum(timings) / len(timings), 1),
              "over_limit": sum(1 for t in timings if t > limit),
              "max_not_seen_read": max(not_seen, default=None), "max_first_seen_read": max(seen),
              "mean_first_seen_read": round(sum(seen) / len(seen), 1),
              "late": sum(1 for t in not_seen if t >= limit), "max_moves": max(moves_seen, default=0),
              "full": full, "start_load": round(start_load / capacity, 3),
              "final_load": round(installed / capacity, 3), "limit": limit, "exact_depth": e.params["EXACT_DEPTH"],
              "egress_frames": sum(e.scoreboard.received)}
    dut._log.info("cuckoo inserts: %s", result)
    record_result("cuckoo_inserts", result)
    assert result["late"] == 0, f"{result['late']} inserts not visible to a read {limit} cycles after the push"
    assert installed >= target, f"the table reached {result['final_load']} load, {full} inserts answered FULL"
    assert result["over_limit"] == 0, f"{result['over_limit']} inserts took over {limit} cycles"


@cocotb.test()
async def sim_speed(dut):
    """Simulated cycles per second, idle and under line-rate traffic through every stage.

    Rates are given per wall-clock second and per second of processor time of the simulator
    process, which does not depend on the load of the machine.
    """
    e = await bring_up(dut, 26, 400000, [setups.lookup_program, setups.busy_program])
    maker = FrameMaker(26)
    templates = short_frames(maker, 16)
    figures = {"stages": e.params["NUM_STAGES"]}

    async def measure(name, cycles):
        first = e.harness.cycle
        wall, cpu = time.perf_counter(), time.process_time()
        await e.harness.cycles(cycles)
        done = e.harness.cycle - first
        figures[f"{name}_cycles_per_second"] = round(done / (time.perf_counter() - wall), 1)
        figures[f"{name}_cycles_per_cpu_second"] = round(done / (time.process_time() - cpu), 1)

    await measure("idle", 2000)
    for port in range(4):
        for i in range(600):
            e.sources[port].send(mac.good(templates[(port + i) % len(templates)]), gap=LINE_RATE_CYCLES - 2)
    await measure("traffic", 2000)
    e.harness.extend(100000)
    await e.finish()
    dut._log.info("simulation speed: %s", figures)
    record_result(f"sim_speed_{e.params['NUM_STAGES']}_stages", figures)
