import random
import time

import cocotb
import env  # noqa: F401, before the model imports
from lgsmodel import phv as P
from lgsmodel.parser import parse
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether

from env import regs
from env.monitor import FRAME_SLOTS, SLOT_SCRUB
from tb_targets import (IDLE_SLOT_EVERY, LANE_SLACK, LINE_RATE_CYCLES, STAGE_CYCLES, beats, bring_up_eight_steps,
                        conclude, feed_schedules, lane_held, lane_order_errors, line_cycles, settle,
                        stage_latency_limit, udp_stack)

# fixed lines of the parser format's latency table for a one-word window: EOP to pop, pop to
# slot_o, and slot_o to the first beat less the stages
EOP_TO_POP = 2
POP_TO_SLOT = 38
DEPARSE_LINE = 13
# bound of the admission wait in the latency table
LATENCY_ADMISSION_WAIT = 3
WORD_BYTES = 64
PARSE_LIMIT = 256
# the review's figures at eight stages
EIGHT_STAGES = 8


def window_words(length):
    return -(-min(length, PARSE_LIMIT) // WORD_BYTES)


def review_figure(figure, stages):
    """A figure of the design review, given at eight stages, at `stages` stages."""
    return figure - STAGE_CYCLES * (EIGHT_STAGES - stages)


def checked_eight_steps(config, frames):
    for frame in frames:
        result = parse(config, frame, 0)
        assert (result.steps, result.perr) == (8, P.PERR_NONE), \
            f"{len(frame)}-byte frame takes {result.steps} steps, parse error {result.perr}"


def frame_rows(e, sent, stages, config):
    """Per frame of every port, in port order: the sent item, its latency and the waits of its
    three segments beyond the fixed lines of its window.

    `sent` holds the items (dicts with at least "frame") of each port in send order. The pop cycle
    is ts_ingress moved onto the testbench's cycle count by the slot's ts_pipe, which the parser
    stamps in the cycle before the slot is on slot_o.
    """
    slots = {(slot.port, slot.ts_ingress): slot for slot in e.monitor.slots if slot.kind in FRAME_SLOTS}
    rows = []
    for port, (source, sink) in enumerate(zip(e.sources, e.sinks)):
        eops, frames = source.eop_cycles, sink.frames
        held = lane_held(frames, eops)
        for item, eop, out, lane_wait in zip(sent[port], eops, frames, held):
            slot = slots[(port, out.user["ts_ingress"])]
            pop = slot.ts_ingress + slot.cycle - slot.ts_pipe - 1
            words = window_words(len(item["frame"]))
            rows.append({**{key: value for key, value in item.items() if key != "frame"},
                         "steps": parse(config, item["frame"], port).steps,
                         "port": port, "words": words, "eop": eop, "latency": out.sof_cycle - eop,
                         "admission_wait": pop - eop - EOP_TO_POP,
                         "parser_wait": slot.cycle - pop - POP_TO_SLOT - (words - 1),
                         "egress_wait": out.sof_cycle - slot.cycle - STAGE_CYCLES * stages - DEPARSE_LINE,
                         "lane_held": lane_wait})
    return rows


def worst(rows):
    """Figures of a set of rows: count, latency range and the largest wait of each segment, and
    the segments of the slowest frame."""
    if not rows:
        return None
    slowest = max(rows, key=lambda row: row["latency"])
    keys = ("latency", "admission_wait", "parser_wait", "egress_wait")
    return {"frames": len(rows), "min": min(row["latency"] for row in rows), "max": slowest["latency"],
            **{f"max_{key}": max(row[key] for row in rows) for key in keys[1:]},
            "slowest": {key: slowest[key] for key in ("port", "eop", "words") + keys}}


def run_checks(e, sent, rows, rx, perr, tx):
    """Failures of the checks that every case shares: the scoreboard, port order, every frame out
    and measured, and nothing dropped or in error."""
    failures = list(e.scoreboard.errors[:10])
    order = lane_order_errors(e)
    if any(order):
        failures.append(f"frames out of port order: {order}")
    for port in range(4):
        counts = (len(sent[port]), len(e.sources[port].eop_cycles), len(e.sinks[port].frames))
        if len(set(counts)) != 1:
            failures.append(f"port {port}: {counts[0]} frames sent, {counts[1]} EOPs, {counts[2]} out")
    if len(rows) != sum(len(items) for items in sent):
        failures.append(f"{len(rows)} of {sum(len(items) for items in sent)} frames measured")
    if sum(rx.values()) or sum(tx.values()) or sum(perr.values()):
        failures.append(f"{sum(rx.values())} receive drops, {sum(tx.values())} egress drops, "
                        f"{sum(perr.values())} parse errors")
    return failures


def over_limit(name, rows, limit):
    values = [row["latency"] for row in rows]
    if not values or max(values) <= limit:
        return []
    late = sorted((row for row in rows if row["latency"] > limit), key=lambda row: -row["latency"])
    return [f"{len(late)} of {len(values)} {name} over {limit} cycles, {min(values)} to {max(values)}; slowest "
            + "; ".join(f"port {row['port']} EOP {row['eop']} ({row['latency']}: admission wait "
                        f"{row['admission_wait']}, parser wait {row['parser_wait']}, egress wait "
                        f"{row['egress_wait']})" for row in late[:4])]


async def send_schedules(e, schedules):
    """Send the (start cycle, item) lists of the ports, each frame at its start cycle counted from
    now; returns the items of each port in send order."""
    await feed_schedules(e, [[(start, item["frame"]) for start, item in schedule] for schedule in schedules])
    return [[item for _, item in schedule] for schedule in schedules]


async def start_case(dut, seed):
    e, templates = await bring_up_eight_steps(dut, seed, 400000)
    return e, templates, e.params["NUM_STAGES"], e.model.config.parser(1)


async def finish_case(e, sent, scrubbing=False):
    """Wait for the traffic, stop the scrubber and settle; returns the rows and the shared failures."""
    for source in e.sources:
        await source.wait_idle()
    if scrubbing:
        await e.lgs.write(regs.SCRUB_INTERVAL, 0)
    rx, perr, tx = await settle(e)
    rows = frame_rows(e, sent, e.params["NUM_STAGES"], e.model.config.parser(1))
    return rows, run_checks(e, sent, rows, rx, perr, tx)


async def switch_scrub(e, changes):
    origin = e.harness.cycle
    for cycle, interval in changes:
        await e.harness.cycles(max(0, origin + cycle - e.harness.cycle))
        await e.lgs.write(regs.SCRUB_INTERVAL, interval)


def parse_steps_frame(rng, steps):
    """A 64-byte frame that the eight-step program parses in `steps` steps (three to eight)."""
    if steps == 3:
        head = bytes(Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02") /
                     IP(src="10.1.0.%d" % rng.randrange(1, 255), dst="10.3.0.1", ttl=64) /
                     UDP(sport=rng.randrange(1024, 65536), dport=rng.randrange(1, 1024)))
        return head + rng.randbytes(64 - len(head))
    tags, labels = {4: (0, 1), 5: (0, 2), 6: (0, 3), 7: (1, 3), 8: (2, 3)}[steps]
    return udp_stack(rng, tags=tags, labels=labels)


# every port leaves one four-cycle slot in IDLE_SLOT_EVERY idle, which keeps 64-byte frames at the
# rate of a 100GbE port; every frame ends its EOP in the second cycle of a slot, so the four ports
# present their descriptors in one cycle
SLOT_EOP = 1


class GridPort:
    """Start cycles of one port's frames: each at the earliest cycle that keeps the line rate, ends
    its EOP in the second cycle of a slot that is not idle, and does not end before its lane has
    sent the frame before it."""

    def __init__(self):
        self.last = None
        self.schedule = []

    def place(self, item, earliest=0):
        b = beats(item["frame"])
        start = earliest
        if self.last is not None:
            last_start, last_length, last_beats = self.last
            start = max(start, last_start + line_cycles(last_length), last_start + last_beats,
                        last_start + 2 * last_beats + LANE_SLACK - b)
        eop = start + b - 1
        eop += (SLOT_EOP - eop) % LINE_RATE_CYCLES
        while (eop // LINE_RATE_CYCLES) % IDLE_SLOT_EVERY == IDLE_SLOT_EVERY - 1:
            eop += LINE_RATE_CYCLES
        start = eop - b + 1
        self.last = (start, len(item["frame"]), b)
        self.schedule.append((start, item))
        return eop


class TrialPorts:
    """Frames of the four ports placed by their EOP cycle, trial after trial, each trial `spacing`
    cycles after the one before, so that the block is idle when a trial starts. The trials may
    follow the frames already in `schedules`."""

    def __init__(self, rng, spacing, schedules=None):
        self.rng = rng
        self.spacing = spacing
        self.schedules = schedules or [[] for _ in range(4)]
        self.base = max((schedule[-1][0] for schedule in self.schedules if schedule), default=0) + spacing
        self.trial = 0

    def fits(self, port, eop, frame):
        start = eop - beats(frame) + 1
        if not self.schedules[port]:
            return start >= 0
        last_start, last = self.schedules[port][-1]
        return start > last_start + beats(last["frame"]) - 1 and start >= last_start + line_cycles(len(last["frame"]))

    def add(self, port, eop, frame, **info):
        """Place a frame with its EOP `eop` cycles after the trial's base."""
        eop += self.base
        assert self.fits(port, eop, frame), f"trial {self.trial}: port {port} cannot end a frame in cycle {eop}"
        self.schedules[port].append((eop - beats(frame) + 1, {"frame": frame, "trial": self.trial, **info}))

    def next_trial(self, spacing=None):
        self.trial += 1
        self.base += spacing or self.spacing


# A long frame of a fetching port, whose payload its lane reads during the fetch, ends its EOP
# one of payload_leads() cycles before the fetched frame, and the frame behind the fetched one
# starts one of BEHIND_DELAYS cycles after the line time, so that the fetch meets the payload
# reads and the ingress writes in every phase (interface manual, Port buffer reads). The lane
# starts the payload reads 4 cycles after slot_i (parser format, Capacity and latency).
LANE_ENTRY = 4
PAYLOAD_MARGINS = (4, 5)
PAYLOAD_LENGTH = 1000
BEHIND_LENGTH = 320
BEHIND_DELAYS = range(4)


def payload_leads(stages):
    """Leads in which the payload reads of the long frame are under way when the fetched frame's
    window is fetched, one of each parity of their cadence."""
    reads = EOP_TO_POP + POP_TO_SLOT + STAGE_CYCLES * stages + LANE_ENTRY
    return tuple(reads + margin for margin in PAYLOAD_MARGINS)


def payload_before(ports, port, eop, lead, **info):
    ports.add(port, eop - lead, udp_stack(ports.rng, length=PAYLOAD_LENGTH), role="payload", **info)


def behind(ports, port, eop, frame, delay, **info):
    """A long frame on `port` starting `delay` cycles after the line time of `frame`, which ends its
    EOP in cycle `eop`."""
    after = udp_stack(ports.rng, length=BEHIND_LENGTH)
    start = eop - beats(frame) + 1 + line_cycles(len(frame)) + delay
    ports.add(port, start + beats(after) - 1, after, role="behind", **info)


# DR28
WINDOW_LENGTHS = {2: (65, 128), 3: (129, 192), 4: (193, 320)}
WINDOW_ROUNDS = 3
WINDOW_TRAIN = 16
SHORT_TRAIN = 24
# Scrub intervals of the three kinds of train: a scrub slot every five cycles, the closest
# spacing of the control unit, in the room that long frames on every port leave, every ten
# cycles with one long port, and one in IDLE_SLOT_EVERY cycles under 64-byte frames on every
# port, which the idle slots of the ports make room for. The scrubber is slowed this many cycles
# ahead of the last EOP of a train, so that its slots are out before the next train comes.
SCRUB_INTERVALS = {"all_long": 5, "one_long": 10, "short": IDLE_SLOT_EVERY + 1}
SCRUB_STOP = 48
SCRUB_START = 8
# behind the trains, trials in which the four ports end a frame of each window size in one cycle
# from an idle block
WINDOW_TRIAL_SPACING = 200
WINDOW_REVIEW = {2: 203, 3: 206, 4: 209}
WINDOW_MIN_FRAMES = 200


def window_schedules(rng, templates, stages):
    """Trains of one window size, each behind a train of 64-byte templates on every port: a train
    of WINDOW_TRAIN long frames on every port in step, and a train of as many long frames on one
    port while the others send 64-byte templates. Returns the schedules and the (cycle, interval)
    changes of the scrubber."""
    ports = [GridPort() for _ in range(4)]
    scrub = []

    def train(kind, lengths_of_port, count):
        eops = []
        for number in range(count):
            placed = []
            for port, lengths in enumerate(lengths_of_port):
                if lengths:
                    frame = rng.choice(templates) if lengths[number] == 64 else udp_stack(rng, length=lengths[number])
                    placed.append(ports[port].place({"frame": frame, "train": kind}))
            # ports without long frames fill the cycles of the long port's frame with templates
            for port, lengths in enumerate(lengths_of_port):
                while not lengths and ports[port].last[0] < max(placed) - 1:
                    ports[port].place({"frame": rng.choice(templates), "train": kind})
            eops += placed
        if kind != "short":
            scrub.append((min(eops) + SCRUB_START, SCRUB_INTERVALS[kind]))
            scrub.append((max(eops) - SCRUB_STOP, SCRUB_INTERVALS["short"]))

    for number in range(WINDOW_ROUNDS):
        for words, (low, high) in WINDOW_LENGTHS.items():
            train("short", [[64] * SHORT_TRAIN] * 4, SHORT_TRAIN)
            train("all_long", [[rng.randint(low, high) for _ in range(WINDOW_TRAIN)] for _ in range(4)],
                  WINDOW_TRAIN)
            train("short", [[64] * SHORT_TRAIN] * 4, SHORT_TRAIN)
            long_port = (number + words) % 4
            train("one_long", [[rng.randint(low, high) for _ in range(WINDOW_TRAIN)] if port == long_port else []
                               for port in range(4)], WINDOW_TRAIN)
    schedules = [port.schedule for port in ports]

    # in step from an idle block, in each phase of the payload reads and the writes
    trials = TrialPorts(rng, WINDOW_TRIAL_SPACING, schedules)
    for low, high in WINDOW_LENGTHS.values():
        for lead in payload_leads(stages):
            for delay in BEHIND_DELAYS:
                for port in range(4):
                    payload_before(trials, port, 0, lead, train="payload")
                    frame = udp_stack(rng, length=rng.randint(low, high))
                    trials.add(port, 0, frame, train="in_step")
                    behind(trials, port, 0, frame, delay, train="behind")
                trials.next_trial()
    return schedules, scrub


@cocotb.test()
async def window_words_bank_busy(dut):
    """DR28: eight-step frames whose window is two, three or four buffer words, at line rate in
    trains on four ports in step and on one port beside 64-byte frames on the others, between
    trains of 64-byte eight-step frames, and then on four ports in step from an idle block.

    In a train the next frame of a port writes its buffer while a window is fetched, and the lane
    reads the payload of the frames before it, which the payload reader is expected to want. Both
    are what the port buffer refuses a window word for (interface manual, Port buffer reads). The
    ports end their EOPs in one cycle (admission wait), scrub slots every five cycles, or ten with
    one long port, hold back releases (release wait), and the 64-byte frames load the step
    slots. From an idle block, each long frame follows a long frame whose payload its lane reads
    during the fetch, and the frame behind it is written in each of four phases. Every eight-step
    frame that does not wait behind a longer frame of its own lane must leave within the limit.
    """
    wall = time.monotonic()
    e, templates, stages, config = await start_case(dut, 28)
    rng = random.Random(28)
    schedules, scrub = window_schedules(rng, templates, stages)
    for schedule in schedules:
        checked_eight_steps(config, [item["frame"] for _, item in schedule])
    span = max(schedule[-1][0] for schedule in schedules)
    e.harness.extend(span + 100000)
    scrubber = cocotb.start_soon(switch_scrub(e, scrub))
    sent = await send_schedules(e, schedules)
    await scrubber
    rows, failures = await finish_case(e, sent, scrubbing=True)

    limit = stage_latency_limit(stages)
    measured = [row for row in rows if not row["lane_held"] and row["steps"] == 8]
    scrubs = sum(1 for slot in e.monitor.slots if slot.kind == SLOT_SCRUB)
    result = {"stages": stages, "limit": limit, "frames": len(rows), "cycles": span,
              "lane_held": sum(1 for row in rows if row["lane_held"]), "scrub_slots": scrubs,
              "by_window": {words: worst([row for row in measured if row["words"] == words]) for words in range(1, 5)},
              "in_step_by_window": {words: worst([row for row in measured if row["words"] == words
                                                  and row["train"] == "in_step"]) for words in WINDOW_LENGTHS},
              "review": {words: review_figure(figure, stages) for words, figure in WINDOW_REVIEW.items()},
              "wall_seconds": round(time.monotonic() - wall)}
    # a long train spans at least eight cycles a frame
    if scrubs < WINDOW_ROUNDS * len(WINDOW_LENGTHS) * WINDOW_TRAIN * 8 // SCRUB_INTERVALS["one_long"] // 2:
        failures.append(f"{scrubs} scrub slots, fewer than half of those due in the long trains")
    for words in WINDOW_LENGTHS:
        if sum(1 for row in measured if row["words"] == words) < WINDOW_MIN_FRAMES:
            failures.append(f"fewer than {WINDOW_MIN_FRAMES} frames of {words} words found their lane idle")
    conclude(dut, "window_words_bank_busy", "DR28 windows of two to four words", result, failures,
             over_limit("eight-step frames that found their lane idle", measured, limit))


# DR29
SHARED_SPACING = 160
# The loaders end their EOPs one cycle apart, port by port, so they are popped in that order and
# take one engine each. The first parses in three steps and leaves engine 0 while the others
# still count, so two frames popped in consecutive cycles in that window both go to engine 0.
SHARED_LOADERS = 8
SHARED_FIRST_STEPS = 3
SHARED_PAIRS = ((0, 1), (1, 2))
SHARED_OFFSETS = range(14, 26)
# EOP offsets of the window in which engine 0 took both frames, as measured, where the banks are
# made busy, and the offsets around it at which four ports end their frames in one cycle
SHARED_BUSY_OFFSETS = range(20, 24)
IN_STEP_OFFSETS = range(18, 25)
BUSY_SPACING = 240
# The first frame's window is four words, so a second frame of the same engine waits for four
# grants with free banks, and for up to 13 cycles with busy ones (3n + 1).
FETCHED_LENGTH = 193
SHARED_ROLES = ("first", "second", "third", "fourth")
SHARED_REVIEW = {2: 204, 4: 212}


def shared_trials(rng, templates, stages):
    ports = TrialPorts(rng, BUSY_SPACING)

    def trial(case, fetched, offset, lead=None, delay=0):
        """Loaders, then the fetched (port, EOP, frame) list, with busy banks when `lead` is set."""
        if lead:
            for port, eop, _ in fetched:
                payload_before(ports, port, eop, lead)
        for number in range(SHARED_LOADERS):
            ports.add(number % 4, number, parse_steps_frame(rng, SHARED_FIRST_STEPS if number == 0 else 8),
                      role="loader")
        for (port, eop, frame), role in zip(fetched, SHARED_ROLES):
            ports.add(port, eop, frame, role=role, case=case, busy=bool(lead), offset=offset, phase=(lead, delay))
        if lead:
            for port, eop, frame in fetched:
                behind(ports, port, eop, frame, delay)
        ports.next_trial(BUSY_SPACING if lead else SHARED_SPACING)

    def two(first, second, offset):
        return [(first, offset, udp_stack(rng, length=FETCHED_LENGTH)), (second, offset + 1, rng.choice(templates))]

    def four(offset):
        return [(port, offset, udp_stack(rng, length=FETCHED_LENGTH)) for port in range(4)]

    # busy banks in the window, in every phase of the payload reads and the writes behind
    for offset in SHARED_BUSY_OFFSETS:
        for lead in payload_leads(stages):
            for delay in BEHIND_DELAYS:
                trial("two", two(*SHARED_PAIRS[0], offset), offset, lead, delay)
            trial("four", four(offset), offset, lead)

    # free banks across the window
    for first, second in SHARED_PAIRS:
        for offset in SHARED_OFFSETS:
            trial("two", two(first, second, offset), offset)
    for offset in IN_STEP_OFFSETS:
        trial("four", four(offset), offset)
    return ports.schedules


@cocotb.test()
async def shared_engine_fetch(dut):
    """DR29: frames of two and of four ports admitted into one engine, whose window fetches meet.

    The dispatcher places a frame in the engine with the fewest contexts started or waiting to
    start, the lower engine on a tie, and a frame no longer counts once it has taken six steps
    (parser format, Admission). Loaders of chosen step counts, popped one per cycle, leave one
    engine emptier than the others, so frames popped in consecutive cycles go to it together,
    and a port loads its window request only when no other port holds one for the same engine.
    The first frame's window is four words, so a second frame of the same engine waits for four
    grants. With the banks busy, a long frame of each fetching port is sent on its lane during the
    fetch and a long frame is written behind the fetched one, in eight phases, so the fetches
    can be refused (interface manual, Port buffer reads). The EOPs of the fetched frames are
    swept across the window, for two ports one cycle apart and for four ports in one cycle, whose
    first two frames popped go to engine 0. More than two frames in one engine needs one engine
    emptier than the others by two, which 64-byte loaders popped one per cycle do not reach,
    because a loader counts for only about 23 cycles and a three-step loader leaves about 20
    cycles after its pop. Every eight-step frame must leave within the limit.
    """
    wall = time.monotonic()
    e, templates, stages, config = await start_case(dut, 29)
    rng = random.Random(29)
    schedules = shared_trials(rng, templates, stages)
    for schedule in schedules:
        checked_eight_steps(config, [item["frame"] for _, item in schedule if item["role"] != "loader"])
    span = max(schedule[-1][0] for schedule in schedules)
    e.harness.extend(span + 100000)
    sent = await send_schedules(e, schedules)
    rows, failures = await finish_case(e, sent)

    limit = stage_latency_limit(stages)
    measured = [row for row in rows if not row["lane_held"] and row["steps"] == 8]
    result = {"stages": stages, "limit": limit, "frames": len(rows), "trials": max(row["trial"] for row in rows) + 1,
              "cycles": span, "lane_held": sum(1 for row in rows if row["lane_held"]),
              "all_eight_steps": worst(measured),
              "review": {ports: review_figure(figure, stages) for ports, figure in SHARED_REVIEW.items()},
              "wall_seconds": round(time.monotonic() - wall)}
    for case, roles in (("two", SHARED_ROLES[:2]), ("four", SHARED_ROLES)):
        for busy in (True, False):
            selected = [row for row in rows if row.get("case") == case and row.get("busy") == busy]
            if not selected:
                continue
            key = f"{case}_{'busy' if busy else 'free'}"
            result[key] = {role: worst([row for row in selected if row["role"] == role]) for role in roles}
            # per trial, the parser wait of each of the frames, to show where the fetches met
            trials = {}
            for row in selected:
                trials.setdefault(row["trial"], {"offset": row["offset"], "phase": row["phase"]})[row["role"]] = \
                    row["parser_wait"]
            result[f"{key}_parser_waits"] = [[trials[trial][field] for field in ("offset", "phase") + roles]
                                             for trial in sorted(trials)]
    met = [row for row in rows if row.get("case") == "two" and row["role"] == "second"
           and row["parser_wait"] >= window_words(FETCHED_LENGTH)]
    result["two_met"] = len(met)
    if not met:
        failures.append("no second frame waited for the grants of a four-word first window, so the fetches never met")
    conclude(dut, "shared_engine_fetch", "DR29 fetches of one engine", result, failures,
             over_limit("eight-step frames that found their lane idle", measured, limit))


# DR30
PRESENT_TRIALS = 8
PRESENT_PERIODS = 20
# Each period has PRESENT_IN_STEP groups of EOPs in step four cycles apart, the last of which is
# followed by the first port's next EOP four cycles later and the others' five cycles later; the
# ports are back in step nine cycles after that group.
PRESENT_IN_STEP = 7
PRESENT_EARLY = 4
PRESENT_LATE = 5
PRESENT_REALIGN = 9
# spare slots of a period (36 frames in 37 cycles) that a scrub slot can take
PRESENT_SCRUB_INTERVAL = 40
PRESENT_REVIEW = 201


def present_schedules(rng, templates):
    """Per port the (start, item) list of the DR30 pattern. In each trial one port is the first
    port. It ends a lone frame one line time ahead of the first EOPs in step, so that it is the
    last port served by the round-robin when the four descriptors are presented, and the periods
    follow. A trial starts one idle line time after the one before."""
    schedules = [[] for _ in range(4)]

    def add(port, eop, role):
        frame = rng.choice(templates)
        schedules[port].append((eop - beats(frame) + 1, {"frame": frame, "role": role, "first": first}))

    eop = PRESENT_REALIGN
    for trial in range(PRESENT_TRIALS):
        first = trial % 4
        add(first, eop - LINE_RATE_CYCLES, "lead")
        for _ in range(PRESENT_PERIODS):
            for group in range(PRESENT_IN_STEP):
                for port in range(4):
                    add(port, eop, "in_step")
                if group < PRESENT_IN_STEP - 1:
                    eop += LINE_RATE_CYCLES
            for port in range(4):
                add(port, eop + (PRESENT_EARLY if port == first else PRESENT_LATE),
                    "early" if port == first else "late")
            eop += PRESENT_REALIGN
        eop += PRESENT_REALIGN
    return schedules


@cocotb.test()
async def next_descriptor_after_pop(dut):
    """DR30: four ports end their EOPs in one cycle, then the first port's next frame ends its EOP
    four cycles later and the other ports' five cycles later, as when the others take the extra
    cycle of the 100GbE rate at 64 bytes and the first port does not; 64-byte eight-step frames
    at line rate in step between these, each port in turn the first port, with a scrub slot
    every 40 cycles in the spare slots.

    The dispatcher admits one frame per cycle and serves the ports round-robin, a port whose frame
    was popped in the cycle before is not eligible, and a port presents its next descriptor only
    after the pop of the one before (parser format, Admission). A lone frame of the first port
    ahead of the pattern makes it the last port served when the four ports present at once. Its
    early frame is then presented with the others' late frames, after its own pop, and is served
    last again, so it waits six cycles from EOP to pop against the five of the latency table, and
    the pattern keeps the first port last from then on. It carries 36 frames in 37 cycles, which
    keeps the step slots and the releases busy.
    """
    wall = time.monotonic()
    e, templates, stages, config = await start_case(dut, 30)
    rng = random.Random(30)
    schedules = present_schedules(rng, templates)
    span = max(schedule[-1][0] for schedule in schedules)
    e.harness.extend(span + 100000)
    await e.lgs.write(regs.SCRUB_INTERVAL, PRESENT_SCRUB_INTERVAL)
    sent = await send_schedules(e, schedules)
    rows, failures = await finish_case(e, sent, scrubbing=True)

    limit = stage_latency_limit(stages)
    measured = [row for row in rows if not row["lane_held"] and row["steps"] == 8]
    early = [row for row in measured if row["role"] == "early"]
    beyond = [row for row in early if row["admission_wait"] > LATENCY_ADMISSION_WAIT]
    result = {"stages": stages, "limit": limit, "frames": len(rows), "cycles": span,
              "lane_held": sum(1 for row in rows if row["lane_held"]),
              "scrub_slots": sum(1 for slot in e.monitor.slots if slot.kind == SLOT_SCRUB),
              "all": worst(measured), "early": worst(early),
              "early_beyond_admission_bound": len(beyond), "early_beyond_worst": worst(beyond),
              "admission_waits": {wait: sum(1 for row in measured if row["admission_wait"] == wait)
                                  for wait in sorted({row["admission_wait"] for row in measured})},
              "review": review_figure(PRESENT_REVIEW, stages), "wall_seconds": round(time.monotonic() - wall)}
    if not beyond:
        failures.append(f"no early frame waited more than {LATENCY_ADMISSION_WAIT} cycles for admission, "
                        "so the pattern was not built")
    conclude(dut, "next_descriptor_after_pop", "DR30 next descriptor after the pop", result, failures,
             over_limit("eight-step frames that found their lane idle", measured, limit))


# DR31
OFFER_BLOCKS = 1
OFFER_BLOCK_CYCLES = 960
# The offering port ends a frame every six cycles with eight, six and four steps in turn, so the
# three frames, popped six cycles apart, finish together in three engines and offer to the one
# store of their port at once. In the control blocks every frame of the port takes eight steps.
OFFER_SPACING = 6
OFFER_STEPS = (8, 6, 4)
# spare slots beside three ports at line rate and a frame every six cycles
OFFER_SCRUB_INTERVAL = 16
OFFER_REVIEW = (202, 203)


def offer_schedules(rng, templates):
    """Blocks of OFFER_BLOCK_CYCLES cycles, each port in turn the offering port, first with the
    step pattern and then as a control block; the other ports send 64-byte templates at line rate
    in step."""
    grid = [GridPort() for _ in range(4)]
    schedules = [port.schedule for port in grid]
    start = 0
    for _ in range(OFFER_BLOCKS):
        for offering in range(4):
            for kind in ("pattern", "control"):
                end = start + OFFER_BLOCK_CYCLES
                for port in range(4):
                    if port == offering:
                        continue
                    while grid[port].last is None or grid[port].last[0] < end - LINE_RATE_CYCLES:
                        grid[port].place({"frame": rng.choice(templates), "block": kind, "offering": offering,
                                          "role": "line_rate"}, earliest=start)
                port = grid[offering]
                eop = start + LINE_RATE_CYCLES + SLOT_EOP if port.last is None else max(
                    start, port.last[0] + LINE_RATE_CYCLES + beats(bytes(port.last[1])))
                number = 0
                while eop < end:
                    steps = OFFER_STEPS[number % len(OFFER_STEPS)] if kind == "pattern" else 8
                    frame = parse_steps_frame(rng, steps)
                    port.last = (eop - beats(frame) + 1, len(frame), beats(frame))
                    port.schedule.append((eop - beats(frame) + 1, {"frame": frame, "block": kind,
                                                                  "offering": offering, "role": "offering"}))
                    eop += OFFER_SPACING
                    number += 1
                start = end
    return schedules


@cocotb.test()
async def offer_behind_store_wait(dut):
    """DR31: a finished frame held in its engine's output register behind the offer of a frame of
    another port that waits for its own store.

    A port's store takes one write per cycle and none in a cycle in which it is read for a
    release, the engine with the port's head frame is served first and the others round-robin,
    and a frame's context is freed only when its slot moves to its engine's output register
    (parser format, Admission and Reorder store and output order). The offering port ends a frame
    every six cycles with eight, six and four steps in turn, so three of its frames finish
    together in three engines and offer at once, while the head frame of the three is written
    and then released. The two others wait for their store, and the 64-byte eight-step frames of
    the three other ports, at line rate in step, finish behind them in those engines. A control
    block in which the offering port's frames all take eight steps gives the waits without the
    meeting offers. Every eight-step frame must leave within the limit.
    """
    wall = time.monotonic()
    e, templates, stages, config = await start_case(dut, 31)
    rng = random.Random(31)
    schedules = offer_schedules(rng, templates)
    for schedule in schedules:
        checked_eight_steps(config, [item["frame"] for _, item in schedule if item["role"] == "line_rate"])
    span = max(schedule[-1][0] for schedule in schedules)
    e.harness.extend(span + 100000)
    await e.lgs.write(regs.SCRUB_INTERVAL, OFFER_SCRUB_INTERVAL)
    sent = await send_schedules(e, schedules)
    rows, failures = await finish_case(e, sent, scrubbing=True)
    for row in rows:
        if row["role"] == "offering" and row["block"] == "pattern" and row["steps"] not in OFFER_STEPS:
            failures.append(f"offering frame of {row['steps']} steps")

    limit = stage_latency_limit(stages)
    measured = [row for row in rows if not row["lane_held"] and row["steps"] == 8]
    result = {"stages": stages, "limit": limit, "frames": len(rows), "cycles": span,
              "lane_held": sum(1 for row in rows if row["lane_held"]),
              "scrub_slots": sum(1 for slot in e.monitor.slots if slot.kind == SLOT_SCRUB),
              "review": [review_figure(figure, stages) for figure in OFFER_REVIEW],
              "wall_seconds": round(time.monotonic() - wall)}
    for kind in ("pattern", "control"):
        for role in ("line_rate", "offering"):
            selected = [row for row in measured if row["block"] == kind and row["role"] == role]
            result[f"{kind}_{role}"] = worst(selected)
            waits = {}
            for row in selected:
                waits[row["parser_wait"]] = waits.get(row["parser_wait"], 0) + 1
            result[f"{kind}_{role}_parser_waits"] = dict(sorted(waits.items()))
    conclude(dut, "offer_behind_store_wait", "DR31 offer behind a store wait", result, failures,
             over_limit("eight-step frames that found their lane idle", measured, limit))
