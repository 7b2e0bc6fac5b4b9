import random
import re

import cocotb
from cocotb.triggers import FallingEdge

import parse_graphs as g
import sim
from parse_env import NUM_PORTS, ParseEnv
from parse_model import (PERR_BUDGET, PERR_MISS, PERR_STACK, POLICY_CONTINUE, POLICY_CPU,
                         POLICY_DROP, SLOT_CTRL, SLOT_DROP, SLOT_PKT, SLOT_PUNT, SLOT_SCRUB,
                         parse)

PARSE_PKG = (sim.RTL / "parse" / "lgs_parse_pkg.sv").read_text()
DEPTH = int(re.search(r"ReorderDepth\s*=\s*(\d+)", PARSE_PKG).group(1))
SEQ_W = int(re.search(r"SeqW\s*=\s*(\d+)", PARSE_PKG).group(1))

FRAME_KINDS = (SLOT_PKT, SLOT_DROP, SLOT_PUNT)
MIN_FRAME = 60
ETH_DST = bytes.fromhex("020000000001")
BUDGET_STEPS = 40

# cycles from a release at the in-flight limit to the next pop of that port
RESUME_BOUND = 12

# cycles of full load beside the held port
FEED_CYCLES = 700


def looped(rng, steps, tail=None):
    """A frame of the standard graph's loop states that takes `steps` steps.

    Above 32 steps the frame ends with the budget error. The source address and tail are
    random, so every frame has a PHV of its own.
    """
    src = bytes([0x02]) + rng.getrandbits(40).to_bytes(5, "big")
    tail = rng.randrange(0, 40) if tail is None else tail
    rest = bytes(rng.getrandbits(8) for _ in range(tail))
    if steps == 1:
        data = ETH_DST + src + (0x9000).to_bytes(2, "big") + rest
    else:
        data = ETH_DST + src + g.ETYPE_LOOP.to_bytes(2, "big") + bytes(steps - 2) + b"\xff" + rest
    return data + bytes(max(0, MIN_FRAME - len(data)))


def vlan_stack_frame(rng):
    """Three VLAN tags, which end in the VLAN state with the stack error."""
    tags = b"".join((0x8100).to_bytes(2, "big") + rng.getrandbits(12).to_bytes(2, "big")
                    for _ in range(3))
    return ETH_DST + bytes(6) + tags + (0x0800).to_bytes(2, "big") + bytes(40)


def bad_version_frame(rng):
    """An IPv4 ethertype with IP version 5, which misses in the IPv4 state."""
    ip = bytes([0x55]) + bytes(rng.getrandbits(8) for _ in range(39))
    return ETH_DST + bytes(6) + (0x0800).to_bytes(2, "big") + ip + bytes(6)


async def cycles(env, n):
    for _ in range(n):
        await FallingEdge(env.dut.clk_i)


async def wait_for(env, condition, limit, what):
    start = env.cycle
    while not condition():
        await FallingEdge(env.dut.clk_i)
        assert env.cycle - start < limit, f"{what} not seen within {limit} cycles"


def slot_cycle(result):
    f, _, _, latency = result
    return f.pop_cycle + latency


def check_delivery(env, frames, results=None):
    """Every frame left exactly once, and every port's frames in their order of admission."""
    results = env.results if results is None else results
    out = [f.ident for f, _, _, _ in results]
    assert len(out) == len(set(out)), "a frame left twice"
    missing = {f.ident for f in frames} - set(out)
    assert not missing, f"{len(missing)} of {len(frames)} frames never left"
    for p in range(NUM_PORTS):
        mine = [f for f, _, _, _ in results if f.port == p]
        idents = [f.ident for f in mine]
        pops = [f.pop_cycle for f in mine]
        assert idents == sorted(idents), f"port {p} frames left out of order"
        assert pops == sorted(pops), f"port {p} slots not in pop order"


def check_spacing(log):
    """At most one slot a cycle and never one port in two consecutive cycles."""
    last_cycle = None
    last_port = None
    for cycle, kind, port, _ in log:
        assert last_cycle is None or cycle > last_cycle, f"cycle {cycle}: two slots in one cycle"
        if kind in FRAME_KINDS:
            assert not (last_port == port and last_cycle == cycle - 1), \
                f"cycle {cycle}: port {port} in two consecutive cycles"
            last_port = port
        else:
            assert kind in (SLOT_CTRL, SLOT_SCRUB), f"cycle {cycle}: slot kind {kind}"
            last_port = None
        last_cycle = cycle


