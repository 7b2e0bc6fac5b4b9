import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

STAGE = 5
WORDS = 256
CHUNKS = 24
CHUNK_BITS = 96
WORD_BITS = CHUNKS * CHUNK_BITS
SEG_BITS = 256
SEG_CODE_BITS = 266
COPIES = 3
SHADOW, BANK0, BANK1 = 0, 1, 2
CFG_ACTION_WORD = 8
ECC_ACTION = 1
EVT_BITS = 21
TIMEOUT_US = 400


def cfg_beat(stage, index, chunk, last, data):
    """lgs_cfg_wr_t: valid, stage, target, index, chunk, last, data (msb first)."""
    return (1 << 127 | stage << 123 | CFG_ACTION_WORD << 118 | index << 102 | chunk << 97 |
            last << 96 | data)


def commit_bits(load, bank):
    return load << 2 | bank << 1


def data_bit(segment, bit):
    return SEG_CODE_BITS * segment + bit


def check_bit(segment, bit):
    return SEG_CODE_BITS * segment + SEG_BITS + bit


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.events = []

    async def start(self):
        dut = self.dut
        dut.stage_i.value = STAGE
        dut.cfg_i.value = 0
        dut.commit_i.value = 0
        dut.error_index_i.value = 0
        dut.rd_valid_i.value = 0
        dut.rd_epoch_i.value = 0
        dut.rd_index_i.value = 0
        dut.scrub_valid_i.value = 0
        dut.scrub_index_i.value = 0
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        for _ in range(WORDS + 10):
            await FallingEdge(dut.clk_i)
            if int(dut.init_done_o.value):
                break
        assert int(dut.init_done_o.value), "sweep did not finish"
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            value = int(self.dut.ecc_evt_o.value)
            for copy in range(COPIES):
                evt = (value >> (EVT_BITS * copy)) & ((1 << EVT_BITS) - 1)
                if evt >> 20:
                    self.events.append(dict(copy=copy, dbe=(evt >> 19) & 1,
                                            unit=(evt >> 16) & 7, index=evt & 0xFFFF))

    def take_events(self):
        events, self.events = self.events, []
        return events

    async def write_word(self, index, word, stage=STAGE):
        dut = self.dut
        for chunk in range(CHUNKS):
            data = (word >> (CHUNK_BITS * chunk)) & ((1 << CHUNK_BITS) - 1)
            dut.cfg_i.value = cfg_beat(stage, index, chunk, int(chunk == CHUNKS - 1), data)
            await FallingEdge(dut.clk_i)
        dut.cfg_i.value = 0
        await FallingEdge(dut.clk_i)

    async def commit(self, bank):
        dut = self.dut
        dut.commit_i.value = commit_bits(1, bank)
        await FallingEdge(dut.clk_i)
        dut.commit_i.value = 0
        await FallingEdge(dut.clk_i)
        while int(dut.busy_o.value):
            await FallingEdge(dut.clk_i)

    async def scrub(self, index, settle=6):
        dut = self.dut
        dut.scrub_valid_i.value = 1
        dut.scrub_index_i.value = index
        await FallingEdge(dut.clk_i)
        dut.scrub_valid_i.value = 0
        await ClockCycles(dut.clk_i, settle)
        await FallingEdge(dut.clk_i)

    async def packet_read(self, epoch, index):
        dut = self.dut
        dut.rd_valid_i.value = 1
        dut.rd_epoch_i.value = epoch
        dut.rd_index_i.value = index
        await FallingEdge(dut.clk_i)
        dut.rd_valid_i.value = 0
        await FallingEdge(dut.clk_i)
        assert int(dut.word_valid_o.value), "word_valid_o not asserted two cycles after the read"
        return int(dut.word_o.value)

    def ram(self, copy, index):
        return int(self.dut.g_copy[copy].u_copy.u_ram.mem_q[index].value)

    def plant(self, copy, index, bits):
        value = self.ram(copy, index)
        for bit in bits:
            value ^= 1 << bit
        self.dut.g_copy[copy].u_copy.u_ram.mem_q[index].value = value


async def loaded_bench(dut, index, word):
    """Every copy holds word at index."""
    bench = Bench(dut)
    await bench.start()
    await bench.write_word(index, word)
    await bench.commit(0)
    await bench.commit(1)
    bench.take_events()
    return bench


