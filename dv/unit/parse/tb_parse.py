import random

import cocotb
from cocotb.triggers import FallingEdge
from scapy.contrib.mpls import MPLS
from scapy.layers.inet import IP, TCP, UDP, IPOption_NOP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.layers.vxlan import VXLAN
from scapy.packet import Raw

import parse_graphs as g
from parse_env import (CFG_POLICY, CSUM_LATENCY, CTRL_LATENCY, EPOCH_LAG, ParseEnv, cfg_beat,
                       reset_config)
from parse_model import (CLS_W, IP_NONE, IP_V4, L4_NONE, L4_TCP, L4_UDP, PERR_BUDGET,
                         PERR_LEN_MATCH, PERR_LEN_MIN, PERR_MISS, PERR_NONE, PERR_STACK,
                         PERR_TRUNC, POLICY_CONTINUE, POLICY_CPU, POLICY_DROP, SLOT_DROP,
                         SLOT_PKT, SLOT_PUNT, Entry, FieldExtract, cnt, ones_sum, parse,
                         region_sum)

MIN_FRAME = 60

# a lone 8-step frame takes the window fetch and first key cycle, eight steps of three cycles,
# the extract pipeline and context write, the offer and store write, the release decision,
# store read and output arbiter, then the region sums
LONE_LATENCY = 4 + 8 * 3 + 3 + 2 + 3 + CSUM_LATENCY

def pad(pkt, length=MIN_FRAME):
    data = bytes(pkt)
    return data + bytes(max(0, length - len(data)))


def payload(rng, n):
    return Raw(bytes(rng.getrandbits(8) for _ in range(n)))