def peak_in_flight(env):
    """Most frames of each port popped and not yet on slot_o."""
    events = [(c, 0, p) for c, p in env.pop_log]
    events += [(c, 1, p) for c, k, p, _ in env.slot_log if k in FRAME_KINDS]
    level = [0] * NUM_PORTS
    peak = [0] * NUM_PORTS
    for _, out, p in sorted(events, key=lambda e: (e[0], -e[1])):
        level[p] += -1 if out else 1
        peak[p] = max(peak[p], level[p])
    return peak


def longest_run(log):
    """Longest stretch of slots in consecutive cycles."""
    best = run = 0
    last = None
    for cycle, *_ in log:
        run = run + 1 if last == cycle - 1 else 1
        best = max(best, run)
        last = cycle
    return best


class OrderProbe:
    """Offers at the order leaf's ports: how many are valid at once, and how many wait on a read.

    It only measures the stimulus, and reads the offer and store access fields of the parser
    package types.
    """

    def __init__(self, dut):
        self.order = dut.u_parse.u_order
        self.offer_w = 1 + 2 + SEQ_W
        self.op_w = len(self.order.op_o.value) // NUM_PORTS
        self.engines = len(self.order.offer_i.value) // self.offer_w
        self.most = 0
        self.crowded = 0
        self.deferred = 0

    async def run(self):
        while True:
            await FallingEdge(self.order.clk_i)
            offers = int(self.order.offer_i.value)
            taken = int(self.order.taken_o.value)
            ops = int(self.order.op_o.value)
            valid = []
            for e in range(self.engines):
                offer = (offers >> (self.offer_w * e)) & ((1 << self.offer_w) - 1)
                if offer >> (self.offer_w - 1) and not (taken >> e) & 1:
                    valid.append((offer >> SEQ_W) & 3)
            self.most = max(self.most, len(valid))
            self.crowded += len(valid) >= NUM_PORTS
            for p in range(NUM_PORTS):
                op = (ops >> (self.op_w * p)) & ((1 << self.op_w) - 1)
                reading = op >> (self.op_w - 1) and not (op >> (self.op_w - 2)) & 1
                self.deferred += bool(reading) and p in valid


async def lone_latency(env, rng, steps, port=3):
    """Pop-to-slot cycles of one frame with nothing else in the parser."""
    f = env.add_frame(port, looped(rng, steps))
    await env.drain(2000)
    return next(x for frame, _, _, x in env.results if frame is f)


@cocotb.test()
async def test_sequence_wrap(dut):
    """More than 256 frames a port, with long frames held across the sequence number wrap."""
    rng = random.Random(51)
    env = ParseEnv(dut, seed=51, gnt_prob=0.8)
    await env.setup(g.standard_config(policy=POLICY_CONTINUE))
    wrap = 1 << SEQ_W
    per_port = wrap + DEPTH
    long_at = [{40 + p, wrap - 6 + 2 * p, wrap - 1, wrap + DEPTH - 8} for p in range(NUM_PORTS)]
    frames = []
    order = [[] for _ in range(NUM_PORTS)]
    for i in range(per_port):
        for p in range(NUM_PORTS):
            steps = BUDGET_STEPS if i in long_at[p] else rng.choice([1, 2, 3, 4, 6, 8, 12, 16])
            order[p].append(env.add_frame(p, looped(rng, steps)))
            frames.append(order[p][-1])
    await env.drain(80000)
    env.check()

    # the last frame before the wrap was still held when frames after it were admitted
    out = {r[0].ident: slot_cycle(r) for r in env.results}
    across = [sum(1 for f in order[p][wrap:] if f.pop_cycle < out[order[p][wrap - 1].ident])
              for p in range(NUM_PORTS)]
    dut._log.info(f"frames admitted past the wrap while the frame before it was held {across}")
    assert min(across) >= 8, across

    check_delivery(env, frames)
    check_spacing(env.slot_log)
    counts = [sum(1 for f, _, _, _ in env.results if f.port == p) for p in range(NUM_PORTS)]
    assert counts == [per_port] * NUM_PORTS, counts
    peak = peak_in_flight(env)
    lat = [x for _, _, _, x in env.results]
    dut._log.info(f"{len(frames)} frames, {per_port} a port, peak frames in flight by port "
                  f"{peak}, latency min {min(lat)} max {max(lat)}")

    # the long frames held at least one store address cycle of younger frames behind them
    assert min(peak) > DEPTH // 4, peak


