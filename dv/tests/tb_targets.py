import random
import time
from functools import partial

import cocotb
import env  # noqa: F401, before the model imports
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from lgsmodel import encoder as enc
from lgsmodel import phv as P
from lgsmodel import stage as S
from lgsmodel.deparser import HDR_ID_BITS, TX_DROP_ACTION, TX_DROP_PARSE
from lgsmodel.ingress import RX_FCS, RX_KEEP, RX_KEEP_LAST, RX_NO_EOP, RX_NO_SOP, RX_RUNT
from lgsmodel.parser import parse
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

import setups
from common import record_result
from env import mac, regs
from env.lgs import RSP_VALID, CommandFailed
from env.monitor import FRAME_SLOTS, SLOT_SCRUB
from env.top import Env
from env.traffic import FrameMaker
from tests.cases import basic_graph as graph
from tests.cases import parse_budget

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

# The latency limit is asserted after every other check of a case, behind this tag, so that a
# known issue of the limit waives that assertion alone.
LATENCY_TAG = "latency limit:"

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


def assert_checks(failures):
    assert not failures, "\n".join(failures)


def assert_latency(failures):
    assert not failures, f"{LATENCY_TAG} " + "\n".join(failures)


def latency_over(name, values, stages):
    """The failure of the limit over `values`, if any; above eight stages the figure is only reported."""
    if stages > 8 or not values or max(values) <= LATENCY_LIMIT:
        return []
    over = sum(1 for v in values if v > LATENCY_LIMIT)
    return [f"{over} of {len(values)} {name} over {LATENCY_LIMIT} cycles, {min(values)} to {max(values)}"]


def budgeted_latency(e):
    """Latencies of the egress frames that parsed in at most eight steps without error, and of the others."""
    budgeted, others = [], []
    for pkt_id, _, value in e.scoreboard.latency:
        pkt = e.model.packets[pkt_id]
        result = parse(e.model.config.parser(pkt.epoch), pkt.frame, pkt.port)
        (budgeted if result.steps <= 8 and result.perr == P.PERR_NONE else others).append(value)
    return budgeted, others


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
    assert_latency(latency_over("frames", values, stages))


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


async def settle(e):
    """Drain the traffic and run the scoreboard's end checks, which report to its errors; returns
    the drop and parse error counters."""
    await e.scoreboard.drain()
    if e.scoreboard.allow_buffer_drops:
        await e.scoreboard.settle_buffer_drops(e.lgs)
    e.scoreboard.check_accounting()

    # the counter of every stage against the model, so a dropped frame that reached a stage shows
    try:
        await e.scoreboard.read_back_state(e.lgs)
    except CommandFailed as failure:
        e.scoreboard.error(f"state read back: {failure}")
    rx, perr, tx = await e.scoreboard.check_counters(e.lgs)
    e.scoreboard.check_sinks()
    return rx, perr, tx


def lane_order_errors(e):
    """Per lane, the frames whose dispatch stamp does not rise, which means that frames of one
    port passed each other."""
    errors = []
    for sink in e.sinks:
        stamps = [f.user["ts_ingress"] for f in sink.frames]
        errors.append(sum(1 for a, b in zip(stamps, stamps[1:]) if not 0 < (b - a) % 2**32 < 2**31))
    return errors


