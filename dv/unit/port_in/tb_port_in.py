import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer, with_timeout

BEAT_BYTES = 32
WORD_BYTES = 64
BUF_WORDS = 512
MIN_FRAME = 60
MTU = 9216
FULL_KEEP = (1 << BEAT_BYTES) - 1

RUNT, OVERSIZE, FCS, KEEP, KEEP_LAST, NO_SOP, NO_EOP, BUF_FULL = range(8)
REASON_NAMES = ["runt", "oversize", "fcs", "keep", "keep_last", "no_sop", "no_eop", "buf_full"]
PERIOD_NS = 2
WINDOW_WORDS = 4
MAX_FRAMES = 8


class Beat:
    def __init__(self, data, keep, last, sop, err=False):
        self.data = data
        self.keep = keep
        self.last = last
        self.sop = sop
        self.err = err


def frame_beats(payload, rng, err=False, bad_keep_mid=False, bad_keep_last=None, sop=True,
                last=True):
    beats = []
    count = max(1, -(-len(payload) // BEAT_BYTES))
    for i in range(count):
        chunk = payload[i * BEAT_BYTES:(i + 1) * BEAT_BYTES]
        garbage = bytes(rng.getrandbits(8) for _ in range(BEAT_BYTES - len(chunk)))
        data = int.from_bytes(chunk + garbage, "little")
        is_last = last and i == count - 1
        keep = (1 << len(chunk)) - 1 if is_last else FULL_KEEP
        beats.append(Beat(data, keep, is_last, sop and i == 0, err and is_last))
    if bad_keep_mid and count > 1:
        victim = rng.randrange(count - 1)
        beats[victim].keep &= ~(1 << rng.randrange(BEAT_BYTES))
    if bad_keep_last is not None and last:
        beats[-1].keep = bad_keep_last
    return beats


def contiguous(keep):
    return keep != 0 and (keep & (keep + 1)) == 0


class Model:
    """Frame checks from the port rules, with the buffer never freed by default."""

    def __init__(self, free_space=True):
        self.free_space = free_space
        self.used = 0
        self.good = []
        self.events = []

    def run(self, beats):
        open_frame = None
        lost = False
        for beat in beats:
            if beat.sop:
                if open_frame is not None:
                    self.events.append(NO_EOP)
                open_frame = [beat]
                lost = False
            elif open_frame is not None:
                open_frame.append(beat)
            else:
                if not lost:
                    self.events.append(NO_SOP)
                lost = not beat.last
                continue
            if beat.last:
                self.finish(open_frame)
                open_frame = None

    def finish(self, beats):
        last = beats[-1]
        length = BEAT_BYTES * (len(beats) - 1) + bin(last.keep).count("1")
        words = -(-length // WORD_BYTES)
        if any(b.keep != FULL_KEEP for b in beats[:-1]):
            reason = KEEP
        elif not contiguous(last.keep):
            reason = KEEP_LAST
        elif last.err:
            reason = FCS
        elif length > MTU:
            reason = OVERSIZE
        elif length < MIN_FRAME:
            reason = RUNT
        elif not self.free_space and self.used + words > BUF_WORDS:
            reason = BUF_FULL
        else:
            reason = None
        if reason is None:
            data = b"".join(b.data.to_bytes(BEAT_BYTES, "little") for b in beats)[:length]
            self.good.append(data)
            self.used += words
        else:
            self.events.append(reason)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.events = []
        self.frames = []
        self.free_enable = True
        self.reading = True
        self.read_errors = []
        self.free_queue = []
        self.unfreed = []
        # split: the readers share the words of a frame, shared: both read every word in orders
        # that keep them in one bank, window: the parser window and then the whole frame
        self.mode = "split"
        self.read_prob = 0.7
        self.taken = {"fetch": 0, "pay": 0}
        self.same_bank = 0
        self.refused = {"fetch": 0, "pay": 0}
        self.pay_prev = None
        self.pay_run = 0
        self.pay_run_expected = False
        self.pay_runs = {}
        self.fetch_prev = None
        self.fetch_run = 0
        self.fetch_run_max = 0
        self.window_start = None
        self.window_cycles = {}
        self.writes = []

    async def start(self):
        dut = self.dut
        for sig in (dut.enable_i, dut.rx_tdata_i, dut.rx_tkeep_i, dut.rx_tlast_i, dut.rx_tuser_i,
                    dut.rx_tvalid_i, dut.desc_pop_i, dut.fetch_req_i, dut.fetch_addr_i,
                    dut.pay_req_i, dut.pay_addr_i, dut.free_valid_i, dut.free_blocks_i):
            sig.value = 0
        dut.rst_ni.value = 0
        await Timer(1, "ns")
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        await ReadOnly()
        assert int(dut.rx_tready_o.value) == 0, "tready high in reset"
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)
        await ReadOnly()
        assert int(dut.rx_tready_o.value) == 0, "tready high while disabled"
        await RisingEdge(dut.clk_i)
        dut.enable_i.value = 1
        self.tasks = [cocotb.start_soon(self.monitor()), cocotb.start_soon(self.reader())]

    async def reset(self, cycles=3):
        """Resets in the middle of traffic and starts the readers afresh."""
        dut = self.dut
        for task in self.tasks:
            task.cancel()
        for sig in (dut.rx_tvalid_i, dut.desc_pop_i, dut.fetch_req_i, dut.pay_req_i,
                    dut.free_valid_i):
            sig.value = 0
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            assert int(dut.rx_tready_o.value) == 0, "tready high in reset"
            assert int(dut.desc_valid_o.value) == 0, "descriptor valid in reset"
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.events.clear()
        self.frames.clear()
        self.free_queue.clear()
        self.unfreed.clear()
        self.read_errors.clear()
        self.writes.clear()
        self.fetch_prev = None
        self.fetch_run = 0
        self.window_start = None
        self.tasks = [cocotb.start_soon(self.monitor()), cocotb.start_soon(self.reader())]

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            evt = int(dut.drop_evt_o.value)
            if evt & 0x8:
                self.events.append(evt & 0x7)

    async def drive(self, beats, gap=0.0, wait_ready=False):
        dut = self.dut
        for beat in beats:
            while self.rng.random() < gap:
                await RisingEdge(dut.clk_i)
                dut.rx_tvalid_i.value = 0
            await RisingEdge(dut.clk_i)
            dut.rx_tdata_i.value = beat.data
            dut.rx_tkeep_i.value = beat.keep
            dut.rx_tlast_i.value = int(beat.last)
            dut.rx_tuser_i.value = (int(beat.err) << 1) | int(beat.sop)
            dut.rx_tvalid_i.value = 1
            await ReadOnly()
            while wait_ready and not int(dut.rx_tready_o.value):
                await RisingEdge(dut.clk_i)
                await ReadOnly()
            assert int(dut.rx_tready_o.value) == 1, "tready low while enabled"
        await RisingEdge(dut.clk_i)
        dut.rx_tvalid_i.value = 0

    def read_order(self, port, words):
        if self.mode == "split":
            return [w for w in range(words) if (w % 2 == 0) == (port == "fetch")]
        if port == "pay":
            return [(w + 2) % words for w in range(words)] if self.mode == "shared" \
                else list(range(words))
        return list(range(words if self.mode == "shared" else min(words, WINDOW_WORDS)))

    async def reader(self):
        """Pops descriptors, reads the words of each frame through the two ports, frees in order.

        Each port works through the popped frames on its own. A request is taken in a cycle that
        allows its bank, and its data returns two cycles later.
        """
        dut = self.dut
        rng = self.rng
        frames = []
        inflight = {"fetch": [], "pay": []}
        pop_next = False
        cycle = 0
        while True:
            await RisingEdge(dut.clk_i)
            cycle += 1
            dut.desc_pop_i.value = int(pop_next)
            dut.free_valid_i.value = int(bool(self.free_queue))
            if self.free_queue:
                dut.free_blocks_i.value = self.free_queue.pop(0)
            requests = {}
            for port in ("fetch", "pay"):
                frame = next((f for f in frames if f["pending"][port]), None)
                if frame is not None and rng.random() < self.read_prob:
                    word = frame["pending"][port][0]
                    requests[port] = (frame, word, (frame["ptr"] + word) % BUF_WORDS)
                    getattr(dut, f"{port}_req_i").value = 1
                    getattr(dut, f"{port}_addr_i").value = requests[port][2]
                else:
                    getattr(dut, f"{port}_req_i").value = 0
                    getattr(dut, f"{port}_addr_i").value = rng.randrange(BUF_WORDS)
            popped = pop_next
            await ReadOnly()
            if popped:
                desc = int(dut.desc_o.value)
                length, ptr = desc >> 9, desc & 0x1FF
                words = -(-length // WORD_BYTES)
                frames.append({
                    "len": length, "ptr": ptr, "words": words,
                    "pending": {port: self.read_order(port, words) for port in ("fetch", "pay")},
                    "returned": {"fetch": {}, "pay": {}},
                })
                self.frames.append(None)
            allow = {port: int(getattr(dut, f"{port}_allow_o").value) for port in ("fetch", "pay")}
            if allow["fetch"] & allow["pay"]:
                self.read_errors.append(f"bank allowed to both readers at cycle {cycle}")
            taken = [port for port, (_, _, addr) in requests.items()
                     if (allow[port] >> (addr % 2)) & 1]
            if len(taken) == 2 and requests["fetch"][2] % 2 == requests["pay"][2] % 2:
                self.read_errors.append(f"both reads taken from one bank at cycle {cycle}")
            written = int(dut.u_dut.u_buf.bank_write.value)
            self.check_write_spacing(cycle, written)
            if len(requests) == 2 and requests["fetch"][2] % 2 == requests["pay"][2] % 2:
                if (written >> (requests["fetch"][2] % 2)) & 1:
                    self.same_bank += 1
            self.check_waits(cycle, requests, taken, written)
            for port in ("fetch", "pay"):
                rvalid = int(getattr(dut, f"{port}_rvalid_o").value)
                expected = [t for t in inflight[port] if t[0] == cycle]
                if rvalid != len(expected):
                    self.read_errors.append(f"{port} rvalid {rvalid} at cycle {cycle}")
                if rvalid and expected:
                    _, frame, word = expected[0]
                    if word in frame["returned"][port]:
                        self.read_errors.append(f"{port} word {word} returned twice")
                    frame["returned"][port][word] = int(getattr(dut, f"{port}_rdata_o").value)
                inflight[port] = [t for t in inflight[port] if t[0] > cycle]
                if port in taken:
                    frame, word, _ = requests[port]
                    self.taken[port] += 1
                    inflight[port].append((cycle + 2, frame, word))
                    frame["pending"][port].remove(word)

            # frames complete and are freed in order
            while frames:
                frame = frames[0]
                returned = frame["returned"]
                wanted = {port: len(self.read_order(port, frame["words"])) for port in returned}
                if any(len(returned[port]) != wanted[port] for port in returned):
                    break
                if any(returned["pay"].get(w, v) != v for w, v in returned["fetch"].items()):
                    self.read_errors.append("the two readers disagree on a frame")
                merged = {**returned["fetch"], **returned["pay"]}
                data = b"".join(merged[i].to_bytes(WORD_BYTES, "little")
                                for i in range(frame["words"]))
                self.frames[len(self.frames) - len(frames)] = data[:frame["len"]]
                if self.free_enable:
                    self.free_queue.append(frame["words"])
                else:
                    self.unfreed.append(frame["words"])
                frames.pop(0)
            pop_next = self.reading and int(dut.desc_valid_o.value) and not popped \
                and len(frames) < MAX_FRAMES

    def check_write_spacing(self, cycle, written):
        """A bank is written at most once in any three cycles."""
        for bank in range(2):
            if (written >> bank) & 1:
                if any(c >= cycle - 2 and b == bank for c, b in self.writes):
                    self.read_errors.append(f"bank {bank} written twice within three cycles at {cycle}")
                self.writes.append((cycle, bank))
        self.writes = [(c, b) for c, b in self.writes if c >= cycle - 2]

    def check_fetch_wait(self, cycle, requests, taken):
        """A held window fetch is refused at most three times in a row, and the n words of a window
        requested without a break are taken within 3n + 1 cycles of the first request."""
        fetch = requests.get("fetch")
        if fetch is None:
            self.fetch_prev = None
            self.fetch_run = 0
            self.window_start = None
            return
        frame, word, addr = fetch
        if self.window_start is None or self.window_start[0] is not frame:
            self.window_start = (frame, cycle)
        if "fetch" in taken:
            self.fetch_run = 0
            self.fetch_prev = None
            if frame["pending"]["fetch"] == [word]:
                words = len(self.read_order("fetch", frame["words"]))
                elapsed = cycle - self.window_start[1] + 1
                self.window_cycles[words] = max(self.window_cycles.get(words, 0), elapsed)
                if elapsed > 3 * words + 1:
                    self.read_errors.append(f"window of {words} words took {elapsed} cycles at {cycle}")
                self.window_start = None
            return
        self.fetch_run = self.fetch_run + 1 if self.fetch_prev == addr else 1
        self.fetch_prev = addr
        self.fetch_run_max = max(self.fetch_run_max, self.fetch_run)
        if self.fetch_run > 3:
            self.read_errors.append(f"window fetch refused {self.fetch_run} times in a row at {cycle}")

    def check_waits(self, cycle, requests, taken, written):
        """The payload reader is refused at most twice in a row, and at most once when it asks for
        the bank it was expected to want. The window fetch waits only for a written bank or for
        the bank that the payload reader was expected to want."""
        expected_bank = None
        if self.pay_prev is not None:
            addr, was_taken = self.pay_prev
            expected_bank = (addr + was_taken) % 2
        for port in requests:
            if port not in taken:
                self.refused[port] += 1
        self.check_fetch_wait(cycle, requests, taken)
        if "fetch" in requests and "fetch" not in taken:
            bank = requests["fetch"][2] % 2
            if not (written >> bank) & 1 and bank != expected_bank:
                self.read_errors.append(f"fetch refused on a free bank at cycle {cycle}")
        pay = requests.get("pay")
        if pay is None or "pay" in taken:
            if self.pay_run:
                self.pay_runs[self.pay_run] = self.pay_runs.get(self.pay_run, 0) + 1
            self.pay_run = 0
        else:
            if self.pay_run == 0:
                self.pay_run_expected = pay[2] % 2 == expected_bank
            self.pay_run += 1
            if self.pay_run > (1 if self.pay_run_expected else 2):
                self.read_errors.append(
                    f"payload read refused {self.pay_run} cycles in a row at cycle {cycle}")
        self.pay_prev = (pay[2], int("pay" in taken)) if pay is not None else None

    async def settle(self, cycles=400):
        await ClockCycles(self.dut.clk_i, cycles)

    def check(self, model):
        names = [REASON_NAMES[e] for e in self.events]
        want = [REASON_NAMES[e] for e in model.events]
        assert names == want, f"drop events {names}, expected {want}"
        assert not self.read_errors, self.read_errors[:5]
        assert len(self.frames) == len(model.good), \
            f"{len(self.frames)} frames out, expected {len(model.good)}"
        for i, (got, want_data) in enumerate(zip(self.frames, model.good)):
            assert got == want_data, f"frame {i} differs (len {len(want_data)})"


def rand_payload(rng, length):
    return bytes(rng.getrandbits(8) for _ in range(length))


def good_length(rng):
    return rng.choice([60, 61, 64, 65, 127, 128, rng.randrange(60, 400), rng.randrange(60, 1600)])


async def run_case(dut, seed, build, gap=0.0, cycles=40000):
    bench = Bench(dut, seed)

    async def body():
        await bench.start()
        beats, model = build(bench.rng)
        await bench.drive(beats, gap)
        await bench.settle()
        model.run(beats)
        bench.check(model)
        return bench

    return await with_timeout(body(), cycles * PERIOD_NS, "ns")


def model_for(beats_builder):
    def build(rng):
        beats = beats_builder(rng)
        return beats, Model()
    return build


@cocotb.test()
async def good_frames_in_order(dut):
    def beats(rng):
        out = []
        for _ in range(120):
            out += frame_beats(rand_payload(rng, good_length(rng)), rng)
        return out
    bench = await run_case(dut, 11, model_for(beats), gap=0.2, cycles=60000)
    assert len(bench.frames) == 120


@cocotb.test()
async def length_edges(dut):
    def beats(rng):
        out = []
        for length in (59, 60, 61, 9216, 9217, 64, 9215, 96, 97):
            out += frame_beats(rand_payload(rng, length), rng)
        return out
    bench = await run_case(dut, 12, model_for(beats), cycles=60000)
    assert [REASON_NAMES[e] for e in bench.events] == ["runt", "oversize"]


def one_bad(kind, rng):
    length = good_length(rng)
    if kind == RUNT:
        return frame_beats(rand_payload(rng, rng.randrange(1, 60)), rng)
    if kind == OVERSIZE:
        return frame_beats(rand_payload(rng, rng.randrange(MTU + 1, MTU + 100)), rng)
    if kind == FCS:
        return frame_beats(rand_payload(rng, length), rng, err=True)
    if kind == KEEP:
        return frame_beats(rand_payload(rng, max(length, 70)), rng, bad_keep_mid=True)
    if kind == KEEP_LAST:
        choice = rng.choice([0, 0b101, 0xFFFF0000, 0x7FFFFFFE, 0x80000001])
        return frame_beats(rand_payload(rng, max(length, 70)), rng, bad_keep_last=choice)
    if kind == NO_SOP:
        return frame_beats(rand_payload(rng, length), rng, sop=False)
    if kind == NO_EOP:
        return frame_beats(rand_payload(rng, length), rng, last=False)
    raise ValueError(kind)


@cocotb.test()
async def each_drop_reason_alone(dut):
    def beats(rng):
        out = []
        for kind in (RUNT, OVERSIZE, FCS, KEEP, KEEP_LAST, NO_SOP):
            out += one_bad(kind, rng)
        out += one_bad(NO_EOP, rng)
        out += frame_beats(rand_payload(rng, 100), rng)
        return out
    bench = await run_case(dut, 13, model_for(beats))
    assert [REASON_NAMES[e] for e in bench.events] == \
        ["runt", "oversize", "fcs", "keep", "keep_last", "no_sop", "no_eop"]
    assert len(bench.frames) == 1


@cocotb.test()
async def keep_zero_on_tlast(dut):
    def beats(rng):
        out = frame_beats(rand_payload(rng, 64), rng)
        out += frame_beats(rand_payload(rng, 96), rng, bad_keep_last=0)
        out += frame_beats(rand_payload(rng, 32), rng, bad_keep_last=0)
        out += frame_beats(rand_payload(rng, 70), rng)
        return out
    bench = await run_case(dut, 14, model_for(beats))
    assert [REASON_NAMES[e] for e in bench.events] == ["keep_last", "keep_last"]
    assert len(bench.frames) == 2


@cocotb.test()
async def missing_sop_resync(dut):
    def beats(rng):
        out = frame_beats(rand_payload(rng, 200), rng)
        # a fragment, then a second one right after it, then a good frame
        out += frame_beats(rand_payload(rng, 150), rng, sop=False)
        out += frame_beats(rand_payload(rng, 64), rng, sop=False)
        out += frame_beats(rand_payload(rng, 80), rng)
        # a fragment without tlast runs straight into the next sop
        out += frame_beats(rand_payload(rng, 100), rng, sop=False, last=False)
        out += frame_beats(rand_payload(rng, 300), rng)
        # sop inside an open frame, where the new frame is itself a one-beat runt
        out += frame_beats(rand_payload(rng, 100), rng, last=False)
        out += frame_beats(rand_payload(rng, 20), rng)
        out += frame_beats(rand_payload(rng, 20), rng, sop=False)
        out += frame_beats(rand_payload(rng, 61), rng)
        return out
    bench = await run_case(dut, 15, model_for(beats))
    assert [REASON_NAMES[e] for e in bench.events] == \
        ["no_sop", "no_sop", "no_sop", "no_eop", "runt", "no_sop"]
    assert len(bench.frames) == 4


@cocotb.test()
async def mixed_bad_and_good(dut):
    def beats(rng):
        out = []
        for _ in range(200):
            if rng.random() < 0.35:
                out += one_bad(rng.choice([RUNT, FCS, KEEP, KEEP_LAST, NO_SOP, NO_EOP]), rng)
            else:
                out += frame_beats(rand_payload(rng, good_length(rng)), rng)
        return out
    bench = await run_case(dut, 16, model_for(beats), gap=0.1, cycles=80000)
    assert len(bench.events) > 40


@cocotb.test()
async def buffer_full(dut):
    bench = Bench(dut, 17)

    async def body():
        await bench.start()
        rng = bench.rng
        bench.free_enable = False
        beats = []
        lengths = [rng.randrange(500, 1500) for _ in range(50)]
        for length in lengths:
            beats += frame_beats(rand_payload(rng, length), rng)
        await bench.drive(beats, 0.05)
        await bench.settle()
        model = Model(free_space=False)
        model.run(beats)
        assert BUF_FULL in model.events, "case does not fill the buffer"
        bench.check(model)
        # freeing everything makes room again
        bench.free_queue += bench.unfreed
        bench.unfreed.clear()
        bench.free_enable = True
        await ClockCycles(dut.clk_i, 100)
        more = []
        for _ in range(10):
            more += frame_beats(rand_payload(rng, rng.randrange(60, 1500)), rng)
        await bench.drive(more, 0.0)
        await bench.settle()
        model.free_space = True
        model.run(more)
        bench.check(model)

    await with_timeout(body(), 80000 * PERIOD_NS, "ns")


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = Bench(dut, 18)

    async def body():
        await bench.start()
        rng = bench.rng
        first = []
        for _ in range(30):
            first += frame_beats(rand_payload(rng, rng.randrange(60, 700)), rng)
        driver = cocotb.start_soon(bench.drive(first, 0.1))
        await ClockCycles(dut.clk_i, 137)
        driver.cancel()
        assert bench.frames, "no frame completed before the reset"
        await bench.reset()
        # a frame offered from the first cycle after reset waits for tready
        beats = []
        for _ in range(25):
            beats += frame_beats(rand_payload(rng, good_length(rng)), rng)
        beats += one_bad(FCS, rng) + frame_beats(rand_payload(rng, 64), rng)
        await bench.drive(beats, 0.1, wait_ready=True)
        await bench.settle()
        model = Model()
        model.run(beats)
        bench.check(model)

    await with_timeout(body(), 40000 * PERIOD_NS, "ns")


@cocotb.test()
async def eop_to_descriptor(dut):
    bench = Bench(dut, 19)

    async def body():
        await bench.start()
        for task in bench.tasks:
            task.cancel()
        rng = bench.rng
        figures = []
        for length in (60, 64, 65, 200, 1500):
            beats = frame_beats(rand_payload(rng, length), rng)
            cycle = 0
            eop = None
            for beat in beats:
                await RisingEdge(dut.clk_i)
                dut.rx_tdata_i.value = beat.data
                dut.rx_tkeep_i.value = beat.keep
                dut.rx_tlast_i.value = int(beat.last)
                dut.rx_tuser_i.value = int(beat.sop)
                dut.rx_tvalid_i.value = 1
                await ReadOnly()
                cycle += 1
                if beat.last:
                    eop = cycle
            await RisingEdge(dut.clk_i)
            dut.rx_tvalid_i.value = 0
            while True:
                await ReadOnly()
                cycle += 1
                if int(dut.desc_valid_o.value):
                    break
                await RisingEdge(dut.clk_i)
            figures.append(cycle - eop)
            await RisingEdge(dut.clk_i)
            dut.desc_pop_i.value = 1
            await RisingEdge(dut.clk_i)
            dut.desc_pop_i.value = 0
            await ClockCycles(dut.clk_i, 5)
        dut._log.info("accepted eop to descriptor valid: %s cycles", figures)
        assert set(figures) == {1}, figures

    await with_timeout(body(), 5000 * PERIOD_NS, "ns")


async def drive_cycles(bench, beats, check, gap=0.0):
    """Drives the beats with random idle cycles between them and calls check(cycle, accepted,
    popping) in the read-only phase of every cycle, accepted being the beat taken in the cycle
    before or None, and popping whether the descriptor is popped in this cycle. A true return
    pops it in the next cycle."""
    dut = bench.dut
    rng = bench.rng
    items = []
    for beat in beats:
        while rng.random() < gap:
            items.append(None)
        items.append(beat)
    items += [None] * 4
    accepted = None
    pop = False
    for cycle, item in enumerate(items):
        await RisingEdge(dut.clk_i)
        dut.desc_pop_i.value = int(pop)
        if item is None:
            dut.rx_tvalid_i.value = 0
        else:
            dut.rx_tdata_i.value = item.data
            dut.rx_tkeep_i.value = item.keep
            dut.rx_tlast_i.value = int(item.last)
            dut.rx_tuser_i.value = (int(item.err) << 1) | int(item.sop)
            dut.rx_tvalid_i.value = 1
        await ReadOnly()
        if item is not None:
            assert int(dut.rx_tready_o.value) == 1, "tready low while enabled"
        pop = check(cycle, accepted, pop)
        accepted = item
    await RisingEdge(dut.clk_i)
    dut.desc_pop_i.value = 0


@cocotb.test()
async def descriptor_after_eop(dut):
    """A good frame that finds the descriptor FIFO empty is presented in exactly the cycle after
    its tlast beat is accepted, with its length and start word, and not before. Each descriptor is
    popped in the cycle after it is presented, the earliest pop of the parser, and the next frame
    can start in the cycle after a tlast beat."""
    bench = Bench(dut, 25)

    async def body():
        await bench.start()
        for task in bench.tasks:
            task.cancel()
        rng = bench.rng
        lengths = [60, 64, 65, 96, 128, 129, 200, 1500, MTU, 60, 60, 61]
        lengths += [good_length(rng) for _ in range(40)]
        beats = []
        expected = []
        ptr = 0
        for length in lengths:
            beats += frame_beats(rand_payload(rng, length), rng)
            expected.append((length, ptr))
            ptr = (ptr + -(-length // WORD_BYTES)) % BUF_WORDS
        seen = []
        last_write = {}

        def check(cycle, accepted, popping):
            valid = int(dut.desc_valid_o.value)
            # the last word is written in the cycle after the descriptor is presented, before the
            # earliest window fetch of the parser two cycles later
            if cycle in last_write:
                written = int(dut.u_dut.u_buf.bank_write.value)
                assert (written >> last_write.pop(cycle)) & 1, \
                    f"last word of frame {len(seen) - 1} not written at cycle {cycle}"
            if accepted is not None and accepted.last:
                frame = len(seen)
                assert valid, f"no descriptor in the cycle after the tlast beat of frame {frame}"
                desc = int(dut.desc_o.value)
                got = (desc >> 9, desc & 0x1FF)
                assert got == expected[frame], \
                    f"frame {frame}: descriptor (len, ptr) {got}, expected {expected[frame]}"
                seen.append(got)
                length, ptr = got
                last_write[cycle + 1] = (ptr + -(-length // WORD_BYTES) - 1) % 2
                return True
            assert popping or not valid, f"descriptor valid at cycle {cycle} before its time"
            return False

        await drive_cycles(bench, beats, check, gap=0.15)
        assert len(seen) == len(lengths), f"{len(seen)} descriptors, expected {len(lengths)}"

    await with_timeout(body(), 40000 * PERIOD_NS, "ns")


@cocotb.test()
async def drop_event_after_decision(dut):
    """The drop event of a frame is on drop_evt_o in the cycle after the beat that decides it: the
    tlast beat of a bad frame, the sop beat that cuts off an open frame and the first beat of a
    fragment without sop. A sop that cuts off an open frame and is itself a bad one-beat frame
    gives its second event one cycle later."""
    bench = Bench(dut, 26)

    async def body():
        await bench.start()
        for task in bench.tasks:
            task.cancel()
        rng = bench.rng
        beats = []
        want = {}

        def add(frame, decided, reason):
            want.setdefault(len(beats) + decided, []).append(reason)
            beats.extend(frame)

        for _ in range(3):
            for kind in (RUNT, OVERSIZE, FCS, KEEP, KEEP_LAST):
                frame = one_bad(kind, rng)
                add(frame, len(frame) - 1, kind)
                add(frame_beats(rand_payload(rng, 100), rng), 0, None)
            frame = one_bad(NO_SOP, rng)
            add(frame, 0, NO_SOP)
            # an open frame cut off by a good frame, then by a one-beat runt
            frame = one_bad(NO_EOP, rng)
            add(frame, len(frame), NO_EOP)
            add(frame_beats(rand_payload(rng, 80), rng), 0, None)
            frame = one_bad(NO_EOP, rng)
            add(frame, len(frame), NO_EOP)
            add(frame_beats(rand_payload(rng, 20), rng), 0, RUNT)
            add(frame_beats(rand_payload(rng, 100), rng), 0, None)
        want = {k: [r for r in v if r is not None] for k, v in want.items()}
        want = {k: v for k, v in want.items() if v}

        # cycle in which each beat is accepted
        accepted_at = {}
        events = []

        def check(cycle, accepted, popping):
            if accepted is not None:
                accepted_at[len(accepted_at)] = cycle - 1
            evt = int(dut.drop_evt_o.value)
            if evt & 0x8:
                events.append((cycle, evt & 0x7))
            return bool(int(dut.desc_valid_o.value)) and not popping

        await drive_cycles(bench, beats, check, gap=0.2)
        expected = []
        for index, reasons in sorted(want.items()):
            for offset, reason in enumerate(reasons):
                expected.append((accepted_at[index] + 1 + offset, reason))
        got = [(c, REASON_NAMES[r]) for c, r in events]
        want_names = [(c, REASON_NAMES[r]) for c, r in expected]
        assert got == want_names, f"drop events (cycle, reason) {got}, expected {want_names}"
        assert len(got) == 27, got

    await with_timeout(body(), 40000 * PERIOD_NS, "ns")


async def run_readers(dut, seed, mode, gap, count, read_prob=1.0):
    bench = Bench(dut, seed)
    bench.mode = mode
    bench.read_prob = read_prob

    async def body():
        await bench.start()
        rng = bench.rng
        beats = []
        words = 0
        for _ in range(count):
            length = rng.choice([60, 64, 65, 128, 129, 192, rng.randrange(60, 1600)])
            words += -(-length // WORD_BYTES)
            beats += frame_beats(rand_payload(rng, length), rng)
        await bench.drive(beats, gap)
        await bench.settle()
        model = Model()
        model.run(beats)
        bench.check(model)
        return words

    words = await with_timeout(body(), 100000 * PERIOD_NS, "ns")
    return bench, words


@cocotb.test()
async def both_readers_one_bank(dut):
    """Both readers and the writer meet on one bank: every read is taken once and returns once."""
    bench, words = await run_readers(dut, 20, "shared", 0.25, 600, read_prob=0.8)
    dut._log.info("cycles with both reads and the write on one bank: %d", bench.same_bank)
    assert bench.same_bank > 50, f"only {bench.same_bank} cycles met on one bank"
    assert bench.taken == {"fetch": words, "pay": words}, (bench.taken, words)


@cocotb.test()
async def readers_at_line_rate(dut):
    """Back-to-back ingress with window and payload reads of every frame: no frame is dropped."""
    bench, words = await run_readers(dut, 21, "window", 0.0, 300)
    dut._log.info("reads taken %s, refused %s, payload refusal runs %s", bench.taken,
                  bench.refused, bench.pay_runs)
    assert bench.taken["pay"] == words, (bench.taken, words)


@cocotb.test()
async def payload_wait_bound(dut):
    """Rewound bad frames, back-to-back ingress and both readers in one bank: the payload reader
    stays within its refusal bound and the window fetch waits only for writes and for it."""
    bench = Bench(dut, 23)
    bench.mode = "shared"
    bench.read_prob = 1.0

    async def body():
        await bench.start()
        rng = bench.rng
        beats = []
        for _ in range(500):
            length = rng.choice([60, 64, 65, 96, 128, 129, rng.randrange(60, 1600)])
            beats += frame_beats(rand_payload(rng, length), rng, err=rng.random() < 0.4)
        await bench.drive(beats)
        await bench.settle()
        model = Model()
        model.run(beats)
        bench.check(model)

    await with_timeout(body(), 200000 * PERIOD_NS, "ns")
    dut._log.info("reads taken %s, refused %s, payload refusal runs %s", bench.taken,
                  bench.refused, bench.pay_runs)
    assert bench.pay_runs.get(1, 0) > 100 and bench.pay_runs.get(2, 0) > 10, bench.pay_runs


@cocotb.test()
async def fetch_wait_bound(dut):
    """Jumbo and 64-byte frames mixed with runs of rewound and aborted short frames, back to back,
    with both readers requesting in every cycle: every bank write is three cycles from the last
    one of its bank, the window fetch keeps its bound and the payload reader keeps its own."""
    bench = Bench(dut, 24)
    bench.read_prob = 1.0

    async def body():
        await bench.start()
        rng = bench.rng
        for mode in ("window", "shared"):
            bench.mode = mode
            beats = []
            for _ in range(160):
                kind = rng.random()
                if kind < 0.1:
                    beats += frame_beats(rand_payload(rng, rng.choice([9000, MTU])), rng)
                elif kind < 0.6:
                    beats += frame_beats(rand_payload(rng, rng.choice([64, 64, 100, 128])), rng)
                else:
                    # a run of short frames dropped at their end or cut by the next sop
                    for _ in range(rng.randrange(4, 24)):
                        if rng.random() < 0.5:
                            beats += frame_beats(rand_payload(rng, 64), rng, err=True)
                        else:
                            beats += frame_beats(rand_payload(rng, 64), rng, last=False)
            beats += frame_beats(rand_payload(rng, 64), rng)
            await bench.drive(beats)
            await bench.settle(4000)
            model = Model()
            model.run(beats)
            bench.check(model)
            bench.events.clear()
            bench.frames.clear()

    await with_timeout(body(), 400000 * PERIOD_NS, "ns")
    dut._log.info("window fetch refusals in a row at most %d, longest window by words %s, payload "
                  "refusal runs %s", bench.fetch_run_max, dict(sorted(bench.window_cycles.items())),
                  bench.pay_runs)
    assert bench.fetch_run_max >= 2, "the window fetch never waited"
    assert max(bench.window_cycles) >= 4 and bench.pay_runs.get(2, 0) > 0, \
        (bench.window_cycles, bench.pay_runs)