@cocotb.test()
async def test_in_flight_limit(dut):
    """A port held by a budget frame stops at its in-flight limit and resumes on the release."""
    rng = random.Random(52)
    env = ParseEnv(dut, seed=52, gnt_prob=1.0, credit_on_admit=(3, 6))
    share = (24, 16, 16, 16)
    await env.setup(g.standard_config(policy=POLICY_CONTINUE, share=share))

    # a release reaches slot_o as late as a control slot does, which is measured here and
    # checked in the control cases
    env.ctrl_latency = None
    env.send_ctrl(False, 1, 1, 0, 0, 5, 0xABC)
    await wait_for(env, lambda: env.ctrl_results, 100, "the control slot")
    delay = env.ctrl_results[0][0] - env.ctrl_accepts[0]

    # eight-step frames on every port use every step slot, so the head's steps past its
    # eighth wait until the other ports stop
    head = env.add_frame(0, looped(rng, BUDGET_STEPS))
    frames = [head] + [env.add_frame(0, looped(rng, 8)) for _ in range(2 * DEPTH)]
    await wait_for(env, lambda: head.pop_cycle is not None, 200, "the head's pop")
    for _ in range(FEED_CYCLES):
        for p in range(1, NUM_PORTS):
            if len(env.pending_frames[p]) + len(env.desc_fifo[p]) < 2:
                frames.append(env.add_frame(p, looped(rng, 8)))
        await FallingEdge(dut.clk_i)
    await env.drain(20000)
    env.check()
    check_delivery(env, frames)
    check_spacing(env.slot_log)

    # frames of port 0 in flight at each of its pops, releases counted from their decision
    pops = [c for c, p in env.pop_log if p == 0]
    released = sorted(c - delay for c, k, p, _ in env.slot_log if k in FRAME_KINDS and p == 0)
    level = []
    for i, t in enumerate(pops):
        level.append(i + 1 - sum(1 for r in released if r <= t - 1))
    peak = max(level)
    full = pops[level.index(peak)]
    resume = next(t for t in pops if t > full)
    head_out = slot_cycle(next(r for r in env.results if r[0] is head))
    dut._log.info(f"release delay {delay}, port 0 in flight at most {peak} (share {share[0]}) "
                  f"from cycle {full} to its next pop in cycle {resume}, head pop "
                  f"{head.pop_cycle} slot {head_out}")
    assert peak <= DEPTH, f"port 0 admitted with {peak} frames in flight"
    assert peak == DEPTH, (f"port 0 stopped at {peak} frames in flight for {resume - full} "
                           f"cycles while its head was held")

    # the stall at the limit, the release that ends it and the pop after it
    release = next(r for r in released if r >= full)
    stall = resume - full
    dut._log.info(f"port 0 full at cycle {full}, first release decided {release - full} cycles "
                  f"later, next pop {stall} cycles later")
    assert release < resume, "port 0 admitted before a release"
    assert resume - release <= RESUME_BOUND, f"pop {resume - release} cycles after the release"

    # the other ports keep flowing while port 0 waits
    for p in range(1, NUM_PORTS):
        outs = sum(1 for c, k, q, _ in env.slot_log if q == p and k in FRAME_KINDS
                   and full <= c <= resume)
        ins = sum(1 for c, q in env.pop_log if q == p and full <= c <= resume)
        dut._log.info(f"port {p}: {ins} pops and {outs} slots during the stall")
        assert outs >= stall // 20 and ins >= stall // 20, (p, ins, outs, stall)