async def line_rate(e, frames_per_port, bad_fraction, seed, budget=False, templates=None, parse_kinds=None):
    """Four ports, one 64-byte slot every four cycles each; returns per-run figures.

    Bad frames are malformed at the MAC level, or drawn uniformly from the MAC-level kinds and
    the builders of `parse_kinds` (frames that end in a parse error), or with `budget`
    well-formed frames that exhaust the parse budget. With `budget` every frame is tagged, so
    the scoreboard stays exact when ports drop frames for buffer space. The scoreboard is
    checked by the caller after the figures are recorded.
    """
    rng = random.Random(seed)
    maker = FrameMaker(seed)
    templates = templates or short_frames(maker, 64)
    config = e.model.config.parser(e.model.epoch & 1)
    for frame in templates:
        result = parse(config, frame, 0)
        assert result.steps <= 8 and result.perr == P.PERR_NONE, f"template takes {result.steps} steps"
    parse_kinds = parse_kinds or {}
    kinds = mac.MALFORMED_KINDS + tuple(parse_kinds)
    drawn = dict.fromkeys(kinds, 0)
    good = 0
    bad = 0
    parse_out = 0
    parse_dropped = 0
    if budget:
        use_tags(e)
    for port in range(4):
        for i in range(frames_per_port):
            frame = rng.choice(templates)
            if budget:
                frame = tagged(frame, i)
            if budget and rng.random() < bad_fraction:
                beats = mac.good(tagged(budget_frame(rng), i))
                bad += 1
            elif not budget and rng.random() < bad_fraction:
                kind = rng.choice(kinds)
                drawn[kind] += 1
                bad += 1
                if kind in parse_kinds:
                    frame = parse_kinds[kind](rng)
                    beats = mac.good(frame)
                    dropped = parse(config, frame, port).kind == P.SLOT_DROP
                    parse_out += not dropped
                    parse_dropped += dropped
                else:
                    beats = mac.malformed(kind, frame, rng)
                    good += kind == "sop_inside"
            else:
                beats = mac.good(frame)
                good += 1
            slots = -(-len(beats) // 2)
            e.sources[port].send(beats, gap=LINE_RATE_CYCLES * slots - len(beats))
    e.harness.extend(40 * frames_per_port * 4 + 100000)
    rx, perr, tx = await settle(e)
    sops = sorted(c for s in e.sources for c in s.sop_cycles)
    eops = sorted(c for s in e.sources for c in s.eop_cycles)
    frames = sorted((f.sof_cycle, f.eop_cycle) for sink in e.sinks for f in sink.frames)
    for text in e.scoreboard.errors[:20]:
        e.dut._log.warning("scoreboard: %s", text)

    order_errors = lane_order_errors(e)
    ingress_window = eops[-1] - sops[0] + 1
    egress_window = frames[-1][1] - frames[0][0] + 1
    budgeted, others = budgeted_latency(e)
    if len(budgeted) + len(others) != len(frames):
        e.scoreboard.error(f"latency of {len(budgeted) + len(others)} of {len(frames)} egress frames measured")
    result = {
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
        "stages": e.params["NUM_STAGES"],
        "limit": LATENCY_LIMIT,
        "latency_measured": len(budgeted) + len(others),
        "latency_eight_steps": latency_figures(budgeted) if budgeted else None,
    }
    if bad and not budget:
        result.update({"kinds_drawn": drawn, "parse_errors": {code: perr[code] for code in range(1, regs.PERR_CODES)},
                       "parse_error_frames_out": parse_out, "parse_error_frames_dropped": parse_dropped,
                       "latency_parse_errors": latency_figures(others) if others else None})
    return result, budgeted


@cocotb.test()
async def line_rate_64(dut):
    """10,000 back-to-back 64-byte frames on four ports, all stages active, zero drops."""
    e = await bring_up(dut, 22, 200000, [setups.lookup_program, setups.busy_program])
    result, budgeted = await line_rate(e, 2500, 0.0, 22)
    dut._log.info("line rate: %s", result)
    record_result(f"line_rate_{e.params['NUM_STAGES']}_stages", result)
    assert not any(result["lane_order_errors"]), f"frames out of port order: {result['lane_order_errors']}"
    e.scoreboard.assert_clean()
    assert result["egress_frames"] == 10000, f"{result['egress_frames']} of 10000 frames came out"
    assert result["rx_drops"] == 0 and result["tx_drops"] == 0, "frames dropped"
    assert result["ingress_stalls"] == 0, "ingress tready withdrawn"
    assert result["egress_per_cycle"] >= 0.99, f"egress {result['egress_per_cycle']} packets per cycle"
    assert_latency(latency_over("frames of at most eight parse steps", budgeted, result["stages"]))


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
    result, budgeted = await line_rate(e, 2500, 0.0, 32, templates=templates)
    dut._log.info("line rate at eight steps: %s", result)
    record_result(f"line_rate_eight_steps_{e.params['NUM_STAGES']}_stages", result)
    assert not any(result["lane_order_errors"]), f"frames out of port order: {result['lane_order_errors']}"
    e.scoreboard.assert_clean()
    assert result["egress_frames"] == 10000, f"{result['egress_frames']} of 10000 frames came out"
    assert result["rx_drops"] == 0 and result["tx_drops"] == 0, "frames dropped"
    assert result["ingress_stalls"] == 0, "ingress tready withdrawn"
    assert result["egress_per_cycle"] >= 0.99, f"egress {result['egress_per_cycle']} packets per cycle"
    assert_latency(latency_over("frames of at most eight parse steps", budgeted, result["stages"]))


@cocotb.test()
async def line_rate_budget(dut):
    """One frame in ten exhausts the parse budget: good frames all come out, the loss is reported."""
    e = await bring_up(dut, 25, 200000, [setups.lookup_program, setups.busy_program], budget_graph)
    result, _ = await line_rate(e, 2500, 0.1, 25, budget=True)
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
    assert_checks(failures)


@cocotb.test()
async def line_rate_malformed(dut):
    """One slot in ten malformed: no good frame is lost and good throughput keeps up."""
    e = await bring_up(dut, 23, 200000, [setups.lookup_program, setups.busy_program])
    result, budgeted = await line_rate(e, 2500, 0.1, 23)
    dut._log.info("line rate with malformed frames: %s", result)
    record_result(f"line_rate_malformed_{e.params['NUM_STAGES']}_stages", result)
    assert not any(result["lane_order_errors"]), f"frames out of port order: {result['lane_order_errors']}"
    e.scoreboard.assert_clean()
    assert result["egress_frames"] == result["good_frames"], "good frames lost"
    assert result["buffer_drops"] == 0, "good frames dropped for buffer space"
    assert result["ingress_stalls"] == 0, "ingress tready withdrawn"
    ratio = result["egress_frames"] / result["egress_window_cycles"] / result["offered_good_per_cycle"]
    assert ratio >= 0.99, f"good throughput {ratio:.4f} of offered"
    assert_latency(latency_over("frames of at most eight parse steps", budgeted, result["stages"]))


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
    last_neighbour_eop = min(e.sources[port].eop_cycles[-1] for port in range(3))
    beside = sum(1 for slot in e.monitor.slots
                 if slot.port == 3 and slot.kind == P.SLOT_DROP and slot.cycle <= last_neighbour_eop)
    result = {"stages": e.params["NUM_STAGES"], "limit": LATENCY_LIMIT, "budget_gap_cycles": budget_gap,
              "egress_per_lane": [len(sink.frames) for sink in e.sinks],
              "buffer_drops_per_port": [rx[(port, RX_DROP_BUF_FULL)] for port in range(4)],
              "budget_errors": perr[P.PERR_BUDGET], "budget_frames_parsed_beside": beside,
              "lanes": {lane: latency_figures(values) for lane, values in lanes.items() if values}}
    failures = list(e.scoreboard.errors[:10])
    if budget_gap and not beside:
        failures.append(f"no budget frame of port 3 left the parser before cycle {last_neighbour_eop}, in which "
                        f"ports 0 to 2 stopped, so no eight-step frame was measured beside one "
                        f"({perr[P.PERR_BUDGET]} budget errors in all)")
    late = []
    for lane in range(3):
        if len(lanes[lane]) != count:
            failures.append(f"lane {lane}: {len(lanes[lane])} of {count} eight-step frames measured")
        late += latency_over(f"eight-step frames of lane {lane}", lanes[lane], result["stages"])
    return result, failures, late


def conclude(dut, name, text, result, failures, late):
    """Log and record the figures of a case, then assert its checks and, last, the latency limit."""
    dut._log.info("%s: %s", text, result)
    record_result(f"{name}_{result['stages']}_stages", result)
    assert_checks(failures)
    assert_latency(late)


@cocotb.test()
async def latency_budget_neighbour(dut):
    """Port 3 sends budget-exhausting frames back to back beside eight-step frames at line rate
    on ports 0 to 2: each eight-step frame leaves within 200 cycles of its accepted EOP."""
    conclude(dut, "latency_budget_neighbour", "eight-step latency beside a budget port",
             *await budget_neighbour(dut, LINE_RATE_CYCLES, 27))


@cocotb.test()
async def latency_budget_neighbour_paced(dut):
    """As latency_budget_neighbour with one budget frame every 32 cycles, so that the steps
    offered (7 per cycle) stay within the parser's eight per cycle."""
    conclude(dut, "latency_budget_neighbour_paced", "eight-step latency beside a paced budget port",
             *await budget_neighbour(dut, 8 * LINE_RATE_CYCLES, 29))


@cocotb.test()
async def latency_eight_step_three_ports(dut):
    """The reference of the budget port cases: eight-step frames at line rate on ports 0 to 2
    alone, each within 200 cycles of its accepted EOP."""
    conclude(dut, "latency_eight_step_three_ports", "eight-step latency on three ports",
             *await budget_neighbour(dut, 0, 31))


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
    late = []
    for lane in range(3):
        if len(lanes[lane]) != count + NEIGHBOUR_TAIL:
            failures.append(f"lane {lane}: {len(lanes[lane])} of {count + NEIGHBOUR_TAIL} eight-step frames measured")
        late += latency_over(f"eight-step frames of lane {lane}", lanes[lane], e.params["NUM_STAGES"])
    order_errors = lane_order_errors(e)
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
        conclude(dut, name, name, result, failures, late)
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

    # loss against the stated cost
    first = events[0]
    if abs(first["loss_slots"] - first["stated_cost_slots"]) > LOSS_TOLERANCE_SLOTS:
        failures.append(f"the first long frame cost port 3 {first['loss_slots']} slots, a quarter of its "
                        f"{first['extra_parse_cycles']} extra parse cycles is {first['stated_cost_slots']} "
                        f"(tolerance {LOSS_TOLERANCE_SLOTS})")
    if loss > cost + LOSS_TOLERANCE_SLOTS * len(events):
        failures.append(f"port 3 lost {loss} slots over {len(events)} long frames, above the stated cost of "
                        f"{cost} and its tolerance of {LOSS_TOLERANCE_SLOTS * len(events)}")
    conclude(dut, name, name, result, failures, late)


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


# admissions of the first cycles of traffic, before every port has a frame waiting, are left
# out of the steady gap
ADMISSION_WARM_UP = 100


def largest_gap(stamps):
    stamps = sorted(stamps)
    return max((b - a for a, b in zip(stamps, stamps[1:])), default=None)


@cocotb.test()
async def latency_commit(dut):
    """A commit under line-rate traffic on four ports: no frame is lost, admission goes on
    while the stages copy the action words, and the commit takes no admission slot.

    The gap from the ts_ingress of the last old-epoch frame to that of the first new-epoch
    frame may be no longer than the longest gap between two admissions before the commit, and
    every old-epoch frame is admitted before every new-epoch one. The commit adds extracts to
    the first step of every frame and to the last step of the TCP and UDP frames, which the last
    stage copies into the egress queue and mirror session, so an old-epoch frame that is parsed
    with the new configuration reaches the egress with the wrong queue or mirror session. Every
    frame must leave within 200 cycles of its accepted EOP.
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
    offset = old[-1].cycle - old[-1].ts_pipe
    before = [slot.ts_ingress for slot in e.monitor.slots if slot.kind in FRAME_SLOTS
              and start + ADMISSION_WARM_UP < slot.ts_ingress + offset < commit_cycle]
    steady_gap = largest_gap(before)
    old_out_after_resume = sum(1 for slot in old if slot.ts_pipe >= first_new)
    marked = [frame.user for sink in e.sinks for frame in sink.frames]
    marked = [sum(1 for user in marked if user[name]) for name in ("queue", "mirror_session")]
    during_copy = sum(1 for slot in old if slot.ts_ingress + offset > commit_cycle + COMMIT_WRITE_CYCLES)
    latencies = [v for _, _, v in e.scoreboard.latency]
    result = {"stages": e.params["NUM_STAGES"], "frames": 4 * count, "egress_frames": sum(e.scoreboard.received),
              "rx_drops": sum(rx.values()), "tx_drops": sum(tx.values()),
              "commit_answered_cycles": answered, "pause_cycles": pause, "steady_admission_gap_cycles": steady_gap,
              "longest_in_flight_parse_cycles": longest, "frames_in_flight": len(in_flight),
              "drain_cycles": last_old_out + 1 - last_old, "resume_after_last_old_out": first_new - last_old_out,
              "old_out_after_resume": old_out_after_resume, "frames_marked_queue_session": marked,
              "old_admitted_after_commit_write": during_copy,
              "last_old_admitted_after_commit_cycles": last_old + offset - commit_cycle,
              "first_new_admitted_after_commit_cycles": first_new + offset - commit_cycle,
              "latency": latency_figures(latencies)}
    failures = list(e.scoreboard.errors[:10])
    if result["egress_frames"] != 4 * count or result["rx_drops"] or result["tx_drops"]:
        failures.append(f"{result['egress_frames']} of {4 * count} frames out, {result['rx_drops']} dropped at "
                        f"the ports, {result['tx_drops']} at the egress")
    if last_old + offset - commit_cycle < COPY_CYCLES:
        failures.append(f"the last old-epoch frame was admitted {last_old + offset - commit_cycle} cycles after "
                        f"the commit started, before the {COPY_CYCLES}-cycle copy of the stages could end")
    if pause <= 0:
        failures.append(f"an old-epoch frame was admitted {-pause} cycles after the first new-epoch frame")

    # the commit answers after admission has moved on, so frames admitted later must be new-epoch
    if first_new + offset - commit_cycle > answered:
        failures.append(f"the first new-epoch frame was admitted {first_new + offset - commit_cycle} cycles after "
                        f"the commit started, after its answer had been read ({answered} cycles)")
    if pause > steady_gap:
        failures.append(f"admission stopped {pause} cycles at the commit, against at most {steady_gap} "
                        "between two admissions before it")
    if not all(marked):
        failures.append(f"frames with a queue and with a mirror session from the new parse configuration: "
                        f"{marked}, so the parse of the frames around the commit went partly unchecked")
    conclude(dut, "latency_commit", "commit under traffic", result, failures,
             latency_over("frames", latencies, result["stages"]))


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


async def feed_schedules(e, schedules):
    """Send the (start cycle, frame) lists of the ports, each frame at its start cycle."""
    async def feed(port, schedule):
        await e.harness.cycles(schedule[0][0])
        for (start, frame), (next_start, _) in zip(schedule, schedule[1:] + [(None, None)]):
            gap = 0 if next_start is None else next_start - start - beats(frame)
            assert gap >= 0
            e.sources[port].send(mac.good(frame), gap=gap)

    for task in [cocotb.start_soon(feed(port, schedule)) for port, schedule in enumerate(schedules)]:
        await task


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
    await feed_schedules(e, schedules)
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
    assert result["behind_stream_beside_jumbo_writes"], \
        "no frame was fetched while its port wrote one jumbo and sent another, so the bank waits went unmeasured"
    assert_latency(latency_over("frames", [row["latency"] for row in rows], result["stages"]))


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


# the firmware calls write a share of 16 for every port, so these cases write the reset value back
RESET_SHARE = 32
LANE_CREDITS = 64
# context cycles beyond the steps: the window within 13 cycles, the step-slot wait of the
# latency budget and 10 cycles to the output register
CONTEXT_OVERHEAD = 13 + 8 + 10
LONG_STEPS = (16, 32)
LONG_FRAMES = 3000
# Rates are taken once the parser has filled, from the growth of the median lag behind the
# EOPs between the first and the last LAG_FRAMES frames. A port that keeps up ends with the lag
# it started with, give or take the step-slot wait and the store line of the latency budget.
LONG_WARM_UP = 300
LAG_FRAMES = 100
LAG_TOLERANCE = STEP_SLOT_WAIT + STORE_LINE


def reset_shares(fw):
    fw.parser_global(graph.ETH, init_off0=12, init_off1=14, shares=(RESET_SHARE,) * 4)


async def bring_up_probe(dut, seed, watchdog):
    """The probe header of the budget program ahead of the basic graph, with every share at its
    reset value, and the lookup and busy programs, in two commits (the active bank is 0)."""
    e = Env(dut, watchdog, seed=seed)
    await e.start()
    await setups.load(e.lgs, parse_budget.program)
    await e.lgs.wait_commit_done()
    await setups.load(e.lgs, reset_shares)
    for program in (setups.lookup_program, setups.busy_program):
        await setups.load(e.lgs, program, e.params["NUM_STAGES"])
    assert await e.lgs.commit() == 2
    await e.lgs.wait_commit_done()
    return e


def line_starts(length, count):
    """Start cycles of `count` frames of `length` bytes back to back on a 100 Gb/s line."""
    return [int(i * (length + LINE_OVERHEAD) / LINE_BYTES_PER_CYCLE) for i in range(count)]


def probe_frame(rng, steps):
    """A frame of the probe graph that is accepted on step `steps`, at least 64 bytes long."""
    frame = parse_budget.frame(steps)
    return frame + rng.randbytes(max(0, 64 - len(frame)))


def steady_rate(cycles):
    """Events per cycle after the first LONG_WARM_UP of them."""
    cycles = cycles[LONG_WARM_UP:]
    return (len(cycles) - 1) / (cycles[-1] - cycles[0]) if len(cycles) > 1 else 0.0


def lag_growth(eops, cycles):
    """Growth of the median lag of `cycles` behind `eops`, one to one, after the warm-up."""
    lag = [cycle - eop for eop, cycle in zip(eops, cycles)]
    return median(lag[-LAG_FRAMES:]) - median(lag[LONG_WARM_UP:LONG_WARM_UP + LAG_FRAMES])


def following_rate(eops, cycles):
    """Events per cycle at `cycles` that follow the EOPs at `eops`, one to one."""
    span = eops[-1] - eops[LONG_WARM_UP]
    return steady_rate(eops) * span / (span + lag_growth(eops, cycles))


def long_frame_bound(steps, frame_beats):
    """Frames per cycle that one port of `steps`-step frames is given with the other ports idle.

    The limits are the admission of a port at most every third cycle, eight steps per cycle,
    the share of 32 contexts, each held for the window, the steps and the output register,
    and 64 lane credits, each held from admission to the last egress beat, which is within
    200 cycles of the EOP for eight steps and three cycles later for every further step.
    """
    share = RESET_SHARE / (STEP_CYCLES * steps + CONTEXT_OVERHEAD)
    credits = LANE_CREDITS / (LATENCY_LIMIT + STEP_CYCLES * (steps - 8) + frame_beats)
    return min(1 / 3, STEPS_PER_CYCLE / steps, share, credits)


@cocotb.test()
async def long_frames_alone(dut):
    """Port 0 alone sends 3,000 frames of 16 and then 3,000 of 32 parse steps back to back on
    its 100GbE line (64 and 76 bytes, 0.248 and 0.217 frames per cycle) with every share at its
    reset value, and every frame leaves, in port order and as the model gives it.

    The port is given 0.283 frames per cycle at 16 steps and 0.233 at 32 (long_frame_bound),
    both above its line rate, so the parser output and the egress lane must keep the line rate.
    """
    e = await bring_up_probe(dut, 37, 400000)
    rng = random.Random(37)
    config = e.model.config.parser(0)
    source, sink = e.sources[0], e.sinks[0]
    for lane in e.sinks:
        lane.backpressure(1.0)

    results = {}
    failures = []
    for steps in LONG_STEPS:
        templates = [probe_frame(rng, steps) for _ in range(16)]
        for frame in templates:
            parsed = parse(config, frame, 0)
            assert (parsed.steps, parsed.perr) == (steps, P.PERR_NONE), f"frame takes {parsed.steps} steps"
        length = len(templates[0])
        assert all(len(frame) == length for frame in templates)
        starts = line_starts(length, LONG_FRAMES)
        first_eop, first_slot, first_out = len(source.eop_cycles), len(e.monitor.slots), len(sink.frames)
        first_latency = len(e.scoreboard.latency)
        for start, next_start in zip(starts, starts[1:] + [None]):
            gap = 0 if next_start is None else next_start - start - beats(templates[0])
            source.send(mac.good(rng.choice(templates)), gap=gap)
        e.harness.extend(20 * LONG_FRAMES + 100000)
        await e.scoreboard.drain()

        # rates at the ingress, the parser output and the egress
        eops = source.eop_cycles[first_eop:]
        slots = [slot for slot in e.monitor.slots[first_slot:] if slot.kind in FRAME_SLOTS]
        out = sink.frames[first_out:]
        if not len(eops) == len(slots) == len(out) == LONG_FRAMES:
            failures.append(f"{steps} steps: {LONG_FRAMES} frames sent, {len(eops)} EOPs, {len(slots)} slots, "
                            f"{len(out)} out")
            continue
        offered = steady_rate(eops)
        points = {"parser output": [slot.cycle for slot in slots], "egress": [f.sof_cycle for f in out]}
        rates = {name: following_rate(eops, cycles) for name, cycles in points.items()}
        growth = {name: lag_growth(eops, cycles) for name, cycles in points.items()}
        bound = long_frame_bound(steps, beats(templates[0]))

        # per frame: lag from EOP to the parser output, contexts and credits held
        admitted = [slot.ts_ingress + (slot.cycle - slot.ts_pipe) for slot in slots]
        parse_cycles = [slot.ts_pipe + 1 - slot.ts_ingress for slot in slots]
        credit_cycles = [f.eop_cycle + 1 - a for f, a in zip(out, admitted)]
        lag = [slot.cycle - eop for slot, eop in zip(slots, eops)]
        latency = [v for _, _, v in e.scoreboard.latency[first_latency:]]
        stamps = [f.user["ts_ingress"] for f in out]
        result = {"frame_bytes": length, "frames": LONG_FRAMES, "egress_frames": len(out),
                  "offered_per_cycle": round(offered, 4), "parsed_per_cycle": round(rates["parser output"], 4),
                  "egress_per_cycle": round(rates["egress"], 4), "bound_per_cycle": round(bound, 4),
                  "lag_growth_cycles": growth, "lag_tolerance_cycles": LAG_TOLERANCE,
                  "parse_cycles": {"min": min(parse_cycles), "median": median(parse_cycles),
                                   "max": max(parse_cycles)},
                  "frames_in_parser_mean": round(offered * sum(parse_cycles[LONG_WARM_UP:])
                                                 / len(parse_cycles[LONG_WARM_UP:]), 1),
                  "credit_cycles": {"median": median(credit_cycles), "max": max(credit_cycles)},
                  "credits_held_mean": round(offered * sum(credit_cycles[LONG_WARM_UP:])
                                             / len(credit_cycles[LONG_WARM_UP:]), 1),
                  "parsed_per_cycle_first_to_last": round(steady_rate([slot.cycle for slot in slots]), 4),
                  "lag_cycles": {"first": median(lag[LONG_WARM_UP:LONG_WARM_UP + LAG_FRAMES]),
                                 "last": median(lag[-LAG_FRAMES:]), "max": max(lag)},
                  "latency": latency_figures(latency),
                  "order_errors": sum(1 for a, b in zip(stamps, stamps[1:]) if not 0 < (b - a) % 2**32 < 2**31)}
        results[f"{steps}_steps"] = result
        dut._log.info("port 0 alone at %d steps: %s", steps, result)

        if result["order_errors"]:
            failures.append(f"{steps} steps: {result['order_errors']} frames out of port order")
        # the port keeps its line rate, or reaches the bound where that is lower
        for name, rate in rates.items():
            if bound >= offered and growth[name] > LAG_TOLERANCE:
                failures.append(f"{steps} steps: the lag at the {name} grew by {growth[name]} cycles, "
                                f"{rate:.4f} frames per cycle against {offered:.4f} offered and {bound:.4f} given")
            elif bound < offered and rate < bound:
                failures.append(f"{steps} steps: {rate:.4f} frames per cycle at the {name} against "
                                f"{offered:.4f} offered and {bound:.4f} given")

    name = f"long_frames_alone_{e.params['NUM_STAGES']}_stages"
    results.update({"stages": e.params["NUM_STAGES"], "share": RESET_SHARE})
    record_result(name, results)
    await e.finish()
    rx, perr, tx = await e.lgs.drop_counters()
    results.update({"rx_drops": sum(rx.values()), "tx_drops": sum(tx.values()), "parse_errors": sum(perr.values())})
    record_result(name, results)
    if results["rx_drops"] or results["tx_drops"] or results["parse_errors"]:
        failures.append(f"{results['rx_drops']} frames dropped at the port, {results['tx_drops']} at the egress, "
                        f"{results['parse_errors']} parse errors")
    assert not failures, "\n".join(failures)


# A window of four words is taken within 13 cycles of its first request, against 4 with free
# banks, so in the block a frame of at most eight steps reaches slot_o within the 50 cycles of
# the parser's latency budget and those 9 cycles.
WINDOW_FETCH_BOUND = 13
FREE_BANK_FETCH = 4
PARSE_LIMIT = 50 + WINDOW_FETCH_BOUND - FREE_BANK_FETCH

# The frames that arrive behind a jumbo wait on the lane for it and then leave back to back.
# Each is 100 bytes, two buffer words, and parses 26 probe steps to a payload offset of 64, so
# the lane reads only its second word, all of them in one bank, and sends 50 bytes. A 64-byte
# frame after them moves the next address into that bank, where the bad frames then rewind.
# The probes are placed by the latency of an idle lane at eight stages (175 to 178 cycles,
# tb_targets.latency) so that their windows are fetched while that backlog drains.
IDLE_LANE_LATENCY = 176
BACKLOG_FRAMES = 56
BACKLOG_STEPS = 26
BACKLOG_LENGTH = 100
BACKLOG_PAYLOAD_OFFSET = 64
BACKLOG_GAP = 2
PROBE_LENGTHS = (256, 320)
PROBE_OFFSETS = (6, 40, 80)
REWIND_TAIL = 40
REWIND_ROUNDS = 12
GOOD_KINDS = ("jumbo", "backlog", "align", "probe")
# a port releases at most every other cycle, and round-robin over four ports within four
ORDER_SPACING = 4


def rewound_frame(rng):
    """A runt or a frame with a bad FCS, two beats long, which the port drops at its last beat."""
    if rng.random() < 0.25:
        return "runt", mac.runt(rng, rng.randrange(mac.BEAT_BYTES + 1, mac.MIN_FRAME))
    return "fcs", mac.bad_fcs(rng.randbytes(rng.randrange(mac.MIN_FRAME, 2 * mac.BEAT_BYTES + 1)))


def rewind_schedule(rng, maker, config, rounds):
    """Port 0's frames in order, in rounds: a jumbo, the backlog frames, a 64-byte frame, and
    two-beat bad frames back to back up to the end of the lane's backlog, with the probes of
    four-word windows among them while the backlog drains.

    Items are (start cycle, kind, beats, frame, gap after the frame).
    """
    items = []
    cycle = 0

    def add(kind, frame_beats, frame=None, gap=0):
        nonlocal cycle
        items.append((cycle, kind, frame_beats, frame, gap))
        cycle += len(frame_beats) + gap

    def good(kind, frame, gap=0):
        result = parse(config, frame, 0)
        assert result.perr == P.PERR_NONE, f"{kind} frame ends in parse error {result.perr}"
        if kind == "backlog":
            assert (result.steps, result.meta.payload_off) == (BACKLOG_STEPS, BACKLOG_PAYLOAD_OFFSET), \
                f"backlog frame takes {result.steps} steps to offset {result.meta.payload_off}"
        else:
            assert result.steps <= 8, f"{kind} frame takes {result.steps} steps"
        add(kind, mac.good(frame), frame, gap)

    for _ in range(rounds):
        jumbo = sized_kind(maker, rng.choice(SHORT_KINDS), rng.randint(*JUMBO_LENGTHS))
        good("jumbo", jumbo)
        drain = cycle - 1 + IDLE_LANE_LATENCY + beats(jumbo)
        for _ in range(BACKLOG_FRAMES):
            frame = parse_budget.frame(BACKLOG_STEPS)
            good("backlog", frame + rng.randbytes(BACKLOG_LENGTH - len(frame)), BACKLOG_GAP)
        good("align", short_frames(maker, 1)[0])
        for offset in PROBE_OFFSETS:
            probe = sized_kind(maker, rng.choice(SHORT_KINDS), rng.randint(*PROBE_LENGTHS))
            while cycle + beats(probe) <= drain + offset:
                add(*rewound_frame(rng))
            good("probe", probe)
        while cycle < drain + 2 * BACKLOG_FRAMES + REWIND_TAIL:
            add(*rewound_frame(rng))
    return items


def drain_runs(frames, length=8):
    """(first, last) cycles of the runs of at least `length` egress frames of at most 64 bytes sent
    back to back."""
    runs = []
    run = []
    for frame in frames:
        short = len(frame.data) <= 64
        if short and run and frame.sof_cycle <= run[-1].eop_cycle + 1 + LANE_SLACK:
            run.append(frame)
            continue
        if len(run) >= length:
            runs.append((run[0].sof_cycle, run[-1].eop_cycle))
        run = [frame] if short else []
    if len(run) >= length:
        runs.append((run[0].sof_cycle, run[-1].eop_cycle))
    return runs


@cocotb.test()
async def latency_rewind_wait(dut):
    """Port 0 sends two-beat bad frames back to back while its egress lane drains a backlog of
    frames whose payload words all lie in the bank that the bad frames rewind to, and three
    probes of four-word windows are fetched in each drain. Ports 1 to 3 send 64-byte frames at
    line rate and the traffic manager is always ready.

    Every good frame of port 0 of at most eight steps must reach slot_o within PARSE_LIMIT
    cycles of its admission, every frame of at most eight steps that the lane does not hold up
    must leave within 200 cycles of its accepted EOP, and every bad frame must be counted once.
    """
    e = await bring_up_probe(dut, 39, 800000)
    rng = random.Random(39)
    maker = FrameMaker(39)
    config = e.model.config.parser(0)
    for sink in e.sinks:
        sink.backpressure(1.0)
    items = rewind_schedule(rng, maker, config, REWIND_ROUNDS)
    span = items[-1][0] + len(items[-1][2]) + items[-1][4]
    for _, _, frame_beats, _, gap in items:
        e.sources[0].send(frame_beats, gap=gap)
    templates = short_frames(maker, 64)
    for port in range(1, 4):
        for _ in range(span // LINE_RATE_CYCLES):
            e.sources[port].send(mac.good(rng.choice(templates)), gap=LINE_RATE_CYCLES - 2)
    e.harness.extend(span + 100000)
    await e.finish()
    rx, perr, tx = await e.lgs.drop_counters()

    # port 0 frame by frame: admission and parse time from the slot, first egress beat
    source, sink = e.sources[0], e.sinks[0]
    kinds = [item[1] for item in items]
    goods = [(i, kind) for i, kind in enumerate(kinds) if kind in GOOD_KINDS]
    assert len(source.eop_cycles) == len(items), f"{len(items)} frames sent, {len(source.eop_cycles)} EOPs"
    assert len(sink.frames) == len(goods), f"{len(goods)} good frames sent on port 0, {len(sink.frames)} out"
    slots = {(slot.port, slot.ts_ingress): slot for slot in e.monitor.slots if slot.kind == P.SLOT_PKT}
    port_slots = [slot.cycle for slot in e.monitor.slots if slot.port == 0 and slot.kind in FRAME_SLOTS]
    released_before = dict(zip(port_slots[1:], port_slots))
    rewinds = [(source.sop_cycles[i], source.eop_cycles[i]) for i, kind in enumerate(kinds) if kind in ("fcs", "runt")]
    drains = drain_runs(sink.frames)
    rows = []
    previous_end = None
    for (i, kind), out in zip(goods, sink.frames):
        previous_end, held_end = out.eop_cycle, previous_end
        slot = slots[(0, out.user["ts_ingress"])]
        admitted = slot.ts_ingress + (slot.cycle - slot.ts_pipe)
        fetch = (admitted, admitted + WINDOW_FETCH_BOUND)
        older = released_before.get(slot.cycle)
        rows.append({"kind": kind, "latency": out.sof_cycle - source.eop_cycles[i],
                     "order_held": older is not None and older > admitted + PARSE_LIMIT - ORDER_SPACING
                     and slot.cycle <= older + ORDER_SPACING,
                     "parse": slot.ts_pipe + 1 - slot.ts_ingress,
                     "lane_held": held_end is not None and out.sof_cycle <= held_end + 1 + LANE_SLACK,
                     "in_drain": any(first <= fetch[0] and fetch[1] <= last for first, last in drains),
                     "beside_rewinds": any(first <= fetch[1] and fetch[0] <= last for first, last in rewinds)})

    def figures(selected):
        if not selected:
            return None
        latency = sorted(row["latency"] for row in selected)
        parse_cycles = sorted(row["parse"] for row in selected)
        out = {"frames": len(selected), "latency": [latency[0], latency[len(latency) // 2], latency[-1]],
               "parse": [parse_cycles[0], parse_cycles[len(parse_cycles) // 2], parse_cycles[-1]]}
        if all(row["kind"] != "backlog" for row in selected):
            out["parse_over_limit"] = sum(1 for v in parse_cycles if v > PARSE_LIMIT)
        return out

    # the backlog frames take 26 steps, so only the others are held to the latency budget,
    # and of those only the ones that no older frame of the port held at the reorder store
    lanes = {lane: [v for _, l, v in e.scoreboard.latency if l == lane] for lane in range(1, 4)}
    budgeted = [row for row in rows if row["kind"] != "backlog" and not row["order_held"]]
    free = [row for row in budgeted if not row["lane_held"]]
    probes = [row for row in budgeted if row["kind"] == "probe"]
    spacing = sorted(b.sof_cycle - a.sof_cycle for a, b in zip(sink.frames, sink.frames[1:])
                     if len(a.data) <= 64 and len(b.data) <= 64)
    result = {"stages": e.params["NUM_STAGES"], "limit": LATENCY_LIMIT, "parse_limit": PARSE_LIMIT, "cycles": span,
              "port0_frames": {kind: kinds.count(kind) for kind in GOOD_KINDS + ("fcs", "runt")},
              "drain_runs": len(drains),
              "drain_frame_spacing": {"min": spacing[0], "median": median(spacing)} if spacing else None,
              "port0": {kind: figures([row for row in rows if row["kind"] == kind]) for kind in GOOD_KINDS},
              "port0_order_held": {kind: sum(1 for row in rows if row["kind"] == kind and row["order_held"])
                                   for kind in GOOD_KINDS if kind != "backlog"},
              "probes_in_drain_beside_rewinds": figures([row for row in probes
                                                         if row["in_drain"] and row["beside_rewinds"]]),
              "port0_lane_free": figures(free),
              "port0_lane_free_over_limit": sum(1 for row in free if row["latency"] > LATENCY_LIMIT),
              "lanes": {lane: latency_figures(values) for lane, values in lanes.items() if values},
              "rx_drops_port0": {"runt": rx[(0, RX_RUNT)], "fcs": rx[(0, RX_FCS)],
                                 "all": sum(rx[(0, r)] for r in range(regs.RX_REASONS))},
              "rx_drops_other_ports": sum(rx[(p, r)] for p in range(1, 4) for r in range(regs.RX_REASONS)),
              "parse_errors": sum(perr.values()),
              "tx_drops": [sum(tx[(p, r)] for r in range(regs.TX_REASONS)) for p in range(4)]}
    dut._log.info("latency with window fetches beside rewound bad frames: %s", result)
    record_result(f"latency_rewind_wait_{result['stages']}_stages", result)

    failures = []
    late = latency_over("frames of port 0 that the lane did not hold", [row["latency"] for row in free],
                        result["stages"])
    slow = [row for row in budgeted if row["parse"] > PARSE_LIMIT]
    if slow:
        failures.append(f"{len(slow)} good frames of port 0 reach slot_o more than {PARSE_LIMIT} cycles after "
                        f"their admission ({sum(1 for row in slow if row['kind'] == 'probe')} probes), "
                        f"at most {max(row['parse'] for row in slow)}")
    sent = span // LINE_RATE_CYCLES
    for lane, values in lanes.items():
        if len(values) != sent:
            failures.append(f"lane {lane}: {len(values)} of {sent} good frames measured")
        late += latency_over(f"frames of lane {lane}", values, result["stages"])
    drops = result["rx_drops_port0"]
    if (drops["runt"], drops["fcs"], drops["all"]) != (kinds.count("runt"), kinds.count("fcs"),
                                                       kinds.count("runt") + kinds.count("fcs")):
        failures.append(f"port 0 counted {drops} for {kinds.count('runt')} runts and {kinds.count('fcs')} "
                        "frames with a bad FCS")
    if result["rx_drops_other_ports"] or any(result["tx_drops"]) or result["parse_errors"]:
        failures.append(f"{result['rx_drops_other_ports']} good frames dropped at ports 1 to 3, egress drops "
                        f"{result['tx_drops']}, {result['parse_errors']} parse errors")
    if not free:
        failures.append(f"none of the {len(budgeted)} frames of port 0 of at most eight steps found its lane free, "
                        "so the latency limit went unchecked on port 0")
    placed = result["probes_in_drain_beside_rewinds"]
    if placed is None or placed["frames"] < REWIND_ROUNDS:
        failures.append(f"only {placed and placed['frames']} of {kinds.count('probe')} probes were fetched beside "
                        "rewound frames while the lane drained its backlog, unheld by older frames of the port")
    assert_checks(failures)
    assert_latency(late)


# The eight-step program. Every frame of the traffic is Ethernet, two VLAN tags, three MPLS
# labels, IPv4 and UDP, which are eight parse steps and 62 bytes of headers. In every stage the
# exact table holds the five-tuples of a quarter of the flows and the TCAM one destination
# network, and every action adds to a scratch container and updates a stateful word and a counter
# at the index of its action data. An IPv4 header of six words leads to a state without entries,
# so frames with IPv4 options are punted.
OPTIONS_STATE = 60
EIGHT_STEP_POLICIES = {graph.IPV4: P.POLICY_DROP, OPTIONS_STATE: P.POLICY_CPU, graph.VLAN: P.POLICY_CONTINUE}
STEP_MISS, STEP_EXACT, STEP_TCAM = 1, 2, 3
MISS_DATA = 3
TCAM_DATA = 17
TCAM_NETWORK = 0x0A02
EXACT_EVERY = 4
IPV4_ID_WORD = graph.word("ipv4", 4)
EIGHT_STEP_TEMPLATES = 64


def eight_step_graph(fw):
    """The basic graph behind the entry that sends IPv4 headers of six words to OPTIONS_STATE,
    with the error policies of EIGHT_STEP_POLICIES."""
    fw.parser_entry(0, value_state=graph.IPV4, value_la=0x46 << 24, mask_la=0xFF00_0000, next_state=OPTIONS_STATE,
                    shift=20, run_len=20, run_dst=graph.IMAGE["ipv4"][0], marks=[graph.hid("ipv4")])
    graph.program(fw, first_entry=1)
    for state, policy in EIGHT_STEP_POLICIES.items():
        fw.parser_policy(state, policy)


def eight_step_select():
    """Exact key: IPv4 addresses, UDP ports and protocol. TCAM key: destination and port."""
    ipv4 = [graph.byte("ipv4", 12 + i) for i in range(8)]
    dport = graph.container_bytes(P.H(graph.H_DPORT))
    exact = ipv4 + graph.container_bytes(P.H(graph.H_SPORT)) + dport + graph.container_bytes(P.B(graph.B_PROTO))
    return exact + [setups.ZERO_BYTE] * 3 + ipv4[4:] + dport + [setups.ZERO_BYTE] * 2


def stage_word(stage, stages, action, id_add=0):
    """The action word `action` of a stage of the eight-step program.

    A hit sets the egress queue (exact) or the mirror session (TCAM) from its data. A miss in
    the last stage copies the mark of the last parse step into the mirror session, and with
    `id_add` a miss adds it to the IPv4 identification.
    """
    ops = [S.op(S.ALU_ADD, P.H(20), src=stage + 1)]
    if action == STEP_EXACT:
        ops.append(S.op(S.ALU_SET, P.B(P.B_EGRESS_QUEUE), width=4, src_kind=S.SRC_ACTION_DATA))
    elif action == STEP_TCAM:
        ops.append(S.op(S.ALU_SET, P.B(P.B_MIRROR_SESSION), src_kind=S.SRC_ACTION_DATA))
    elif stage == stages - 1:
        ops.append(S.op(S.ALU_SET, P.B(P.B_MIRROR_SESSION), src_kind=S.SRC_CONTAINER, src=P.B(MARK_LAST_STEP)))
    if id_add:
        ops.append(S.op(S.ALU_ADD, P.W(IPV4_ID_WORD), lsb=16, width=16, src_kind=S.SRC_IMMEDIATE, src=id_add))
    if stage == 0:
        ops.append(S.op(S.ALU_SUB, P.W(setups.TTL_WORD), lsb=24, width=8, src_kind=S.SRC_IMMEDIATE, src=1))
    index = S.index_sel(S.IDX_ACTION_DATA)
    return S.action_word(ops, salu0=S.salu_ctl(0, index, out_dst=P.H(21)), cntmtr=S.cntmtr_ctl(cnt_index=index))


def eight_step_stages(fw, stages):
    add_one = S.salu_update(lo_op=2, lo_src=2, hi_op=0, out=2)
    for stage in range(stages):
        fw.xbar_select(stage, eight_step_select())
        fw.stage_policy(stage, default_action=STEP_MISS, default_data=MISS_DATA)
        fw.salu_program(stage, 0, 0, S.salu_program((add_one,) * 4, k0=1))
        for action in (STEP_MISS, STEP_EXACT, STEP_TCAM):
            fw.action_word(stage, action, stage_word(stage, stages, action))


def eight_step_tables(fw, stages, templates):
    """Exact entries of every EXACT_EVERY-th template and the TCAM entry of the destination
    network, in every stage."""
    for stage in range(stages):
        for number, frame in enumerate(templates[::EXACT_EVERY]):
            fw.exact_insert(stage, eight_step_key(frame), STEP_EXACT, 1 + number % 15)
        fw.tcam_write(stage, 0, TCAM_NETWORK << 48, 0xFFFF << 48, STEP_TCAM, TCAM_DATA)


def udp_stack(rng, tags=2, labels=3, length=64, dst=None, **ip_fields):
    """Ethernet, VLAN tags, MPLS labels, IPv4 and UDP, at least `length` bytes, of which the last
    TAG_BYTES are Ethernet padding."""
    ethertypes = [0x88A8] + [0x8100] * (tags - 1) + [0x8847] if tags else [0x8847]
    head = bytes(Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02", type=ethertypes[0]))
    head += b"".join(rng.randrange(1, 4095).to_bytes(2, "big") + ethertype.to_bytes(2, "big")
                     for ethertype in ethertypes[1:])
    head += b"".join(((rng.randrange(16, 2**20) << 12) | (int(k == labels - 1) << 8) | 64).to_bytes(4, "big")
                     for k in range(labels))
    dst = dst or "10.%d.%d.%d" % (rng.choice((2, 3)), rng.randrange(256), rng.randrange(1, 255))
    ip = IP(src="10.1.%d.%d" % (rng.randrange(256), rng.randrange(1, 255)), dst=dst, ttl=rng.randrange(2, 255),
            id=rng.randrange(2**16), **ip_fields)
    udp = UDP(sport=rng.randrange(1024, 65536), dport=rng.randrange(1, 1024))
    payload = max(0, length - len(head) - len(bytes(ip / udp)) - TAG_BYTES)
    return head + bytes(ip / udp / Raw(rng.randbytes(payload))) + rng.randbytes(TAG_BYTES)


def eight_step_key(frame):
    """Exact key of an eight-step frame, as eight_step_select builds it."""
    ip = frame[34:54]
    return ip[12:20] + frame[54:58] + bytes([17, 0, 0, 0])


def ip_options(rng):
    return udp_stack(rng, options=[b"\x01" * 4])


def ip_length(rng):
    """An IPv4 total length past the end of the 64-byte frame."""
    return udp_stack(rng, len=64 - 34 + rng.randrange(1, 200))


# eight-step frames that end in a parse error, with the code and slot kind that their policies give
EIGHT_STEP_ERRORS = {
    "ihl_4": (lambda rng: udp_stack(rng, ihl=4), P.PERR_LEN_MIN, P.SLOT_DROP),
    "ihl_6": (ip_options, P.PERR_MISS, P.SLOT_PUNT),
    "ip_length": (ip_length, P.PERR_LEN_MATCH, P.SLOT_DROP),
    "vlan_3": (lambda rng: udp_stack(rng, tags=3, labels=2), P.PERR_STACK, P.SLOT_PKT),
}


async def bring_up_eight_steps(dut, seed, watchdog):
    """The eight-step program with its tables, committed as epoch 1, and the traffic manager
    always ready; returns the env and the 64-byte templates."""
    rng = random.Random(seed)
    templates = [udp_stack(rng) for _ in range(EIGHT_STEP_TEMPLATES)]
    e = await bring_up(dut, seed, watchdog, [eight_step_stages, partial(eight_step_tables, templates=templates)],
                       eight_step_graph)
    for sink in e.sinks:
        sink.backpressure(1.0)
    config = e.model.config.parser(1)
    for frame in templates:
        result = parse(config, frame, 0)
        assert (len(frame), result.steps, result.perr) == (64, 8, P.PERR_NONE), \
            f"{len(frame)}-byte frame takes {result.steps} steps, parse error {result.perr}"
    return e, templates


def error_builders(config):
    """The builders of EIGHT_STEP_ERRORS, each checking the code and slot kind of its frame."""
    def checked(kind):
        build, perr, slot = EIGHT_STEP_ERRORS[kind]

        def make(rng):
            frame = build(rng)
            result = parse(config, frame, 0)
            assert (result.perr, result.kind) == (perr, slot) and result.steps <= 8, \
                f"{kind} frame: parse error {result.perr}, slot kind {result.kind}, {result.steps} steps"
            return frame
        return make
    return {kind: checked(kind) for kind in EIGHT_STEP_ERRORS}


async def eight_step_line_rate(dut, name, bad_fraction, seed):
    """Each port sends a 64-byte eight-step frame every four cycles, the ports in step, and with
    `bad_fraction` a frame is replaced by one drawn uniformly from the MAC-level bad frames and
    EIGHT_STEP_ERRORS. Every good frame must leave within 200 cycles of its accepted EOP."""
    e, templates = await bring_up_eight_steps(dut, seed, 200000)
    kinds = error_builders(e.model.config.parser(1))
    result, budgeted = await line_rate(e, 2500, bad_fraction, seed, templates=templates, parse_kinds=kinds)
    failures = list(e.scoreboard.errors[:10])
    if any(result["lane_order_errors"]):
        failures.append(f"frames out of port order: {result['lane_order_errors']}")
    expected = result["good_frames"] + result.get("parse_error_frames_out", 0)
    if result["egress_frames"] != expected:
        failures.append(f"{result['egress_frames']} frames out for {result['good_frames']} good frames and "
                        f"{result.get('parse_error_frames_out', 0)} that their parse error forwards or punts")
    parse_dropped = result.get("parse_error_frames_dropped", 0)
    if result["buffer_drops"] or result["ingress_stalls"] or result["tx_drops"] != parse_dropped:
        failures.append(f"{result['buffer_drops']} frames dropped for buffer space, {result['ingress_stalls']} "
                        f"ingress stalls, {result['tx_drops']} egress drops for {parse_dropped} drop tokens")
    drawn = result.get("kinds_drawn", {})
    mac_bad = sum(count for kind, count in drawn.items() if kind in mac.MALFORMED_KINDS)
    if result["rx_drops"] != mac_bad:
        failures.append(f"{result['rx_drops']} receive drops counted for {mac_bad} MAC-level bad frames")
    for kind, (_, code, _) in EIGHT_STEP_ERRORS.items():
        if bad_fraction and result["parse_errors"][code] != drawn[kind]:
            failures.append(f"PERR[{code}] = {result['parse_errors'][code]} for {drawn[kind]} {kind} frames")
    conclude(dut, name, name, result, failures,
             latency_over("good eight-step frames", budgeted, result["stages"]))


@cocotb.test()
async def line_rate_eight_step_latency(dut):
    """Eight-step frames at one frame per cycle on four ports through every stage, each within
    200 cycles of its accepted EOP."""
    await eight_step_line_rate(dut, "line_rate_eight_step_latency", 0.0, 43)


@cocotb.test()
async def line_rate_eight_step_latency_bad_frames(dut):
    """As line_rate_eight_step_latency with one frame in ten bad at the MAC level or ending in a
    parse error (dropped, punted or forwarded by its policy)."""
    await eight_step_line_rate(dut, "line_rate_eight_step_latency_bad_frames", 0.1, 44)


JUMBO_MIX_FRAMES = 1200
JUMBO_SHARE = 0.03
JUMBO_MIX_LENGTHS = (2000, 9000)
# at least this share of the frames must find their lane idle, or the limit went mostly unchecked
IDLE_SHARE = 10


def jumbo_mix_schedule(rng, templates, count):
    """(start cycle, frame) of one port at the 100GbE byte rate: 64-byte templates and a share of
    eight-step frames of 2,000 to 9,000 bytes."""
    schedule = []
    line_bytes = rng.randrange(200)
    for _ in range(count):
        if rng.random() < JUMBO_SHARE:
            frame = udp_stack(rng, length=rng.randint(*JUMBO_MIX_LENGTHS))
        else:
            frame = rng.choice(templates)
        schedule.append((int(line_bytes / LINE_BYTES_PER_CYCLE), frame))
        line_bytes += len(frame) + LINE_OVERHEAD
    return schedule


def lane_held(frames, eops):
    """Per egress frame of one lane, whether the lane held it back, from the egress alone.

    A frame is held when it started within LANE_SLACK cycles of the last beat of the frame before
    it and that frame took more cycles on the lane than the two frames' EOPs were apart, or was
    held too while the lane caught up (the frame's latency below that of the frame before). It is
    also held when the frame LANE_CREDITS places ahead of it had not sent its last beat by its
    EOP, so that its port had no lane credit for it. A frame that is not held found its lane idle.
    """
    held = []
    for n, (frame, eop) in enumerate(zip(frames, eops)):
        behind = False
        if n:
            before = frames[n - 1]
            if frame.sof_cycle <= before.eop_cycle + 1 + LANE_SLACK:
                catching_up = frame.sof_cycle - eop < before.sof_cycle - eops[n - 1]
                behind = before.eop_cycle + 1 - before.sof_cycle > eop - eops[n - 1] or held[-1] and catching_up
        credit_wait = n >= LANE_CREDITS and frames[n - LANE_CREDITS].eop_cycle >= eop
        held.append(behind or credit_wait)
    return held


@cocotb.test()
async def jumbo_mix_eight_step_latency(dut):
    """Four ports at the 100GbE byte rate with 64-byte eight-step frames and 3% of eight-step
    frames of 2,000 to 9,000 bytes: every frame that finds its lane idle (lane_held) leaves
    within 200 cycles of its accepted EOP, and the latency of every frame is reported."""
    e, templates = await bring_up_eight_steps(dut, 45, 400000)
    rng = random.Random(45)
    schedules = [jumbo_mix_schedule(rng, templates, JUMBO_MIX_FRAMES) for _ in range(4)]
    config = e.model.config.parser(1)
    for schedule in schedules:
        for _, frame in schedule:
            if len(frame) > 64:
                result = parse(config, frame, 0)
                assert (result.steps, result.perr) == (8, P.PERR_NONE), \
                    f"{len(frame)}-byte frame takes {result.steps} steps, parse error {result.perr}"
    await feed_schedules(e, schedules)
    e.harness.extend(max(schedule[-1][0] for schedule in schedules) + 100000)
    rx, perr, tx = await settle(e)

    failures = list(e.scoreboard.errors[:10])
    rows = []
    for port, schedule in enumerate(schedules):
        eops, frames = e.sources[port].eop_cycles, e.sinks[port].frames
        if not len(eops) == len(frames) == len(schedule):
            failures.append(f"port {port}: {len(schedule)} frames sent, {len(eops)} EOPs, {len(frames)} out")
            continue
        for (_, frame), eop, out, held in zip(schedule, eops, frames, lane_held(frames, eops)):
            rows.append({"jumbo": len(frame) > 64, "held": held, "latency": out.sof_cycle - eop})

    def figures(selected):
        return latency_figures([row["latency"] for row in selected]) if selected else None

    idle = [row for row in rows if not row["held"]]
    result = {"stages": e.params["NUM_STAGES"], "limit": LATENCY_LIMIT, "frames": len(rows),
              "jumbo_frames": sum(row["jumbo"] for row in rows), "all": figures(rows),
              "lane_idle": figures(idle), "lane_held": figures([row for row in rows if row["held"]]),
              "jumbo_lane_idle": figures([row for row in idle if row["jumbo"]]),
              "short_lane_idle": figures([row for row in idle if not row["jumbo"]]),
              "lane_order_errors": lane_order_errors(e),
              "rx_drops": sum(rx.values()), "tx_drops": sum(tx.values()), "parse_errors": sum(perr.values())}
    if any(result["lane_order_errors"]):
        failures.append(f"frames out of port order: {result['lane_order_errors']}")
    if result["rx_drops"] or result["tx_drops"] or result["parse_errors"]:
        failures.append(f"{result['rx_drops']} receive drops, {result['tx_drops']} egress drops, "
                        f"{result['parse_errors']} parse errors")
    if len(idle) < len(rows) // IDLE_SHARE:
        failures.append(f"only {len(idle)} of {len(rows)} frames found their lane idle")
    conclude(dut, "jumbo_mix_eight_step_latency", "eight-step latency beside jumbo frames", result, failures,
             latency_over("eight-step frames that found their lane idle", [row["latency"] for row in idle],
                          result["stages"]))


COMMITS = 21
PARSE_COMMIT = 10
FEED_DEPTH = 8
COMMIT_LEAD = 400


def hidden_labels():
    """Header ids with the second and the third MPLS label left out of the egress frame."""
    ids = graph.header_ids()
    for name in ("mpls1", "mpls2"):
        first, length, _ = graph.IMAGE[name]
        ids[first:first + length] = [graph.UNUSED_ID] * length
    return ids


def hdr_id_entry(ids, index):
    return sum(ids[16 * index + i] << (HDR_ID_BITS * i) for i in range(16))


def commit_changes(fw, stages, number):
    """The shadow writes ahead of commit `number`: the miss action of one stage with a new
    identification addend, the header id entries of the second and the third label, which
    alternate between emitting and leaving out those labels, and in PARSE_COMMIT the UDP entry
    with the mark of the last parse step."""
    stage = number % stages
    fw.action_word(stage, STEP_MISS, stage_word(stage, stages, STEP_MISS, id_add=number + 1))
    ids = hidden_labels() if number % 2 == 0 else graph.header_ids()
    for index in {graph.IMAGE[name][0] // 16 for name in ("mpls1", "mpls2")}:
        fw.cfg_write(enc.CFG_DEPARSE_HDR_ID, index, hdr_id_entry(ids, index))
    if number == PARSE_COMMIT:
        for index, fields in enumerate(graph.entries()):
            if fields["value_state"] == graph.UDP and fields.get("accept"):
                mark = (1, 1, P.B(MARK_LAST_STEP))
                fw.parser_entry(1 + index, **{**fields, "extracts": fields["extracts"] + [mark]})


async def feed_in_step(e, templates, rng, stop):
    """A tagged template every four cycles on every port, the ports in step, until stop is set."""
    serial = 0
    while not stop["now"]:
        for source in e.sources:
            source.send(mac.good(tagged(rng.choice(templates), serial % 2**16)), gap=LINE_RATE_CYCLES - 2)
        serial += 1
        while len(e.sources[0].queue) >= FEED_DEPTH and not stop["now"]:
            await e.harness.cycles(LINE_RATE_CYCLES * FEED_DEPTH // 2)


@cocotb.test()
async def commits_at_line_rate(dut):
    """Commits in a row under one 64-byte eight-step frame per cycle on four ports: firmware
    changes an action word and two header id entries, commits, polls STATUS until the commit
    has drained and commits again. No frame is dropped, every frame is processed with the
    configuration of its epoch, every old-epoch frame is admitted before every frame of the
    next epoch, and every frame leaves within 200 cycles of its accepted EOP."""
    e, templates = await bring_up_eight_steps(dut, 46, 400000)
    use_tags(e)
    rng = random.Random(46)
    stages = e.params["NUM_STAGES"]
    stop = {"now": False}
    e.harness.extend(2000000)
    feeder = cocotb.start_soon(feed_in_step(e, templates, rng, stop))
    await e.harness.cycles(COMMIT_LEAD)
    commits = []
    for number in range(COMMITS):
        await setups.load(e.lgs, commit_changes, stages, number)
        issued = e.harness.cycle
        epoch = await e.lgs.commit()
        answered = e.harness.cycle
        await e.lgs.wait_commit_done()
        commits.append({"epoch": epoch, "issued": issued, "answered": answered, "drained": e.harness.cycle})
    await e.harness.cycles(COMMIT_LEAD)
    stop["now"] = True
    await feeder
    rx, perr, tx = await settle(e)

    # epochs in the order of admission
    slots = sorted((slot for slot in e.monitor.slots if slot.kind in FRAME_SLOTS), key=lambda slot: slot.ts_ingress)
    offset = slots[-1].cycle - slots[-1].ts_pipe
    switches = [(a, b) for a, b in zip(slots, slots[1:]) if a.epoch != b.epoch]
    sent = sum(len(source.eop_cycles) for source in e.sources)
    lengths = {}
    for sink in e.sinks:
        for frame in sink.frames:
            lengths[len(frame.data)] = lengths.get(len(frame.data), 0) + 1
    sessions = sum(1 for sink in e.sinks for frame in sink.frames if frame.user["mirror_session"] not in (0, TCAM_DATA))
    latencies = [v for _, _, v in e.scoreboard.latency]
    result = {"stages": stages, "limit": LATENCY_LIMIT, "commits": len(commits), "frames": sent,
              "egress_frames": sum(len(sink.frames) for sink in e.sinks),
              "commit_cycles": [c["drained"] - c["issued"] for c in commits],
              "admission_gaps_at_switch": [b.ts_ingress - a.ts_ingress for a, b in switches],
              "egress_lengths": lengths, "frames_marked_session": sessions,
              "rx_drops": sum(rx.values()), "tx_drops": sum(tx.values()), "parse_errors": sum(perr.values()),
              "lane_order_errors": lane_order_errors(e), "latency": latency_figures(latencies)}

    failures = list(e.scoreboard.errors[:10])
    if result["egress_frames"] != sent or result["rx_drops"] or result["tx_drops"] or result["parse_errors"]:
        failures.append(f"{result['egress_frames']} of {sent} frames out, {result['rx_drops']} dropped at the "
                        f"ports, {result['tx_drops']} at the egress, {result['parse_errors']} parse errors")
    if any(result["lane_order_errors"]):
        failures.append(f"frames out of port order: {result['lane_order_errors']}")
    if [c["epoch"] for c in commits] != list(range(2, 2 + COMMITS)):
        failures.append(f"commits answered epochs {[c['epoch'] for c in commits]}")
    if len(switches) != len(commits):
        failures.append(f"{len(switches)} epoch changes in the order of admission for {len(commits)} commits")
    for commit, (_, first) in zip(commits, switches):
        if first.epoch != commit["epoch"] & 1 or not commit["issued"] < first.ts_ingress + offset < commit["drained"]:
            failures.append(f"epoch {commit['epoch']}, committed in cycles {commit['issued']} to "
                            f"{commit['drained']}: first admission of epoch bit {first.epoch} in cycle "
                            f"{first.ts_ingress + offset}")
    for commit, (_, first) in zip(commits, switches):
        if first.ts_ingress + offset > commit["answered"]:
            failures.append(f"epoch {commit['epoch']}, answered in cycle {commit['answered']}: first admission of "
                            f"epoch bit {first.epoch} in cycle {first.ts_ingress + offset}")
    if len(lengths) < 2 or not sessions:
        failures.append(f"egress lengths {lengths} and {sessions} frames with the mirror session of the new "
                        "parse entry, so the frames of some epochs went unchecked")
    conclude(dut, "commits_at_line_rate", "commits at line rate", result, failures,
             latency_over("frames", latencies, stages))


# A 100GbE port at 64 bytes needs 84 bytes of line time, 4.03 cycles, so every port leaves one
# frame time in 124 idle (0.992 frames per cycle on four ports).
IDLE_SLOT_EVERY = 124
CONTROL_FRAMES_PER_PORT = 1500
CONTROL_BAD_FRACTION = 0.1
CONTROL_READ_SPACING = 250
CONTROL_SCRUB_INTERVAL = 1000
# a draw in which frames of one port go over the limit at two and at eight stages
CONTROL_SEED = 17
STAGE_CYCLES = 16
# The traffic starts at a multiple of this many cycles after reset in every build, because the
# bring-up takes longer with more stages and the builds must see the same arrival pattern.
TRAFFIC_ALIGN = 768

# the receive drop reason of each MAC-level bad frame
MAC_DROP_REASONS = {"runt": RX_RUNT, "fcs": RX_FCS, "keep_hole": RX_KEEP, "keep_gap_last": RX_KEEP_LAST,
                    "keep_zero_last": RX_KEEP_LAST, "no_sop": RX_NO_SOP, "sop_inside": RX_NO_EOP}


def stage_latency_limit(stages):
    """The limit of eight stages, less the 16 cycles of each stage fewer."""
    return LATENCY_LIMIT - STAGE_CYCLES * (8 - stages)


def paced_port(rng, templates, builders, count, bad_fraction):
    """(kind, beats, gap after) of one port: 64-byte eight-step frames on a grid of four-cycle
    slots, every IDLE_SLOT_EVERY-th slot idle, and with `bad_fraction` a frame replaced by one
    drawn uniformly from the MAC-level bad frames and `builders`. A bad frame of three beats
    takes two slots.

    Every port draws the same grid, so the ports send in step.
    """
    kinds = mac.MALFORMED_KINDS + tuple(builders)
    placed = []
    slot = 0
    for _ in range(count):
        kind = "good"
        frame = rng.choice(templates)
        if rng.random() < bad_fraction:
            kind = rng.choice(kinds)
            if kind in builders:
                frame = builders[kind](rng)
        beats = mac.malformed(kind, frame, rng) if kind in mac.MALFORMED_KINDS else mac.good(frame)
        slots = -(-len(beats) // 2)
        while any((slot + k) % IDLE_SLOT_EVERY == IDLE_SLOT_EVERY - 1 for k in range(slots)):
            slot += 1
        placed.append((kind, beats, slot))
        slot += slots
    items = []
    for (kind, beats, start), (_, _, following) in zip(placed, placed[1:] + [(None, None, None)]):
        gap = 0 if following is None else LINE_RATE_CYCLES * (following - start) - len(beats)
        items.append((kind, beats, gap))
    return items


async def control_reads(e, rng, stop, reads, calls):
    """OpRegRead of stateful array 0 or OpCounterRead without clear, stage by stage in turn, about
    every CONTROL_READ_SPACING cycles until stop is set; each response is checked against the
    model at the place of its control slot. `calls` gets the first and the last cycle of each."""
    stages = e.params["NUM_STAGES"]
    indices = sorted({MISS_DATA, TCAM_DATA, *range(1, 16)})
    due = e.harness.cycle
    number = 0
    while True:
        due += rng.randint(CONTROL_READ_SPACING * 4 // 5, CONTROL_READ_SPACING * 6 // 5)
        await e.harness.cycles(max(0, due - e.harness.cycle))
        if stop["now"]:
            return
        stage, index = number % stages, rng.choice(indices)
        number += 1
        kind = "reg_read" if rng.random() < 0.5 else "counter_read"
        start = e.harness.cycle
        try:
            if kind == "reg_read":
                await e.lgs.reg_read(stage, 0, index)
            else:
                await e.lgs.counter_read(stage, index)
            reads[kind][stage] += 1
            calls.append((start, e.harness.cycle, kind, stage))
        except CommandFailed as failure:
            e.scoreboard.error(f"control read of stage {stage} index {index}: {failure}")


@cocotb.test()
async def latency_line_rate_control_reads(dut):
    """Four ports in step, each a 64-byte eight-step frame every four cycles with one frame time
    in 124 idle (0.992 frames per cycle), 6,000 frames, one in ten a MAC-level bad frame or an
    eight-step frame that ends in a parse error, through every stage with the traffic manager
    always ready. Firmware reads a stateful word or a counter about every 250 cycles and the
    scrubber runs every 1,000 cycles.

    Every good eight-step frame leaves within 200 cycles of its accepted EOP at eight stages, 16
    cycles less for each stage fewer, every bad frame is counted once under its reason or code,
    and every frame out matches the model.
    """
    e, templates = await bring_up_eight_steps(dut, CONTROL_SEED, 400000)
    stages = e.params["NUM_STAGES"]
    limit = stage_latency_limit(stages)
    rng = random.Random(CONTROL_SEED)
    builders = error_builders(e.model.config.parser(1))
    ports = [paced_port(rng, templates, builders, CONTROL_FRAMES_PER_PORT, CONTROL_BAD_FRACTION)
             for _ in range(4)]

    # traffic, control reads and scrub slots
    await e.harness.cycles(-e.harness.cycle % TRAFFIC_ALIGN)
    await e.lgs.write(regs.SCRUB_INTERVAL, CONTROL_SCRUB_INTERVAL)
    reads = {"reg_read": [0] * stages, "counter_read": [0] * stages}
    calls = []
    stop = {"now": False}
    first_cycle = e.harness.cycle
    reader = cocotb.start_soon(control_reads(e, random.Random(CONTROL_SEED + 1), stop, reads, calls))
    for port, items in enumerate(ports):
        for _, beats, gap in items:
            e.sources[port].send(beats, gap=gap)
    e.harness.extend(LINE_RATE_CYCLES * 2 * CONTROL_FRAMES_PER_PORT + 100000)
    for source in e.sources:
        await source.wait_idle()
    last_cycle = e.harness.cycle
    stop["now"] = True
    await reader
    await e.lgs.write(regs.SCRUB_INTERVAL, 0)
    rx, perr, tx = await settle(e)

    # egress frames lane by lane, in the order of the scoreboard's matches
    rows = {lane: [] for lane in range(4)}
    measured = {lane: [entry for entry in e.scoreboard.latency if entry[1] == lane] for lane in range(4)}
    for lane, sink in enumerate(e.sinks):
        for (pkt_id, _, value), frame in zip(measured[lane], sink.frames):
            pkt = e.model.packets[pkt_id]
            parsed = parse(e.model.config.parser(pkt.epoch & 1), pkt.frame, lane)
            rows[lane].append({"good": (parsed.steps, parsed.perr) == (8, P.PERR_NONE),
                               "eop": e.scoreboard.eop_cycle[pkt_id], "first": frame.sof_cycle,
                               "last": frame.eop_cycle, "latency": value})
    good = [row for lane in rows.values() for row in lane if row["good"]]
    values = [row["latency"] for row in good]
    histogram = {}
    for value in values:
        histogram[value] = histogram.get(value, 0) + 1

    # each good frame over the limit with the frames before and after it on its lane, the frames
    # of the other ports with the same EOP cycle, the bad frames that the ports received around
    # its EOP and the control reads from its EOP to its first beat
    by_eop = {}
    for lane, lane_rows in rows.items():
        for row in lane_rows:
            by_eop.setdefault(row["eop"], {})[lane] = row["latency"]
    received = [list(zip(source.eop_cycles, [item[0] for item in items]))
                for source, items in zip(e.sources, ports)]

    def fields(row):
        return row and {key: row[key] for key in ("good", "eop", "first", "last", "latency")}

    over = []
    for lane, lane_rows in rows.items():
        for n, row in enumerate(lane_rows):
            if not row["good"] or row["latency"] <= limit:
                continue
            window = (row["eop"] - 12 * LINE_RATE_CYCLES, row["eop"] + 2 * LINE_RATE_CYCLES)
            over.append({"port": lane, "eop": row["eop"], "first_beat": row["first"], "latency": row["latency"],
                         "before": fields(lane_rows[n - 1] if n else None),
                         "after": fields(lane_rows[n + 1] if n + 1 < len(lane_rows) else None),
                         "same_eop": {port: value for port, value in by_eop[row["eop"]].items() if port != lane},
                         "bad_frames_around": [(port, cycle, kind) for port in range(4)
                                               for cycle, kind in received[port]
                                               if kind != "good" and window[0] <= cycle <= window[1]],
                         "reads": [call for call in calls if call[1] >= row["eop"] and call[0] <= row["first"]]})
    over.sort(key=lambda late: late["eop"])

    # expected counts from the draw
    drawn = {kind: [sum(1 for item in items if item[0] == kind) for items in ports]
             for kind in ("good",) + mac.MALFORMED_KINDS + tuple(EIGHT_STEP_ERRORS)}
    good_sent = [drawn["good"][port] + drawn["sop_inside"][port] for port in range(4)]
    forwarded = [sum(drawn[kind][port] for kind, (_, _, slot) in EIGHT_STEP_ERRORS.items() if slot != P.SLOT_DROP)
                 for port in range(4)]
    tokens = [sum(drawn[kind][port] for kind, (_, _, slot) in EIGHT_STEP_ERRORS.items() if slot == P.SLOT_DROP)
              for port in range(4)]
    scrubs = sum(1 for slot in e.monitor.slots if slot.kind == SLOT_SCRUB)
    result = {"stages": stages, "limit": limit, "seed": CONTROL_SEED, "frames": 4 * CONTROL_FRAMES_PER_PORT,
              "traffic_cycles": last_cycle - first_cycle, "first_cycle": first_cycle,
              "kinds_drawn": {kind: sum(counts) for kind, counts in drawn.items()},
              "egress_per_lane": [len(sink.frames) for sink in e.sinks],
              "reads_per_stage": reads, "scrub_slots": scrubs,
              "ingress_stalls": sum(source.stalls for source in e.sources),
              "lane_order_errors": lane_order_errors(e),
              "latency_eight_steps": {**latency_figures(values), "over_limit": len(over)} if values else None,
              "latency_histogram": dict(sorted(histogram.items())),
              "over_limit": over[:100]}

    failures = list(e.scoreboard.errors[:10])
    if any(result["lane_order_errors"]):
        failures.append(f"frames out of port order: {result['lane_order_errors']}")
    if result["ingress_stalls"]:
        failures.append(f"ingress tready withdrawn for {result['ingress_stalls']} beats")
    for port in range(4):
        expected = [0] * regs.RX_REASONS
        for kind, reason in MAC_DROP_REASONS.items():
            expected[reason] += drawn[kind][port]
        if len(e.sources[port].eop_cycles) != len(ports[port]):
            failures.append(f"port {port}: {len(e.sources[port].eop_cycles)} tlast beats accepted for "
                            f"{len(ports[port])} frames sent")
        counted = [rx[(port, reason)] for reason in range(regs.RX_REASONS)]
        if counted != expected:
            failures.append(f"RX_DROP[{port}] = {counted} for {expected} by the bad frames drawn")
        if [tx[(port, TX_DROP_PARSE)], tx[(port, TX_DROP_ACTION)]] != [tokens[port], 0]:
            failures.append(f"TX_DROP[{port}] = {[tx[(port, TX_DROP_PARSE)], tx[(port, TX_DROP_ACTION)]]} "
                            f"for {tokens[port]} drop tokens")
        out = len(e.sinks[port].frames)
        if out != good_sent[port] + forwarded[port] or len(rows[port]) != out:
            failures.append(f"lane {port}: {out} frames out, {len(rows[port])} matched, for {good_sent[port]} good "
                            f"frames and {forwarded[port]} that their parse error punts or forwards")
    for kind, (_, code, _) in EIGHT_STEP_ERRORS.items():
        if perr[code] != sum(drawn[kind]):
            failures.append(f"PERR[{code}] = {perr[code]} for {sum(drawn[kind])} {kind} frames")
    if len(values) != sum(good_sent):
        failures.append(f"latency of {len(values)} of {sum(good_sent)} good eight-step frames measured")
    expected_reads = (last_cycle - first_cycle) // (2 * CONTROL_READ_SPACING)
    if sum(map(sum, reads.values())) < expected_reads or not all(map(sum, reads.values())):
        failures.append(f"control reads per stage {reads} in {last_cycle - first_cycle} cycles of traffic")
    if scrubs < (last_cycle - first_cycle) // (2 * CONTROL_SCRUB_INTERVAL):
        failures.append(f"{scrubs} scrub slots in {last_cycle - first_cycle} cycles of traffic")

    late = []
    if over:
        cases = []
        for late_frame in over[:8]:
            text = f"port {late_frame['port']} EOP {late_frame['eop']} first beat {late_frame['first_beat']} " \
                   f"({late_frame['latency']})"
            before = late_frame["before"]
            if before is not None:
                text += (f", {'good' if before['good'] else 'parse error'} frame before it EOP {before['eop']} "
                         f"beats {before['first']} to {before['last']} ({before['latency']})")
            cases.append(text)
        late.append(f"{len(over)} of {len(values)} good eight-step frames over {limit} cycles, latency "
                    f"{min(values)} to {max(values)}: " + "; ".join(cases))
    conclude(dut, "latency_line_rate_control_reads", "eight-step latency with control reads", result, failures,
             late)