def good_frames(rng):
    """One of every well-formed stack of the standard graph."""
    mac = dict(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
    ip = dict(src=f"10.0.{rng.randrange(256)}.{rng.randrange(256)}", dst="192.168.1.7",
              ttl=rng.randrange(1, 255))
    ip6 = dict(src="2001:db8::1", dst=f"2001:db8::{rng.randrange(1, 65535):x}")
    sport = rng.randrange(1024, 65535)
    n = rng.randrange(0, 200)
    tcp = TCP(sport=sport, dport=80, flags="S")
    udp = UDP(sport=sport, dport=53)
    stacks = [
        Ether(**mac, type=0x9000) / payload(rng, 50),
        Ether(**mac) / IP(**ip) / tcp / payload(rng, n),
        Ether(**mac) / IP(**ip) / udp / payload(rng, n),
        Ether(**mac) / IP(**ip, options=[IPOption_NOP()] * 4 * rng.randrange(1, 11)) / tcp,
        Ether(**mac) / IP(**ip, proto=47) / payload(rng, 30),
        Ether(**mac) / IPv6(**ip6) / tcp / payload(rng, n),
        Ether(**mac) / IPv6(**ip6) / udp / payload(rng, n),
        Ether(**mac) / Dot1Q(vlan=rng.randrange(4096)) / IP(**ip) / tcp,
        Ether(**mac) / Dot1AD(vlan=100) / Dot1Q(vlan=rng.randrange(4096)) / IP(**ip) / udp,
        Ether(**mac) / Dot1Q(vlan=5) / IPv6(**ip6) / udp,
        Ether(**mac) / MPLS(label=rng.randrange(1 << 20), s=1) / IP(**ip) / udp,
        Ether(**mac) / MPLS(label=16, s=0) / MPLS(label=17, s=0) / MPLS(label=18, s=1)
        / IP(**ip) / tcp,
        Ether(**mac) / MPLS(label=16, s=0) / MPLS(label=17, s=0) / MPLS(label=18, s=0)
        / MPLS(label=19, s=1) / IPv6(**ip6) / udp,
        Ether(**mac) / Dot1Q(vlan=7) / MPLS(label=99, s=1) / IP(**ip) / tcp,
        Ether(**mac) / IP(**ip) / UDP(sport=sport, dport=g.VXLAN_PORT)
        / VXLAN(vni=rng.randrange(1 << 24)) / Ether(**mac) / IP(**ip) / tcp,
        Ether(**mac) / IP(**ip) / UDP(sport=sport, dport=g.VXLAN_PORT) / VXLAN(vni=7)
        / Ether(**mac) / IP(**ip) / UDP(sport=99, dport=4000) / payload(rng, n),
        Ether(**mac) / IP(**ip) / UDP(sport=sport, dport=g.VXLAN_PORT) / VXLAN(vni=8)
        / Ether(**mac, type=0x86DD) / payload(rng, 40),
        Ether(**mac) / IP(**ip) / IP(src="172.16.0.1", dst="172.16.9.9") / tcp / payload(rng, n),
        Ether(**mac) / IP(**ip) / IP(src="172.16.0.2", dst="172.16.9.8") / udp,
    ]
    return [pad(s) for s in stacks]


def loop_frame(zeros, tail=64):
    """Ethernet, then `zeros` loop steps, then the accepting byte."""
    eth = bytes(Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02", type=g.ETYPE_LOOP))
    return pad(eth + bytes(zeros) + b"\xff" + bytes(tail))


def error_frames(rng):
    """Frames for each error code, with the code the model must give."""
    mac = dict(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
    ip = dict(src="10.1.1.1", dst="10.2.2.2")
    trunc = bytes(Ether(**mac) / IP(**ip, ihl=15) / payload(rng, 10))[:MIN_FRAME]
    return [
        (trunc, PERR_TRUNC),
        (pad(Ether(**mac) / IP(**ip, ihl=4) / TCP() / payload(rng, 20)), PERR_LEN_MIN),
        (pad(Ether(**mac) / IP(**ip, len=1000) / UDP() / payload(rng, 20)), PERR_LEN_MATCH),
        (pad(Ether(**mac) / IPv6(src="::1", dst="::2", plen=900) / UDP()), PERR_LEN_MATCH),
        (pad(Ether(**mac) / Dot1AD(vlan=1) / Dot1Q(vlan=2) / Dot1Q(vlan=3) / IP(**ip)),
         PERR_STACK),
        (pad(Ether(**mac) / IP(**ip, version=5) / TCP()), PERR_MISS),
        (loop_frame(31), PERR_BUDGET),
        (loop_frame(30), PERR_NONE),
        (pad(Ether(**mac) / IP(**ip) / TCP(dataofs=3)), PERR_LEN_MIN),
    ]


async def finish(env, watchdog):
    await env.drain(watchdog)
    env.check()


def slot_cycle(result):
    f, _, _, latency = result
    return f.pop_cycle + latency


def switch_pops(env, commits):
    """Last old-epoch and first new-epoch pop of each commit, and the frames of both epochs.

    Returns, per commit, the cycles of the two pops and the number of old-epoch frames that
    were still being parsed when the first new-epoch frame was popped.
    """
    figures = []
    for _, switch in commits:
        old = [r for r in env.results if r[0].pop_cycle <= switch + EPOCH_LAG - 1]
        new = [r for r in env.results if r[0].pop_cycle >= switch + EPOCH_LAG]
        if not old or not new:
            continue
        first_new = min(r[0].pop_cycle for r in new)
        overlap = sum(1 for r in old if slot_cycle(r) > first_new)
        figures.append((max(r[0].pop_cycle for r in old), first_new, overlap))
    return figures


@cocotb.test()
async def test_graphs(dut):
    """Every header stack of the standard graph, container by container."""
    rng = random.Random(11)
    env = ParseEnv(dut, seed=11, gnt_prob=0.7)
    await env.setup(g.standard_config())
    count = 0
    for _ in range(12):
        for f in good_frames(rng):
            env.add_frame(rng.randrange(4), f)
            count += 1
    await finish(env, 20000)
    assert len(env.results) == count
    steps = sorted({r.steps for _, r, _, _ in env.results})
    assert all(r.perr == PERR_NONE for _, r, _, _ in env.results)
    dut._log.info(f"{count} frames, step counts {steps}")


@cocotb.test()
async def test_errors_policies(dut):
    """Every error code under every policy, and the budget on its last step."""
    rng = random.Random(12)
    env = ParseEnv(dut, seed=12, gnt_prob=0.8)
    await env.start()
    seen = set()
    for policy in (POLICY_DROP, POLICY_CONTINUE, POLICY_CPU):
        cfg = g.standard_config(policy=policy)
        env.program(cfg)
        await env.commit()
        for _ in range(3):
            for frame, code in error_frames(rng):
                env.add_frame(rng.randrange(4), frame)
            for frame in good_frames(rng)[:4]:
                env.add_frame(rng.randrange(4), frame)
        await env.drain(20000)
        for f, r, s, _ in env.results:
            seen.add((r.perr, r.policy if r.perr else None))
        env.results.clear()
    env.check()
    for code in (PERR_TRUNC, PERR_LEN_MIN, PERR_LEN_MATCH, PERR_STACK, PERR_BUDGET, PERR_MISS):
        for policy in (POLICY_DROP, POLICY_CONTINUE, POLICY_CPU):
            assert (code, policy) in seen, f"code {code} with policy {policy} not exercised"


@cocotb.test()
async def test_budget_edge(dut):
    """A frame that accepts on its 32nd step, and one that needs a 33rd."""
    env = ParseEnv(dut, seed=13)
    await env.setup(g.standard_config(policy=POLICY_CONTINUE))
    f32 = env.add_frame(0, loop_frame(30))
    f33 = env.add_frame(1, loop_frame(31))
    await finish(env, 4000)
    by_ident = {f.ident: r for f, r, _, _ in env.results}
    assert by_ident[f32.ident].steps == 32 and by_ident[f32.ident].perr == PERR_NONE
    assert by_ident[f33.ident].steps == 32 and by_ident[f33.ident].perr == PERR_BUDGET


@cocotb.test()
async def test_contention(dut):
    """Mixed step counts per port, refused fetches and slow credits: no deadlock, order kept."""
    rng = random.Random(14)
    env = ParseEnv(dut, seed=14, gnt_prob=0.5, credit_delay=(20, 400))
    await env.setup(g.standard_config(policy=POLICY_CONTINUE, share=(4, 12, 8, 8)))
    count = 0
    for _ in range(700):
        port = rng.randrange(4)
        if port == 0:
            frame = loop_frame(rng.choice([0, 1, 2, 30, 31, 40]))
        elif port == 1:
            frame = loop_frame(rng.randrange(0, 8))
        else:
            frame = rng.choice(good_frames(rng) + [f for f, _ in error_frames(rng)])
        env.add_frame(port, frame)
        count += 1
    share = (4, 12, 8, 8)
    probe = {"waits": 0, "in_use": [0] * 4}

    async def watch():
        order = dut.u_parse.u_order
        disp = dut.u_parse.u_dispatch
        depth = len(order.finished_q.value) // 4
        seq_w = len(order.head_q.value) // 4
        while True:
            await FallingEdge(dut.clk_i)
            # finished frames in the store behind the head entry of their port
            finished = int(order.finished_q.value)
            heads = int(order.head_q.value)
            for p in range(4):
                flags = (finished >> (depth * p)) & ((1 << depth) - 1)
                head = ((heads >> (seq_w * p)) & ((1 << seq_w) - 1)) % depth
                probe["waits"] += bin(flags & ~(1 << head)).count("1")
            in_use = int(disp.in_use_q.value)
            width = len(disp.in_use_q.value) // 4
            for p in range(4):
                n = (in_use >> (width * p)) & ((1 << width) - 1)
                probe["in_use"][p] = max(probe["in_use"][p], n)

    cocotb.start_soon(watch())
    await finish(env, 60000)
    assert len(env.results) == count
    lat = [x for _, _, _, x in env.results]
    dut._log.info(f"{count} frames, latency min {min(lat)} max {max(lat)}, "
                  f"{probe['waits']} entry-cycles of reorder wait, "
                  f"most contexts per port {probe['in_use']}")
    assert probe["waits"] > 0, "no frame waited in the reorder"
    assert all(n <= s for n, s in zip(probe["in_use"], share)), probe["in_use"]
    assert probe["in_use"][1] > 8, "port 1 never used its larger share"


@cocotb.test()
async def test_throughput(dut):
    """8-step 64-byte frames on four ports, one slot per cycle."""
    env = ParseEnv(dut, seed=15, gnt_prob=1.0, credit_delay=(150, 150))
    await env.setup(g.chain_config(8))
    frames_per_port = 600
    rng = random.Random(15)
    for _ in range(frames_per_port):
        for p in range(4):
            env.add_frame(p, bytes(rng.getrandbits(8) for _ in range(64)))
    stats = {"steps": 0, "cycles": 0}

    async def probe():
        while True:
            await FallingEdge(dut.clk_i)
            if env.slot_cycles and env.outstanding() > 100:
                stats["cycles"] += 1
                for e in range(8):
                    stats["steps"] += int(dut.u_parse.g_engine[e].u_engine.u_step
                                          .pick_valid_q.value)

    cocotb.start_soon(probe())
    await finish(env, 20000)
    total = 4 * frames_per_port
    assert len(env.results) == total
    first, last = env.slot_cycles[0], env.slot_cycles[-1]
    rate = total / (last - first + 1)
    lat = [x for _, _, _, x in env.results]
    dut._log.info(f"throughput {rate:.4f} slots per cycle over {total} frames "
                  f"({last - first + 1} cycles), latency min {min(lat)} "
                  f"mean {sum(lat) / len(lat):.1f} max {max(lat)}")
    steady = env.slot_cycles[200:-200]
    steady_rate = (len(steady) - 1) / (steady[-1] - steady[0])
    dut._log.info(f"steady state {steady_rate:.4f} slots per cycle, "
                  f"{stats['steps'] / stats['cycles']:.3f} steps per cycle")
    assert rate >= 0.99, f"throughput {rate:.4f} slots per cycle"


@cocotb.test()
async def test_latency(dut):
    """Pop-to-slot cycles of a lone 8-step frame and of a lone control slot after acceptance."""
    env = ParseEnv(dut, seed=16)
    await env.setup(g.chain_config(8))
    rng = random.Random(16)
    for i in range(8):
        env.add_frame(i % 4, bytes(rng.getrandbits(8) for _ in range(64)))
        await env.drain(2000)
    env.ctrl_latency = None
    env.send_ctrl(False, 2, 1, 0, 0, 3, 0x5A5A)
    for _ in range(100):
        if env.ctrl_results:
            break
        await FallingEdge(dut.clk_i)
    env.check()
    lat = [x for _, _, _, x in env.results]
    ctrl = [c - a for (c, _), a in zip(env.ctrl_results, env.ctrl_accepts)]
    dut._log.info(f"8-step latency {lat}, control slot latency {ctrl}")
    assert lat == [LONE_LATENCY] * 8, f"latency {lat}, expected {LONE_LATENCY}"
    assert ctrl == [CTRL_LATENCY], f"control slot latency {ctrl}, expected {CTRL_LATENCY}"


@cocotb.test()
async def test_ctrl_slots(dut):
    """Control and scrub slots are inserted between packets in the next cycle but one."""
    rng = random.Random(17)
    env = ParseEnv(dut, seed=17)
    await env.setup(g.chain_config(8))
    for _ in range(400):
        env.add_frame(rng.randrange(4), bytes(rng.getrandbits(8) for _ in range(64)))
    sent = 0
    for _ in range(300):
        await FallingEdge(dut.clk_i)
        if rng.random() < 0.15:
            env.send_ctrl(rng.random() < 0.3, rng.randrange(8), rng.randrange(1, 8),
                          rng.randrange(2), rng.randrange(2), rng.randrange(1 << 16),
                          rng.getrandbits(256))
            sent += 1
    await finish(env, 20000)
    assert len(env.ctrl_results) == sent and sent > 20
    assert len(env.results) == 400


@cocotb.test()
async def test_enable_and_credits(dut):
    """No admission while enable_i is low, and a port without credits waits alone."""
    rng = random.Random(21)
    env = ParseEnv(dut, seed=21, credit_delay=(300, 300))
    await env.setup(g.chain_config(2))
    env.enable = 0
    for _ in range(160):
        env.add_frame(rng.randrange(1, 4), bytes(rng.getrandbits(8) for _ in range(64)))
    for _ in range(120):
        env.add_frame(0, bytes(rng.getrandbits(8) for _ in range(64)))
    for _ in range(200):
        await FallingEdge(dut.clk_i)
    assert not env.results
    env.enable = 1
    for _ in range(330):
        await FallingEdge(dut.clk_i)
    port0 = sum(1 for f, _, _, _ in env.results if f.port == 0)
    others = sum(1 for f, _, _, _ in env.results if f.port != 0)
    assert port0 == 64 and others == 160, (port0, others)
    await finish(env, 20000)


@cocotb.test()
async def test_commit_no_pause(dut):
    """Commits under traffic keep admitting, and every frame gets the policy of its epoch."""
    rng = random.Random(18)
    env = ParseEnv(dut, seed=18, gnt_prob=0.8)
    await env.setup(g.standard_config(policy=POLICY_DROP))
    for policy in (POLICY_CPU, POLICY_CONTINUE, None):
        if policy is not None:
            env.program(g.standard_config(policy=policy))
        while env.cfg_queue:
            await FallingEdge(dut.clk_i)
        for _ in range(100):
            frame = rng.choice(good_frames(rng) + [f for f, _ in error_frames(rng)])
            env.add_frame(rng.randrange(4), frame)
        for _ in range(60):
            await FallingEdge(dut.clk_i)
        if policy is not None:
            await env.commit()
    await finish(env, 40000)
    assert len(env.commits) == 3
    figures = switch_pops(env, env.commits[1:])
    dut._log.info(f"last old-epoch pop, first new-epoch pop and old-epoch frames still parsed "
                  f"then, per commit {figures} (switches {[s for _, s in env.commits[1:]]})")
    # frames waited at every commit, and the first new-epoch frame went in while old-epoch
    # frames were still parsed
    assert len(figures) == 2, figures
    assert all(first - last <= 3 and overlap > 0 for last, first, overlap in figures), figures
    epochs = {f.epoch for f, _, _, _ in env.results}
    assert epochs == {0, 1}, epochs
    policies = {r.policy for _, r, _, _ in env.results if r.perr}
    assert policies == {POLICY_DROP, POLICY_CPU, POLICY_CONTINUE}, policies


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset under traffic, then a descriptor, a beat and a request in the first cycle after it."""
    rng = random.Random(19)
    env = ParseEnv(dut, seed=19, gnt_prob=0.8)
    await env.setup(g.standard_config(policy=POLICY_CONTINUE))
    for _ in range(200):
        env.add_frame(rng.randrange(4), rng.choice(good_frames(rng)))
    for _ in range(150):
        await FallingEdge(dut.clk_i)
    assert env.results and env.outstanding(), "reset did not land in mid-traffic"
    done_before = len(env.results)
    first = []

    def first_cycle():
        cfg = reset_config()
        cfg.policy[0] = POLICY_CPU
        env.written_cfg = cfg
        env.cfg_queue.append(cfg_beat(CFG_POLICY, 0, 0, True, POLICY_CPU))
        first.append(env.add_frame(2, good_frames(rng)[1]))
        env.send_ctrl(False, 3, 1, 0, 0, 77, 0x1234)

    env.after_reset = first_cycle
    env.reset(5)
    for _ in range(8):
        await FallingEdge(dut.clk_i)
    await env.drain(2000)
    f, r, s, _ = env.results[done_before]
    # descriptors are registered on their way in, so the earliest pop is in the third cycle
    assert f is first[0] and f.pop_cycle == 2, "first-cycle descriptor not popped in the third"
    assert (r.perr, s["kind"]) == (PERR_MISS, SLOT_DROP)
    assert len(env.ctrl_results) == 1

    # the beat of the first cycle reached the shadow copy
    await env.commit()
    f = env.add_frame(1, good_frames(rng)[2])
    await env.drain(2000)
    assert env.results[-1][0] is f and env.results[-1][2]["kind"] == SLOT_PUNT

    env.program(g.standard_config(policy=POLICY_CONTINUE))
    await env.commit()
    for _ in range(100):
        env.add_frame(rng.randrange(4), rng.choice(good_frames(rng)))
    await finish(env, 20000)


@cocotb.test()
async def test_window_limit(dut):
    """Frames up to 1,500 bytes: four-word windows, the 256-byte limit and buffer wrap."""
    rng = random.Random(20)
    env = ParseEnv(dut, seed=20, gnt_prob=0.6)
    await env.setup(g.make_config(g.window_entries(), init_state=g.WINDOW, init_off0=0,
                                  init_off1=62, policy=POLICY_CONTINUE))
    for _ in range(300):
        length = rng.choice([60, 64, 65, 128, 129, 200, 255, 256, 257, 300, 1500,
                             rng.randrange(60, 1501)])
        data = bytearray(rng.getrandbits(8) for _ in range(length))
        for pos in range(0, length - 1, 2):
            if rng.random() < 0.3:
                data[pos:pos + 2] = b"\x00\x00"
        for pos in rng.sample(range(0, length - 1), min(3, length - 1)):
            data[pos:pos + 2] = b"\xab\xcd"
        env.add_frame(rng.randrange(4), bytes(data))
    await finish(env, 40000)
    codes = {r.perr for _, r, _, _ in env.results}
    dut._log.info(f"error codes seen {sorted(codes)}")
    assert {PERR_NONE, PERR_TRUNC, PERR_STACK} <= codes


@cocotb.test()
async def test_random_entries(dut):
    """Random parse entries and random frames against the model, in ten configurations."""
    rng = random.Random(22)
    env = ParseEnv(dut, seed=22, gnt_prob=0.7)
    await env.start()
    codes = set()
    for _ in range(10):
        policies = {st: rng.randrange(4) for st in range(8)}
        cfg = g.make_config(g.random_entries(rng), init_state=rng.randrange(6),
                            init_off0=rng.randrange(16), init_off1=rng.randrange(16),
                            policies=policies)
        env.program(cfg)
        await env.commit()
        for _ in range(200):
            length = rng.choice([60, 64, 100, 255, 256, 300, rng.randrange(60, 600)])
            env.add_frame(rng.randrange(4), bytes(rng.getrandbits(8) for _ in range(length)))
        await env.drain(30000)
        codes |= {r.perr for _, r, _, _ in env.results}
    env.check()
    dut._log.info(f"error codes seen {sorted(codes)}, "
                  f"step counts up to {max(r.steps for _, r, _, _ in env.results)}")
    assert len(codes) >= 5, codes


@cocotb.test()
async def test_length_field_truncated(dut):
    """A length field that reaches into a truncated lookahead piece ends the frame as truncated."""
    env = ParseEnv(dut, seed=22)
    entry = Entry(0x50, accept=True, shift_len=True, len_pos=16, len_width=2, shift=0, len_min=0)
    await env.setup(g.make_config([entry], init_state=0x50, init_off0=63, init_off1=0,
                                  policy=POLICY_CONTINUE))
    short = env.add_frame(0, bytes(range(64)))
    long = env.add_frame(1, bytes((7 * i + 3) & 0xFF for i in range(200)))
    await finish(env, 2000)
    by_ident = {f.ident: r for f, r, _, _ in env.results}
    assert by_ident[short.ident].perr == PERR_TRUNC
    assert by_ident[long.ident].perr == PERR_NONE
    # the field is the low two bits of frame byte 64
    assert by_ident[long.ident].payload_off == 3


@cocotb.test()
async def test_lookahead_at_limit(dut):
    """A lookahead piece that ends one byte past the frame reads that byte as zero."""
    env = ParseEnv(dut, seed=26)
    # one entry per bit of the byte past the frame, which must never match, then a catch-all
    entries = [Entry(0x50, la=1 << (16 + k), la_mask=1 << (16 + k), accept=True) for k in range(8)]
    entries.append(Entry(0x50, accept=True))
    await env.setup(g.make_config(entries, init_state=0x50, init_off0=63, init_off1=0,
                                  policy=POLICY_CONTINUE))
    frames = [env.add_frame(i % 4, bytes((5 * i + j) & 0xFF for j in range(64))) for i in range(64)]
    await finish(env, 6000)
    by_ident = {f.ident: r for f, r, _, _ in env.results}
    assert len(by_ident) == len(frames)
    assert all(by_ident[f.ident].perr == PERR_NONE for f in frames)


@cocotb.test()
async def test_length_field_pieces(dut):
    """Truncation of the piece that holds the length field, for fields at piece edges."""
    rng = random.Random(24)
    env = ParseEnv(dut, seed=24, gnt_prob=0.7)
    await env.start()
    codes = set()

    # piece 0 or piece 1 placed past the 256-byte limit
    for len_pos, len_width in [(0, 1), (15, 1), (16, 1), (15, 2), (14, 3), (13, 4), (12, 8)]:
        for off0, off1 in [(255, 0), (0, 255)]:
            entry = Entry(state_mask=0, accept=True, shift_len=True, len_pos=len_pos,
                          len_width=len_width)
            cfg = g.make_config([entry], init_state=0, init_off0=off0, init_off1=off1,
                                policy=POLICY_CONTINUE)
            env.program(cfg)
            await env.commit()
            for _ in range(12):
                length = rng.choice([60, 64, 255, 256, rng.randrange(60, 300)])
                env.add_frame(rng.randrange(4), bytes(rng.getrandbits(8) for _ in range(length)))
            await env.drain(20000)
            codes |= {r.perr for _, r, _, _ in env.results}
    env.check()
    assert {PERR_NONE, PERR_TRUNC} <= codes, codes


def addr_sum(ip):
    """Sum of the source and destination address of an IPv4 header, from scapy's fields."""
    raw = bytes(ip)[12:20]
    return ones_sum((raw[i] << 8) | raw[i + 1] for i in range(0, 8, 2))


def level(slot, k):
    return tuple(slot[f"{name}{k}"] for name in ("ip_kind", "ip_off", "l4_kind", "l4_off"))


@cocotb.test()
async def test_csum_levels(dut):
    """Outer and inner checksum records of VXLAN and IP-in-IP frames, and their sums."""
    rng = random.Random(25)
    env = ParseEnv(dut, seed=25, gnt_prob=0.8)
    await env.setup(g.standard_config(policy=POLICY_CONTINUE))
    mac = dict(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
    cases = []
    for _ in range(20):
        outer = IP(src=f"10.9.{rng.randrange(256)}.{rng.randrange(256)}", dst="10.8.7.6")
        inner = IP(src="192.168.3.4", dst=f"192.168.{rng.randrange(256)}.{rng.randrange(256)}")
        tcp = TCP(sport=rng.randrange(1024, 65535), dport=443, flags="PA", seq=rng.getrandbits(32))
        vxlan = (Ether(**mac) / outer / UDP(sport=rng.randrange(49152, 65535), dport=g.VXLAN_PORT)
                 / VXLAN(vni=rng.randrange(1 << 24)) / Ether(**mac) / inner / tcp
                 / payload(rng, rng.randrange(0, 100)))
        ipip = Ether(**mac) / outer / inner / tcp / payload(rng, rng.randrange(0, 100))
        for kind, pkt in (("vxlan", vxlan), ("ipip", ipip)):
            pkt = Ether(bytes(pkt))
            f = env.add_frame(rng.randrange(4), pad(pkt))
            cases.append((kind, pkt, f))
    await finish(env, 20000)
    slots = {f.ident: s for f, _, s, _ in env.results}
    assert len(slots) == len(cases)
    for kind, pkt, f in cases:
        s = slots[f.ident]
        assert s["perr"] == PERR_NONE, (kind, s["perr"])
        img = s["img"]
        inner_ip = pkt[IP].payload if kind == "ipip" else pkt[VXLAN][IP]
        inner_sum = ones_sum([addr_sum(inner_ip),
                              region_sum(img, g.IMG_INNER_L4, g.IMG_INNER_L4 + 16)])
        if kind == "vxlan":
            assert level(s, 0) == (IP_V4, g.IMG_IP, L4_UDP, g.IMG_L4), level(s, 0)
            assert level(s, 1) == (IP_V4, g.IMG_INNER_IP, L4_TCP, g.IMG_INNER_L4), level(s, 1)
            outer_sum = ones_sum([addr_sum(pkt[IP]), region_sum(img, g.IMG_L4, g.IMG_L4 + 6)])
            assert s["l4_sum0"] == outer_sum, (hex(s["l4_sum0"]), hex(outer_sum))
            assert s["l4_sum1"] == inner_sum, (hex(s["l4_sum1"]), hex(inner_sum))
        else:
            # the inner ip header replaces the outer one, because no l4 header lies between
            assert level(s, 0) == (IP_V4, g.IMG_INNER_IP, L4_TCP, g.IMG_INNER_L4), level(s, 0)
            assert level(s, 1) == (IP_NONE, 0, L4_NONE, 0), level(s, 1)
            assert s["l4_sum0"] == inner_sum, (hex(s["l4_sum0"]), hex(inner_sum))
            assert s["l4_sum1"] == 0
        # image bytes that no extract wrote are zero
        assert img[g.IMG_L4 + 8:g.IMG_VXLAN] == bytes(g.IMG_VXLAN - g.IMG_L4 - 8)
        assert img[g.IMG_INNER_L4 + 20:] == bytes(256 - g.IMG_INNER_L4 - 20)


def plain_sum(data):
    """One's-complement sum of big-endian words, apart from the model."""
    if len(data) % 2:
        data = data + b"\x00"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
        total = (total & 0xFFFF) + (total >> 16)
    return total


@cocotb.test()
async def test_csum_sent_bytes(dut):
    """The region sums count only image bytes that the deparser would send, by the header ids
    of the slot's epoch bank: TCP ports also extracted into W60, whose bytes have a header id
    that no entry marks, are left out, and counted once a commit gives them the Ethernet id."""
    rng = random.Random(27)
    env = ParseEnv(dut, seed=27, gnt_prob=0.8)
    entries = g.standard_entries()
    for e in entries:
        if e.state == g.TCP:
            e.fx = e.fx + [FieldExtract(0, 4, cnt(CLS_W, 60))]
    cfg = g.make_config(entries, policy=POLICY_CONTINUE)
    unsent = 50
    ids = [unsent] * 256
    for k in range(g.IMG_L4, g.IMG_L4 + 20):
        ids[k] = g.HDR_TCP
    # the same ids with every byte past the tcp header under the ethernet header
    counted = ids[:g.IMG_L4 + 20] + [g.HDR_ETH] * (256 - g.IMG_L4 - 20)
    await env.start()
    env.program(cfg)
    env.program_hdr_ids(ids)
    await env.commit()
    mac = dict(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
    cases = []
    for phase in ("left_out", "counted"):
        if phase == "counted":
            await finish(env, 20000)
            env.program_hdr_ids(counted)
            await env.commit()
        for n in range(24):
            tcp = TCP(sport=rng.randrange(1024, 65535), dport=rng.randrange(1, 65535),
                      seq=rng.getrandbits(32), flags="PA")
            if n % 2:
                ip = IPv6(src="2001:db8::7", dst=f"2001:db8::{rng.randrange(1, 65535):x}")
            else:
                ip = IP(src=f"10.1.{rng.randrange(256)}.{rng.randrange(256)}", dst="10.2.3.4")
            pkt = Ether(bytes(Ether(**mac) / ip / tcp / payload(rng, rng.randrange(0, 80))))
            f = env.add_frame(rng.randrange(4), pad(pkt))
            cases.append((phase, pkt, f))
    await finish(env, 20000)
    slots = {f.ident: s for f, _, s, _ in env.results}
    assert len(slots) == len(cases)
    for phase, pkt, f in cases:
        s = slots[f.ident]
        raw = bytes(pkt[TCP])[:20]
        header = raw[:16] + b"\x00\x00" + raw[18:20]
        addrs = bytes(pkt)[26:34] if IP in pkt else bytes(pkt)[22:54]
        parts = [addrs, header] + ([raw[0:4]] if phase == "counted" else [])
        want = plain_sum(b"".join(parts))
        assert s["w"][60] == int.from_bytes(raw[0:4], "big"), hex(s["w"][60])
        assert s["l4_sum0"] == want, (phase, hex(s["l4_sum0"]), hex(want))


@cocotb.test()
async def test_budget_last_step(dut):
    """Budget end on the 32nd step, accept on the 32nd step, and a frame that needs 33."""
    rng = random.Random(26)
    env = ParseEnv(dut, seed=26)
    await env.start()
    stop = g.chain_entries(32)
    stop[-1].accept = False
    stop[-1].next_state = 0xEE
    cases = [("stop", stop, PERR_BUDGET), ("accept", g.chain_entries(32), PERR_NONE),
             ("long", g.chain_entries(33), PERR_BUDGET)]
    for name, entries, code in cases:
        env.program(g.make_config(entries, init_state=g.CHAIN, init_off0=0,
                                  policy=POLICY_CONTINUE))
        await env.commit()
        frames = [env.add_frame(p, bytes(rng.getrandbits(8) for _ in range(200)))
                  for p in range(4)]
        await env.drain(4000)
        by_ident = {f.ident: (r, s) for f, r, s, _ in env.results}
        for f in frames:
            r, s = by_ident[f.ident]
            assert r.steps == 32 and r.perr == code, (name, r.steps, r.perr)
            assert s["perr"] == code and s["payload_off"] == 128, (name, s["perr"])
            # the 32nd step is applied in every case, a 33rd never
            assert s["hdr_valid"] == (1 << 32) - 1, (name, hex(s["hdr_valid"]))
    env.check()


@cocotb.test()
async def test_engine_capacity(dut):
    """8-step frames on all four ports: every engine completes one step per cycle."""
    env = ParseEnv(dut, seed=27, gnt_prob=1.0, credit_delay=(150, 150))
    await env.setup(g.chain_config(8))
    rng = random.Random(27)
    frames_per_port = 400
    for _ in range(frames_per_port):
        for p in range(4):
            env.add_frame(p, bytes(rng.getrandbits(8) for _ in range(64)))
    stats = {"cycles": 0, "steps": [0] * 8}

    async def probe():
        while True:
            await FallingEdge(dut.clk_i)
            if len(env.slot_cycles) > 100 and env.outstanding() > 200:
                stats["cycles"] += 1
                for e in range(8):
                    stats["steps"][e] += int(dut.u_parse.g_engine[e].u_engine.u_step
                                             .pick_valid_q.value)

    cocotb.start_soon(probe())
    await finish(env, 20000)
    assert len(env.results) == 4 * frames_per_port
    rates = [n / stats["cycles"] for n in stats["steps"]]
    steady = env.slot_cycles[100:-200]
    slot_rate = (len(steady) - 1) / (steady[-1] - steady[0])
    dut._log.info(f"over {stats['cycles']} cycles, steps per cycle by engine "
                  f"{[round(r, 3) for r in rates]}, total {sum(rates):.3f}, "
                  f"{slot_rate:.4f} slots per cycle")
    assert stats["cycles"] > 500
    assert all(r >= 0.97 for r in rates), rates
    assert sum(rates) >= 7.9
    assert slot_rate >= 0.99


def faulty_chain(kind, step):
    """A 32-step chain whose given step (1 or 32) ends in the given error."""
    es = g.chain_entries(32)
    k = step - 1
    if kind == PERR_TRUNC:
        es[k].run_off, es[k].run_len = 200, 64
    elif kind == PERR_LEN_MIN:
        es[k].shift_len, es[k].len_pos, es[k].len_width, es[k].len_min = True, 0, 1, 2
    elif kind == PERR_LEN_MATCH:
        es[k].lc, es[k].lc_off, es[k].lc_add = True, 0, 250
    elif kind == PERR_STACK:
        es[k].stack, es[k].stack_id, es[k].stack_max = True, 3, 0
    elif kind == PERR_MISS:
        es[k].valid = False
    return es


@cocotb.test()
async def test_error_first_and_last_step(dut):
    """Every error code on the first and on the 32nd step, under drop and continue."""
    rng = random.Random(28)
    env = ParseEnv(dut, seed=28, gnt_prob=0.8)
    await env.start()
    kinds = (PERR_TRUNC, PERR_LEN_MIN, PERR_LEN_MATCH, PERR_STACK, PERR_MISS)
    seen = []
    for policy in (POLICY_CONTINUE, POLICY_DROP):
        for kind in kinds:
            for step in (1, 32):
                env.program(g.make_config(faulty_chain(kind, step), init_state=g.CHAIN,
                                          init_off0=0, policy=policy))
                await env.commit()
                frames = [env.add_frame(p, bytes(rng.getrandbits(8) for _ in range(200)))
                          for p in range(4)]
                await env.drain(4000)
                by_ident = {f.ident: (r, s) for f, r, s, _ in env.results}
                for f in frames:
                    r, s = by_ident[f.ident]
                    assert s["perr"] == kind, (kind, step, s["perr"])
                    assert r.steps == step - 1, (kind, step, r.steps)
                    assert s["payload_off"] == 4 * (step - 1), (kind, step, s["payload_off"])
                    assert s["hdr_valid"] == (1 << (step - 1)) - 1, (kind, step)
                    seen.append((policy, kind, step, s["kind"]))
    env.check()
    assert len(seen) == 2 * len(kinds) * 2 * 4
    assert {k for _, _, _, k in seen} == {SLOT_DROP, SLOT_PKT}


@cocotb.test()
async def test_latency_beside_budget_frames(dut):
    """8-step frames of three ports at line rate while the fourth sends budget frames."""
    env = ParseEnv(dut, seed=29, gnt_prob=1.0, credit_delay=(150, 150))
    await env.setup(g.standard_config(policy=POLICY_CONTINUE))
    rng = random.Random(29)
    short = []
    budget = []
    for cycle in range(4000):
        await FallingEdge(dut.clk_i)
        if cycle % 4 == 0:
            for p in (1, 2, 3):
                short.append(env.add_frame(p, loop_frame(6, tail=rng.randrange(0, 40))))
        if cycle % 40 == 0:
            budget.append(env.add_frame(0, loop_frame(40)))
    await finish(env, 20000)
    lat = {f.ident: (r, x) for f, r, _, x in env.results}
    assert all(lat[f.ident][0].steps == 8 for f in short)
    assert all(lat[f.ident][0].perr == PERR_BUDGET for f in budget)
    short_lat = [lat[f.ident][1] for f in short]
    dut._log.info(f"{len(short)} 8-step frames beside {len(budget)} budget frames, latency "
                  f"min {min(short_lat)} mean {sum(short_lat) / len(short_lat):.1f} "
                  f"max {max(short_lat)}")
    assert max(short_lat) <= 44, f"latency {max(short_lat)} cycles"


async def budget_traffic(env, seed, commits):
    """8-step frames on three ports and a budget frame on port 0 every 40 cycles.

    With `commits` a commit that changes a policy starts every 400 cycles. The traffic and
    the fetch grants are drawn from `seed`, so two runs from an idle parser see the same
    inputs. Returns the cycle before the first frame and the frames in order.
    """
    env.rng = random.Random(seed)
    rng = random.Random(seed)
    policies = [POLICY_CPU, POLICY_DROP, POLICY_CONTINUE]
    frames = []
    tasks = []
    start = env.cycle
    for cycle in range(1500):
        await FallingEdge(env.dut.clk_i)
        if cycle % 4 == 0:
            for p in (1, 2, 3):
                frames.append(env.add_frame(p, loop_frame(6, tail=rng.randrange(0, 40))))
        if cycle % 40 == 0:
            frames.append(env.add_frame(0, loop_frame(40)))
        if commits and cycle % 400 == 150 and env.commit_state is None and not env.cfg_queue:
            # the budget frames end in the loop state, whose policy each commit changes
            env.program(g.standard_config(policy=POLICY_CONTINUE,
                                          policies={g.LOOP: policies[len(env.commits) % 3]}))
            tasks.append(cocotb.start_soon(env.commit()))
    await env.drain(40000)
    for task in tasks:
        await task
    return start, frames


@cocotb.test()
async def test_commit_beside_budget_frames(dut):
    """Commits while 8-step and budget frames are in flight change no frame's timing.

    The same traffic runs twice from an idle parser, with three commits and without, and
    every frame must be popped and leave the parser in the same cycle in both runs.
    """
    env = ParseEnv(dut, seed=30, gnt_prob=0.8, credit_delay=(150, 150))
    await env.setup(g.standard_config(policy=POLICY_CONTINUE))
    before = len(env.commits)
    start, frames = await budget_traffic(env, 30, True)
    env.check()
    commits = env.commits[before:]
    assert len(commits) >= 3, commits
    figures = switch_pops(env, commits)
    lat = {f.ident: x for f, _, _, x in env.results}
    timing = [(f.pop_cycle - start, lat[f.ident]) for f in frames]
    dut._log.info(f"commits {commits}, last old and first new pop with old frames parsed then "
                  f"{figures}, pop-to-slot latency of 8-step frames at most "
                  f"{max(lat[f.ident] for f in frames if f.port != 0)}")

    # budget frames of the old epoch were parsed beside new-epoch frames at every commit,
    # under their own policy
    assert len(figures) == len(commits), figures
    assert all(overlap > 0 for _, _, overlap in figures), figures
    old_budget_after = [sum(1 for f, r, _, x in env.results if r.perr == PERR_BUDGET
                            and f.pop_cycle < switch and f.pop_cycle + x > switch)
                        for _, switch in commits]
    assert all(n > 0 for n in old_budget_after), old_budget_after

    # the same traffic without commits, after a reset into the same idle state
    env.reset(5)
    for _ in range(8):
        await FallingEdge(dut.clk_i)
    env.buf_head = [0] * 4
    env.program(g.standard_config(policy=POLICY_CONTINUE))
    await env.commit()
    start, frames = await budget_traffic(env, 30, False)
    env.check()
    lat = {f.ident: x for f, _, _, x in env.results}
    quiet = [(f.pop_cycle - start, lat[f.ident]) for f in frames]
    moved = [i for i, (a, b) in enumerate(zip(timing, quiet)) if a != b]
    dut._log.info(f"{len(frames)} frames, {len(moved)} with another pop or slot cycle than "
                  "without the commits")
    assert len(quiet) == len(timing) and not moved, \
        f"frame {moved[0]}: {timing[moved[0]]} with commits, {quiet[moved[0]]} without"


@cocotb.test()
async def test_budget_port_beside_line_rate(dut):
    """Budget frames back to back on one port beside 8-step frames of three ports at line rate."""
    env = ParseEnv(dut, seed=31, gnt_prob=1.0, credit_delay=(150, 150))
    await env.setup(g.standard_config(policy=POLICY_CONTINUE))
    rng = random.Random(31)
    short = []
    budget = []
    peak = [0]
    window = 4000

    async def probe():
        while True:
            await FallingEdge(dut.clk_i)
            peak[0] = max(peak[0], len(env.in_flight[0]))

    cocotb.start_soon(probe())
    start = env.cycle
    for cycle in range(window):
        await FallingEdge(dut.clk_i)
        if cycle % 4 == 0:
            for p in (1, 2, 3):
                short.append(env.add_frame(p, loop_frame(6, tail=rng.randrange(0, 40))))
            if len(env.pending_frames[0]) + len(env.desc_fifo[0]) < 8:
                budget.append(env.add_frame(0, loop_frame(40)))
    end = env.cycle
    steps = sum(r.steps for f, r, _, _ in env.results if f.pop_cycle >= start)
    await finish(env, 40000)
    lat = {f.ident: (r, x) for f, r, _, x in env.results}
    assert all(lat[f.ident][0].steps == 8 for f in short)
    assert all(lat[f.ident][0].perr == PERR_BUDGET for f in budget)
    short_lat = [lat[f.ident][1] for f in short]
    rate = steps / (end - start)
    dut._log.info(f"{len(short)} 8-step frames beside {len(budget)} budget frames, latency "
                  f"min {min(short_lat)} mean {sum(short_lat) / len(short_lat):.1f} "
                  f"max {max(short_lat)}, port 0 frames in flight at most {peak[0]}, "
                  f"{rate:.2f} steps per cycle of the frames out in the window")

    # 8-step frames keep the latency budget, and the budget port takes the steps that the
    # other ports leave, so the parser stays near its eight steps per cycle
    assert max(short_lat) <= 44, f"latency {max(short_lat)} cycles"
    assert rate >= 7.6, f"{rate:.2f} steps per cycle"


def error_loop_frame(zeros):
    """Ethernet, then `zeros` loop steps, then a byte that no loop entry matches."""
    eth = bytes(Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02", type=g.ETYPE_LOOP))
    return pad(eth + bytes(zeros) + b"\x5a" + bytes(40))


def banked_configs():
    """Three configurations that parse the loop frames differently.

    The second changes the accepting loop entry, the policy of the loop state and the
    initial state and offset, so that a frame starts in the loop state at byte 14 and misses
    on its second step, and lowers the share of port 0 to two contexts. The third goes back
    to the Ethernet start with another mark and policy.
    """
    first = g.standard_config(policy=POLICY_DROP)
    second = g.standard_config(policy=POLICY_DROP, policies={g.LOOP: POLICY_CPU},
                               init_state=g.LOOP, init_off0=14, init_off1=3,
                               share=(2, 16, 16, 16))
    third = g.standard_config(policy=POLICY_DROP, policies={g.LOOP: POLICY_CONTINUE})
    for cfg, mark in ((second, g.HDR_LOOP + 1), (third, g.HDR_LOOP + 2)):
        for e in cfg.entries:
            if e is not None and e.state == g.LOOP and e.accept:
                e.marks = [mark]
    return first, second, third


@cocotb.test()
async def test_commit_banks(dut):
    """Two commits in a row at one admission per cycle, each frame parsed with its epoch's bank.

    Each commit changes a parse entry, a policy and the initial state while frames of the old
    epoch are being parsed. Admission goes on in every cycle, the frames popped up to the
    cycle after the switch carry the old epoch and its configuration, and later ones the new.
    """
    env = ParseEnv(dut, seed=32, gnt_prob=1.0, credit_delay=(20, 40))
    first, second, third = banked_configs()
    await env.setup(first)
    rng = random.Random(32)
    running = [True]

    async def feed():
        while running[0]:
            await FallingEdge(dut.clk_i)
            for p in range(4):
                while len(env.pending_frames[p]) + len(env.desc_fifo[p]) < 6:
                    zeros = rng.randrange(4)
                    frame = loop_frame(zeros, tail=rng.randrange(0, 30)) if rng.random() < 0.7 \
                        else error_loop_frame(zeros)
                    env.add_frame(p, frame)

    cocotb.start_soon(feed())
    for _ in range(200):
        await FallingEdge(dut.clk_i)
    before = len(env.commits)
    env.program(second)
    await env.commit()
    env.program(third)
    await env.commit()
    for _ in range(200):
        await FallingEdge(dut.clk_i)
    running[0] = False
    await finish(env, 20000)

    commits = env.commits[before:]
    assert len(commits) == 2, commits
    start, end = commits[0][0] - 100, commits[-1][1] + 100
    pops = {c for c, _ in env.pop_log}
    idle = [c for c in range(start, end + 1) if c not in pops]
    by_cfg = {id(cfg): [r for r in env.results if r[0].cfg is cfg]
              for cfg in (first, second, third)}
    figures = switch_pops(env, commits)
    ports = [sum(1 for r in by_cfg[id(second)] if r[0].port == p) for p in range(4)]
    dut._log.info(f"parse_load and switch {commits}, {end - start + 1} cycles with "
                  f"{len(idle)} without a pop, last old and first new pop with old frames "
                  f"parsed then {figures}, frames per configuration "
                  f"{[len(v) for v in by_cfg.values()]}, per port in the second {ports}")

    # admission in every cycle across both commits, and the epoch of each frame taken from
    # epoch_i two cycles before its pop
    assert not idle, f"no pop in cycles {idle[:10]}"
    for (load, switch), (last_old, first_new, overlap) in zip(commits, figures):
        assert last_old == switch + EPOCH_LAG - 1 and first_new == switch + EPOCH_LAG, \
            (switch, last_old, first_new)
        assert overlap >= 8, f"{overlap} old-epoch frames parsed beside the first new one"

    # frames that were parsed across each load kept the old bank, where the new one would have
    # given another result
    for (load, switch), old_cfg, new_cfg in zip(commits, (first, second), (second, third)):
        across = [r for r in by_cfg[id(old_cfg)] if r[0].pop_cycle < load < slot_cycle(r)]
        differs = sum(1 for f, r, _, _ in across
                      if parse(new_cfg, f.data, f.port, f.pop_cycle) != r)
        assert differs >= 8, f"{differs} of {len(across)} frames across the load at {load}"
    kinds = [{s["kind"] for _, r, s, _ in by_cfg[id(cfg)] if r.perr}
             for cfg in (first, second, third)]
    assert kinds == [{SLOT_DROP}, {SLOT_PUNT}, {SLOT_PKT}], kinds

    # the second epoch admitted port 0 under its share of two contexts
    assert 2 * ports[0] < min(ports[1:]), f"frames per port in the second epoch {ports}"
    env.check()