@cocotb.test()
async def test_engines_finish_together(dut):
    """Equal frames started together on every engine, then back to back at line rate."""
    rng = random.Random(53)
    env = ParseEnv(dut, seed=53, gnt_prob=1.0, credit_delay=(100, 100))
    await env.setup(g.standard_config(policy=POLICY_CONTINUE, share=(48, 16, 16, 16)))
    frames = []
    runs = []
    probe = OrderProbe(dut)
    cocotb.start_soon(probe.run())

    # windows held back until the engines are full, so their frames start within a few cycles
    for steps, ports in ((8, NUM_PORTS), (3, NUM_PORTS), (1, NUM_PORTS), (16, NUM_PORTS), (2, 1)):
        env.gnt_prob = 0.0
        start = len(env.slot_log)
        for _ in range(64 // ports):
            for p in range(ports):
                frames.append(env.add_frame(p, looped(rng, steps, tail=0)))
        await cycles(env, 200)
        waiting = sum(len(q) for q in env.in_flight)
        env.gnt_prob = 1.0
        await env.drain(4000)
        runs.append((steps, ports, waiting, longest_run(env.slot_log[start:])))
    dut._log.info(f"steps, ports, frames waiting for their windows, longest run of slots: "
                  f"{runs}")

    start = len(env.slot_log)
    for _ in range(150):
        for p in range(NUM_PORTS):
            frames.append(env.add_frame(p, looped(rng, 8, tail=0)))
    await env.drain(4000)
    env.check()
    check_delivery(env, frames)
    check_spacing(env.slot_log)
    line = env.slot_log[start:]
    rate = (len(line) - 1) / (line[-1][0] - line[0][0])
    dut._log.info(f"line rate, {len(line)} slots at {rate:.3f} a cycle, at most {probe.most} "
                  f"offers waiting at once, {probe.crowded} cycles with {NUM_PORTS} or more")
    assert rate >= 0.95, rate
    assert all(waiting >= 24 for _, _, waiting, _ in runs), runs
    assert all(run >= 16 for _, ports, _, run in runs if ports > 1), runs
    assert probe.most == probe.engines and probe.crowded >= 20, (probe.most, probe.crowded)


@cocotb.test()
async def test_write_meets_release(dut):
    """Frames one step shorter than the frame ahead finish while that frame is released."""
    rng = random.Random(54)
    env = ParseEnv(dut, seed=54, gnt_prob=0.9)
    await env.setup(g.standard_config(policy=POLICY_CONTINUE))
    frames = []
    probe = OrderProbe(dut)
    cocotb.start_soon(probe.run())

    # a port pops every third cycle and a step takes three, so a staircase finishes together
    for group in range(160):
        top = rng.randrange(4, 14)
        for p in (0, 2) if group % 2 else (1, 3):
            for steps in range(top, max(1, top - rng.randrange(3, 7)), -1):
                frames.append(env.add_frame(p, looped(rng, steps)))
        await cycles(env, rng.randrange(10, 40))
    await env.drain(20000)
    env.check()
    check_delivery(env, frames)
    check_spacing(env.slot_log)

    # slots of one port two cycles apart, which the store gives only when the younger frame
    # is written by the time the older one is read
    tight = 0
    last = {}
    for cycle, kind, port, _ in env.slot_log:
        if kind in FRAME_KINDS:
            tight += last.get(port) == cycle - 2
            last[port] = cycle
    dut._log.info(f"{len(frames)} frames, {tight} slots two cycles behind their port's slot "
                  f"before, {probe.deferred} offers waiting on a read of their port's store")
    assert tight >= len(frames) // 4, tight
    assert probe.deferred >= 50, probe.deferred


@cocotb.test()
async def test_drop_and_punt_in_place(dut):
    """Drop tokens and punts between longer good frames of one port keep their place."""
    rng = random.Random(55)
    env = ParseEnv(dut, seed=55, gnt_prob=0.8)
    cfg = g.standard_config(policy=POLICY_CONTINUE,
                            policies={g.VLAN: POLICY_DROP, g.IPV4: POLICY_CPU})
    await env.setup(cfg)
    frames = []
    expect = {}
    for _ in range(160):
        for p in (0, 1):
            pick = rng.random()
            if pick < 0.25:
                data, kind = vlan_stack_frame(rng), SLOT_DROP
            elif pick < 0.5:
                data, kind = bad_version_frame(rng), SLOT_PUNT
            else:
                data, kind = looped(rng, rng.choice([2, 12, 20, 30])), SLOT_PKT
            f = env.add_frame(p, data)
            frames.append(f)
            expect[f.ident] = kind
    for p in (2, 3):
        for _ in range(100):
            frames.append(env.add_frame(p, looped(rng, rng.choice([1, 4, 8]))))
    await env.drain(20000)
    env.check()
    check_delivery(env, frames)
    check_spacing(env.slot_log)

    kinds = {f.ident: s["kind"] for f, _, s, _ in env.results}
    assert all(kinds[i] == k for i, k in expect.items()), "slot kind differs from the policy"
    codes = {f.ident: r.perr for f, r, _, _ in env.results}
    assert {codes[i] for i, k in expect.items() if k == SLOT_DROP} == {PERR_STACK}
    assert {codes[i] for i, k in expect.items() if k == SLOT_PUNT} == {PERR_MISS}

    # tokens and punts right behind a longer good frame of their port, which finish first
    held = {SLOT_DROP: 0, SLOT_PUNT: 0}
    for p in (0, 1):
        mine = [r for r in env.results if r[0].port == p]
        for (_, before, _, _), (f, r, s, _) in zip(mine, mine[1:]):
            if s["kind"] in held and before.kind == SLOT_PKT and before.steps >= 12:
                held[s["kind"]] += 1
    dut._log.info(f"drop tokens and punts behind a longer good frame {held}")
    assert min(held.values()) >= 20, held


@cocotb.test()
async def test_commit_with_store(dut):
    """A commit while old-epoch frames are parsed and younger ones wait in the store."""
    rng = random.Random(56)
    env = ParseEnv(dut, seed=56, gnt_prob=1.0)
    old_cfg = g.standard_config(policy=POLICY_DROP)
    new_cfg = g.standard_config(policy=POLICY_CPU)
    for e in new_cfg.entries:
        if e is not None and e.state == g.LOOP and e.accept:
            e.marks = [g.HDR_LOOP + 1]
    await env.setup(old_cfg)
    env.program(new_cfg)
    await wait_for(env, lambda: not env.cfg_queue, 1000, "the end of the shadow writes")
    short = await lone_latency(env, rng, 2)

    frames = []
    heads = [env.add_frame(p, looped(rng, BUDGET_STEPS)) for p in (0, 1)]
    frames += heads
    for i in range(60):
        for p in range(NUM_PORTS):
            if p < 2 or i % 2:
                steps = BUDGET_STEPS if i in (45, 51) else 2
                frames.append(env.add_frame(p, looped(rng, steps)))
    await wait_for(env, lambda: heads[0].pop_cycle is not None, 200, "the head's pop")
    await cycles(env, 60)
    old_epoch = env.epoch
    await env.commit()
    await env.drain(20000)
    env.check()
    check_delivery(env, frames)
    check_spacing(env.slot_log)

    load, switch = env.commits[-1]
    old = [r for r in env.results if r[0].cfg is old_cfg and r[0] in frames]
    new = [r for r in env.results if r[0].cfg is new_cfg]
    assert old and new, (len(old), len(new))
    assert all(s["epoch"] == old_epoch for _, _, s, _ in old)
    assert all(s["epoch"] != old_epoch for _, _, s, _ in new)

    # the heads were still parsed at the load, and younger frames had finished behind them
    head_out = {r[0].port: slot_cycle(r) for r in old if r[0] in heads}
    assert sorted(head_out) == [0, 1] and min(head_out.values()) > load, (head_out, load)
    waiting = [r for r in old if r[0].port == 0 and r[0].pop_cycle + short <= load
               and slot_cycle(r) > head_out[0]]
    assert len(waiting) >= 8, f"{len(waiting)} port 0 frames in the store at the load"

    # old results for every old-epoch frame, even those that left after the switch
    late = [r for r in old if slot_cycle(r) > switch]
    differs = sum(1 for f, r, s, _ in late if parse(new_cfg, f.data, f.port, f.pop_cycle).hdr_valid
                  != s["hdr_valid"])
    assert differs >= 8, f"{differs} old-epoch frames after the switch kept their old result"
    assert any(r.perr == PERR_BUDGET and s["kind"] == SLOT_DROP for _, r, s, _ in old)
    assert any(r.perr == PERR_BUDGET and s["kind"] == SLOT_PUNT for _, r, s, _ in new)

    # new-epoch frames went in while the old-epoch heads were still parsed, and old-epoch
    # slots left after them
    first_new = min(f.pop_cycle for f, _, _, _ in new)
    after = sum(1 for r in old if slot_cycle(r) > first_new)
    dut._log.info(f"load {load}, heads out {head_out}, switch {switch}, first new pop "
                  f"{first_new}, {after} old-epoch slots after it, {len(waiting)} frames "
                  f"waited in port 0's store")
    assert first_new < min(head_out.values()), (first_new, head_out)
    assert after >= 8, f"{after} old-epoch slots after the first new-epoch pop"


@cocotb.test()
async def test_reset_with_store(dut):
    """Reset while the store holds frames, and frames offered in the first cycle after it."""
    rng = random.Random(57)
    env = ParseEnv(dut, seed=57, gnt_prob=1.0)
    await env.setup(g.standard_config(policy=POLICY_CONTINUE))
    short = await lone_latency(env, rng, 2)
    head = env.add_frame(0, looped(rng, BUDGET_STEPS))
    for _ in range(40):
        for p in range(NUM_PORTS):
            env.add_frame(p, looped(rng, rng.choice([2, 3])))
    await wait_for(env, lambda: head.pop_cycle is not None, 200, "the head's pop")
    await cycles(env, 70)
    now = env.cycle
    stored = [f for f in env.in_flight[0] if f is not head and f.pop_cycle + short <= now]
    assert head in env.in_flight[0] and len(stored) >= 8, len(stored)

    before = len(env.results)
    first = []

    def first_cycle():
        for p in range(NUM_PORTS):
            first.append(env.add_frame(p, looped(rng, 2)))
        env.send_ctrl(False, 2, 1, 0, 0, 9, 0x55)

    log_start = len(env.slot_log)
    env.after_reset = first_cycle
    env.reset(5)
    await cycles(env, 8)
    env.after_reset = None
    await cycles(env, 400)
    env.check()
    after = env.results[before:]
    assert sorted(f.ident for f, _, _, _ in after) == [f.ident for f in first], \
        "slots after the reset other than the first-cycle frames"
    assert all((r.perr, s["kind"]) == (PERR_MISS, SLOT_DROP) for _, r, s, _ in after)
    assert len(env.ctrl_results) == 1
    log = env.slot_log[log_start:]
    assert sum(1 for _, k, _, _ in log if k in FRAME_KINDS) == NUM_PORTS, log
    dut._log.info(f"{len(stored)} port 0 frames stored at the reset, first-cycle frames "
                  f"popped in cycles {[f.pop_cycle for f in first]}")

    # the store after the reset, with a held head and more than a store of frames behind it
    env.program(g.standard_config(policy=POLICY_CONTINUE))
    await env.commit()
    start = len(env.results)
    frames = [env.add_frame(0, looped(rng, BUDGET_STEPS))]
    for _ in range(DEPTH + 16):
        for p in range(NUM_PORTS):
            frames.append(env.add_frame(p, looped(rng, rng.choice([1, 2, 6]))))
    await env.drain(20000)
    env.check()
    check_delivery(env, frames, env.results[start:])
    check_spacing(env.slot_log[log_start:])


@cocotb.test()
async def test_ctrl_between_stored_frames(dut):
    """Control and scrub slots while every port has frames waiting in its store."""
    rng = random.Random(58)
    env = ParseEnv(dut, seed=58, gnt_prob=0.9)
    await env.setup(g.standard_config(policy=POLICY_CONTINUE))
    frames = []
    sent = 0
    for cycle in range(1500):
        for p in range(NUM_PORTS):
            if len(env.pending_frames[p]) + len(env.desc_fifo[p]) < 4:
                steps = BUDGET_STEPS if rng.random() < 0.04 else rng.choice([1, 2, 4, 8])
                frames.append(env.add_frame(p, looped(rng, steps)))
        if rng.random() < 0.2:
            env.send_ctrl(rng.random() < 0.3, rng.randrange(8), rng.randrange(1, 8),
                          rng.randrange(2), rng.randrange(2), rng.randrange(1 << 16),
                          rng.getrandbits(256))
            sent += 1
        await FallingEdge(dut.clk_i)
    await env.drain(20000)
    env.check()
    check_delivery(env, frames)
    check_spacing(env.slot_log)
    assert len(env.ctrl_results) == sent and sent > 200, (len(env.ctrl_results), sent)

    # control slots placed while frames of the ports were held in flight, between packets
    pops = sorted(c for c, _ in env.pop_log)
    outs = sorted(c for c, k, _, _ in env.slot_log if k in FRAME_KINDS)
    kinds = {c: k for c, k, _, _ in env.slot_log}
    busy = between = 0
    for c, _ in env.ctrl_results:
        held = sum(1 for t in pops if t < c) - sum(1 for t in outs if t < c)
        busy += held >= 16
        between += kinds.get(c - 1) in FRAME_KINDS and kinds.get(c + 1) in FRAME_KINDS
    dut._log.info(f"{sent} control slots, {busy} with 16 frames or more in flight, {between} "
                  f"with packets on both sides, {len(frames)} frames")
    assert busy >= sent // 2 and between >= 20, (busy, between)