def expect_events(events, wanted, index):
    got = sorted((e["copy"], e["dbe"], e["unit"], e["index"]) for e in events)
    want = sorted((copy, dbe, ECC_ACTION, index | copy << 8) for copy, dbe in wanted)
    assert got == want, f"events {got}, expected {want}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def scrub_corrects_every_copy(dut):
    """Single-bit errors in all three copies of one word are all corrected by one scrub slot."""
    rng = random.Random(21)
    word = rng.getrandbits(WORD_BITS)
    bench = await loaded_bench(dut, 37, word)
    clean = [bench.ram(c, 37) for c in range(COPIES)]
    assert clean[SHADOW] == clean[BANK0] == clean[BANK1], "commit did not copy the word"

    # a data bit, a data bit in another segment and a check bit
    bench.plant(SHADOW, 37, [data_bit(0, 5)])
    bench.plant(BANK0, 37, [data_bit(1, 44)])
    bench.plant(BANK1, 37, [check_bit(4, 3)])
    await bench.scrub(37)
    expect_events(bench.take_events(), [(SHADOW, 0), (BANK0, 0), (BANK1, 0)], 37)
    for copy in range(COPIES):
        assert bench.ram(copy, 37) == clean[copy], f"copy {copy} not corrected"

    # the scrub left nothing behind
    await bench.scrub(37)
    expect_events(bench.take_events(), [], 37)
    for epoch in range(2):
        assert await bench.packet_read(epoch, 37) == word


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def double_error_reported_not_written(dut):
    """A double-bit error is reported on its copy at every scrub and never written back, while
    single-bit errors in the other copies of the same word are corrected."""
    rng = random.Random(22)
    word = rng.getrandbits(WORD_BITS)
    bench = await loaded_bench(dut, 200, word)
    clean = [bench.ram(c, 200) for c in range(COPIES)]

    bench.plant(SHADOW, 200, [data_bit(8, 255)])
    bench.plant(BANK0, 200, [0, 1])
    bench.plant(BANK1, 200, [data_bit(3, 17)])
    damaged = clean[BANK0] ^ 0b11
    await bench.scrub(200)
    expect_events(bench.take_events(), [(SHADOW, 0), (BANK0, 1), (BANK1, 0)], 200)
    assert bench.ram(SHADOW, 200) == clean[SHADOW]
    assert bench.ram(BANK1, 200) == clean[BANK1]
    assert bench.ram(BANK0, 200) == damaged, "a double-bit error was written back"

    await bench.scrub(200)
    expect_events(bench.take_events(), [(BANK0, 1)], 200)
    assert bench.ram(BANK0, 200) == damaged
    assert await bench.packet_read(1, 200) == word


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def write_back_yields_to_newer_write(dut):
    """A configuration write to the scrubbed word in the read cycle, the cycle after it or the
    write-back cycle wins over the write-back of the shadow; the banks are still corrected."""
    rng = random.Random(23)
    word = rng.getrandbits(WORD_BITS)
    bench = await loaded_bench(dut, 90, word)
    clean = [bench.ram(c, 90) for c in range(COPIES)]
    newer = rng.getrandbits(WORD_BITS)
    await bench.write_word(91, newer)
    newer_code = bench.ram(SHADOW, 91)

    # the word is written in the cycle after its last chunk, so a last chunk one cycle
    # before the scrub read writes in the read cycle
    for offset in (-1, 0, 1):
        bench.plant(SHADOW, 90, [data_bit(2, 9)])
        bench.plant(BANK0, 90, [data_bit(6, 100)])
        bench.plant(BANK1, 90, [data_bit(7, 200)])
        for chunk in range(CHUNKS - 1):
            data = (newer >> (CHUNK_BITS * chunk)) & ((1 << CHUNK_BITS) - 1)
            dut.cfg_i.value = cfg_beat(STAGE, 90, chunk, 0, data)
            await FallingEdge(dut.clk_i)
        dut.cfg_i.value = 0
        last = newer >> (CHUNK_BITS * (CHUNKS - 1))
        for cycle in range(3):
            dut.scrub_valid_i.value = int(cycle == 1)
            dut.scrub_index_i.value = 90
            dut.cfg_i.value = cfg_beat(STAGE, 90, CHUNKS - 1, 1, last) if cycle == 1 + offset else 0
            await FallingEdge(dut.clk_i)
        dut.scrub_valid_i.value = 0
        dut.cfg_i.value = 0
        await ClockCycles(dut.clk_i, 6)
        await FallingEdge(dut.clk_i)
        expect_events(bench.take_events(), [(SHADOW, 0), (BANK0, 0), (BANK1, 0)], 90)
        assert bench.ram(SHADOW, 90) == newer_code, f"offset {offset}: write-back undid a write"
        assert bench.ram(BANK0, 90) == clean[BANK0]
        assert bench.ram(BANK1, 90) == clean[BANK1]
        await bench.write_word(90, word)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def load_writes_corrected_words(dut):
    """A commit load writes a shadow word with a single-bit error corrected into the bank and
    keeps a word with a double-bit error uncorrectable."""
    rng = random.Random(26)
    words = {60: rng.getrandbits(WORD_BITS), 61: rng.getrandbits(WORD_BITS)}
    bench = Bench(dut)
    await bench.start()
    for index, word in words.items():
        await bench.write_word(index, word)
    await bench.commit(0)
    await bench.commit(1)
    clean = {index: bench.ram(SHADOW, index) for index in words}
    bench.take_events()

    bench.plant(SHADOW, 60, [data_bit(3, 31)])
    bench.plant(SHADOW, 61, [data_bit(4, 2), data_bit(4, 250)])
    await bench.commit(0)
    assert not bench.take_events(), "a load reported events"
    assert bench.ram(BANK0, 60) == clean[60], "the load copied a single-bit error into the bank"
    assert bench.ram(SHADOW, 60) == clean[60] ^ (1 << data_bit(3, 31)), "a load wrote the shadow"
    assert await bench.packet_read(0, 60) == words[60]
    assert await bench.packet_read(0, 61) == 0, "a packet did not get the error word"
    await ClockCycles(dut.clk_i, 4)
    await FallingEdge(dut.clk_i)
    expect_events(bench.take_events(), [(BANK0, 1)], 61)

    await bench.scrub(61)
    expect_events(bench.take_events(), [(SHADOW, 1), (BANK0, 1)], 61)
    await bench.scrub(60)
    expect_events(bench.take_events(), [(SHADOW, 0)], 60)
    assert bench.ram(SHADOW, 60) == clean[60]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def shadow_write_back_meets_configuration_write(dut):
    """A configuration write of another word takes the shadow's port in the write-back cycle; the
    damaged shadow word stays until the next scrub, and a commit before it loads the corrected
    word."""
    rng = random.Random(27)
    word = rng.getrandbits(WORD_BITS)
    bench = await loaded_bench(dut, 90, word)
    clean = bench.ram(SHADOW, 90)
    newer = rng.getrandbits(WORD_BITS)
    bench.plant(SHADOW, 90, [data_bit(2, 9)])

    # the last chunk a cycle after the scrub read puts the word write in the write-back cycle
    for chunk in range(CHUNKS - 1):
        dut.cfg_i.value = cfg_beat(STAGE, 91, chunk, 0, (newer >> (CHUNK_BITS * chunk)) & ((1 << CHUNK_BITS) - 1))
        await FallingEdge(dut.clk_i)
    dut.cfg_i.value = 0
    dut.scrub_valid_i.value = 1
    dut.scrub_index_i.value = 90
    await FallingEdge(dut.clk_i)
    dut.scrub_valid_i.value = 0
    dut.cfg_i.value = cfg_beat(STAGE, 91, CHUNKS - 1, 1, newer >> (CHUNK_BITS * (CHUNKS - 1)))
    await FallingEdge(dut.clk_i)
    dut.cfg_i.value = 0
    await ClockCycles(dut.clk_i, 6)
    await FallingEdge(dut.clk_i)
    expect_events(bench.take_events(), [(SHADOW, 0)], 90)
    assert bench.ram(SHADOW, 90) == clean ^ (1 << data_bit(2, 9)), "the write-back did not meet the write"

    await bench.commit(1)
    assert bench.ram(BANK1, 90) == clean, "the commit loaded the damaged word"
    assert await bench.packet_read(1, 90) == word
    await bench.scrub(90)
    expect_events(bench.take_events(), [(SHADOW, 0)], 90)
    assert bench.ram(SHADOW, 90) == clean


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def copies_under_load_are_skipped(dut):
    """During a commit load the shadow and the bank being loaded are not scrubbed; the next
    scrub after the load corrects them."""
    rng = random.Random(24)
    word = rng.getrandbits(WORD_BITS)
    bench = await loaded_bench(dut, 250, word)
    clean = [bench.ram(c, 250) for c in range(COPIES)]
    bench.plant(BANK0, 250, [data_bit(5, 77)])
    bench.plant(BANK1, 250, [data_bit(5, 78)])

    dut.commit_i.value = commit_bits(1, 1)
    await FallingEdge(dut.clk_i)
    dut.commit_i.value = 0
    await ClockCycles(dut.clk_i, 20)
    await FallingEdge(dut.clk_i)
    assert int(dut.busy_o.value)
    await bench.scrub(250)
    expect_events(bench.take_events(), [(BANK0, 0)], 250)
    assert bench.ram(BANK0, 250) == clean[BANK0]

    while int(dut.busy_o.value):
        await FallingEdge(dut.clk_i)
    # the load copied the clean shadow over the damaged bank 1 word
    assert bench.ram(BANK1, 250) == clean[BANK1]
    bench.plant(SHADOW, 250, [check_bit(0, 9)])
    bench.plant(BANK1, 250, [data_bit(0, 0)])
    await bench.scrub(250)
    expect_events(bench.take_events(), [(SHADOW, 0), (BANK1, 0)], 250)
    for copy in range(COPIES):
        assert bench.ram(copy, 250) == clean[copy]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def other_stage_writes_ignored(dut):
    """Words addressed to another stage number leave every copy unchanged."""
    rng = random.Random(25)
    word = rng.getrandbits(WORD_BITS)
    bench = await loaded_bench(dut, 12, word)
    clean = [bench.ram(c, 12) for c in range(COPIES)]
    await bench.write_word(12, rng.getrandbits(WORD_BITS), stage=STAGE ^ 1)
    await bench.commit(0)
    for copy in range(COPIES):
        assert bench.ram(copy, 12) == clean[copy]
    assert await bench.packet_read(0, 12) == word
