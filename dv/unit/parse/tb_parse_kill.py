import random

import cocotb
from cocotb.triggers import FallingEdge

import parse_graphs as g
from parse_env import ParseEnv
from parse_model import (PERR_LEN_MATCH, PERR_LEN_MIN, PERR_MISS, PERR_STACK, PERR_TRUNC,
                         POLICY_CONTINUE, POLICY_CPU, POLICY_DROP)
from tb_parse import error_frames, good_frames, loop_frame

ENGINES = 8

# errors found by the checks after the use cycle, each of which kills its frame
CHECKED = (PERR_TRUNC, PERR_LEN_MIN, PERR_LEN_MATCH, PERR_STACK)


def top_bit(value, width, index):
    """Top bit of element `index` of a packed array of `width`-bit elements."""
    return (value >> (index * width + width - 1)) & 1


class StepCounter:
    """Per-engine step slots: key cycles, use cycles, completed steps and kills."""

    def __init__(self, dut):
        self.steps = [dut.u_parse.g_engine[e].u_engine.u_step for e in range(ENGINES)]
        self.kills = [dut.u_parse.g_engine[e].u_engine.u_extract.kill_q for e in range(ENGINES)]
        self.contexts = len(self.steps[0].term_q.value)
        self.ctx_w = (self.contexts - 1).bit_length()
        self.counts = {name: [0] * ENGINES for name in ("used", "done", "killed")}
        self.window = {name: [0] * ENGINES for name in ("cycles", "picks")}
        self.ready3 = [False] * ENGINES
        self.active = False

    def live_ready(self, e):
        """Contexts that can take another step: fetched, not ended, not ending in this cycle."""
        step = self.steps[e]
        view = step.view_i.value
        width = len(view) // self.contexts
        out = ~int(step.term_q.value)
        if int(step.kill_i.value):
            out &= ~(1 << int(step.kill_ctx_i.value))
        use = step.step_d.value
        use_bits = int(use)
        if top_bit(use_bits, len(use), 0) and (use_bits >> (len(use) - 2 - self.ctx_w)) & 1:
            out &= ~(1 << int(step.uc.value))
        return sum(top_bit(int(view), width, c) and (out >> c) & 1 for c in range(self.contexts))

    def sample(self):
        for e in range(ENGINES):
            step = self.steps[e]
            read = step.read_i.value
            done = step.step_q.value
            self.counts["used"][e] += (int(read) >> (len(read) - 1)) & 1
            self.counts["done"][e] += (int(done) >> (len(done) - 1)) & 1
            self.counts["killed"][e] += int(self.kills[e].value)

            # a pick in this cycle was chosen among the contexts of the cycle before
            if self.active and self.ready3[e]:
                self.window["cycles"][e] += 1
                self.window["picks"][e] += int(step.pick_valid_q.value)
            self.ready3[e] = self.live_ready(e) >= 3


@cocotb.test()
async def test_kill_keeps_step_slots(dut):
    """Frames killed by the checks beside full-length frames, under every policy."""
    rng = random.Random(41)
    env = ParseEnv(dut, seed=41, gnt_prob=1.0, credit_delay=(150, 150))
    await env.start()
    counter = StepCounter(dut)

    async def probe():
        while True:
            await FallingEdge(dut.clk_i)
            counter.sample()

    cocotb.start_soon(probe())
    bad = [f for f, code in error_frames(rng) if code in CHECKED]
    expected = {}
    for policy in (POLICY_DROP, POLICY_CONTINUE, POLICY_CPU):
        env.program(g.standard_config(policy=policy))
        await env.commit()
        first = len(env.results)
        for _ in range(150):
            for port in range(4):
                pick = rng.random()
                if pick < 0.45:
                    frame = loop_frame(rng.randrange(10, 29), tail=rng.randrange(0, 24))
                elif pick < 0.85:
                    frame = rng.choice(bad)
                else:
                    frame = rng.choice(good_frames(rng))
                env.add_frame(port, frame)
        counter.active = True
        await env.drain(40000)
        counter.active = False
        phase = env.results[first:]
        codes = [r.perr for _, r, _, _ in phase]
        expected[policy] = sum(1 for c in codes if c in CHECKED)
        assert len(phase) == 600
        assert expected[policy] >= 200, f"{expected[policy]} frames with a checked error"
        assert sum(1 for c in codes if c not in CHECKED) >= 250
    env.check()

    # every step that reached its use cycle either completed or was the discarded next step
    # of a killed frame, and every frame completed the steps of the model
    used, done, killed = (counter.counts[n] for n in ("used", "done", "killed"))
    want = sum(r.steps + (r.perr in CHECKED or r.perr == PERR_MISS) for _, r, _, _ in env.results)
    cycles, picks = counter.window["cycles"], counter.window["picks"]
    rates = [p / c if c else 0.0 for p, c in zip(picks, cycles)]
    dut._log.info(f"{len(env.results)} frames, {sum(expected.values())} killed by the checks, "
                  f"{sum(done)} steps completed (model {want}), {sum(used) - sum(done)} discarded, "
                  f"kills by engine {killed}, discarded by engine "
                  f"{[u - d for u, d in zip(used, done)]}")
    dut._log.info(f"steps per cycle with three contexts ready, by engine "
                  f"{[f'{r:.3f}' for r in rates]} over {cycles} cycles")
    assert sum(killed) == sum(expected.values()), (sum(killed), expected)
    assert sum(done) == want, (sum(done), want)
    for e in range(ENGINES):
        assert used[e] - done[e] <= killed[e], \
            f"engine {e}: {used[e] - done[e]} steps discarded for {killed[e]} killed frames"
        assert cycles[e] > 500, f"engine {e}: {cycles[e]} cycles with three contexts ready"
        assert picks[e] == cycles[e], f"engine {e}: {rates[e]:.3f} steps per cycle"
