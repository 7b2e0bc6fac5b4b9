import random

import cocotb
import env  # noqa: F401, before the model imports
from cocotb.triggers import FallingEdge, ReadOnly
from lgsmodel import encoder as enc
from lgsmodel import phv as P
from lgsmodel import stage as S
from lgsmodel.crc import exact_index_pair, exact_way_indices

import setups
from env import mac, regs
from env.backdoor import (ACTION, COUNTER, EXACT, METER, SALU0, SALU1, TABLES, Backdoor,
                          action_index, dbe_loc, decode_entry, exact_index)
from env.top import Env
from env.traffic import FrameMaker

WATCHDOG = 1500000
SCRUB_INDEX_MASK = 0x3FFF
SCRUB_WRAP = 1 << 14
SETTLE = 400

ACT_METER = 7
METER_INDEX = 9
ERROR_DATA = 0x55


class ErrorWordConfig:
    """A bank of one stage whose damaged action words read as the error word."""

    def __init__(self, cfg, damaged):
        self._cfg = cfg
        self._damaged = damaged

    def __getattr__(self, name):
        return getattr(self._cfg, name)

    def word(self, index):
        if index in self._damaged:
            return self._cfg.word(self._cfg.policy["error_action"])
        return self._cfg.word(index)


class ErrorModel:
    """Uncorrectable exact entries and action words on top of the model's stages.

    An exact lookup that finds no clean hit but reads a damaged slot takes the error action,
    and a packet whose action word is damaged in its bank runs the error word instead.
    """

    def __init__(self, model):
        self.model = model
        self.exact = [set() for _ in model.stages]
        self.hidden = {}
        self.action = set()
        for stage in model.stages:
            self._wrap(stage)

    def slots(self, stage, key):
        table = self.model.stages[stage].exact
        a, b = exact_index_pair(bytes(key[:16]), table.seed_a, table.seed_b)
        return exact_way_indices(a, b, table.depth)

    def exact_damaged(self, stage, key):
        return any((way, slot) in self.exact[stage] for way, slot in enumerate(self.slots(stage, key)))

    def _wrap(self, st):
        resolve, process, delete = st.resolve, st.process, st.exact.delete

        def resolve_with_errors(cfg, key):
            action, data, source, index = resolve(cfg, key)
            if source == "default" and not cfg.policy["exact_off"] and self.exact_damaged(st.number, key):
                return cfg.policy["error_action"], cfg.policy["error_data"], "error", None
            return action, data, source, index

        def process_with_errors(cfg, phv, meta):
            damaged = {w for s, bank, w in self.action if s == st.number and bank == meta.epoch & 1}
            return process(ErrorWordConfig(cfg, damaged) if damaged else cfg, phv, meta)

        def delete_with_errors(key):
            raw = key.to_bytes(16, "little") if isinstance(key, int) else bytes(key)
            if raw and key not in st.exact.entries and self.exact_damaged(st.number, raw):
                return enc.ST_ECC_ERROR
            return delete(key)

        st.resolve = resolve_with_errors
        st.process = process_with_errors
        st.exact.delete = delete_with_errors

    def damage_exact(self, stage, way, slot, stored_key=None):
        self.exact[stage].add((way, slot))
        entries = self.model.stages[stage].exact.entries
        if stored_key is not None and stored_key in entries:
            self.hidden[(stage, way, slot)] = (stored_key, entries.pop(stored_key))

    def repair_exact(self, stage, way, slot):
        self.exact[stage].discard((way, slot))
        if (stage, way, slot) in self.hidden:
            key, value = self.hidden.pop((stage, way, slot))
            self.model.stages[stage].exact.entries[key] = value


class Checks:
    """Mismatches collected over a test and reported together as stimulus, expected, seen."""

    def __init__(self, log):
        self.log = log
        self.failed = []

    def expect(self, stimulus, expected, seen):
        if expected != seen:
            text = f"{stimulus}: expected {expected}, seen {seen}"
            self.log.error(text)
            self.failed.append(text)

    def done(self):
        assert not self.failed, "\n".join(self.failed)


def error_policy(fw, stages):
    """Misses take the default action, uncorrectable exact lookups queue 9 with data 0x55."""
    for stage in range(min(stages, 2)):
        fw.stage_policy(stage, default_action=setups.ACT_NOP, error_action=setups.ACT_QUEUE9,
                        error_data=ERROR_DATA)


def meter_program(fw, stages):
    """Every packet of stage 0 is metered by meter 9, and its color goes to the egress queue."""
    fw.stage_policy(0, default_action=ACT_METER, default_data=METER_INDEX,
                    error_action=setups.ACT_QUEUE9)
    fw.action_word(0, ACT_METER, S.action_word(cntmtr=S.cntmtr_ctl(
        mtr_index=S.index_sel(S.IDX_ACTION_DATA), color_dst=P.B(P.B_EGRESS_QUEUE))))


async def bring_up(dut, seed, programs):
    e = Env(dut, WATCHDOG, seed=seed)
    await e.start()
    await setups.load(e.lgs, setups.parse_graph)
    for program in programs:
        await setups.load(e.lgs, program, e.params["NUM_STAGES"])
    assert await e.lgs.commit() == 1
    await e.lgs.wait_commit_done()
    e.backdoor = Backdoor(dut, e.params)
    e.errors = ErrorModel(e.model)
    e.checks = Checks(dut._log)
    await e.lgs.write(regs.IRQ_ENABLE, regs.IRQ_ECC_DBE)
    return e


async def ecc_counts(e):
    return await e.lgs.read(regs.ECC_SBE), await e.lgs.read(regs.ECC_DBE)


async def clear_ecc(e):
    await e.lgs.write(regs.ECC_SBE, 0)
    await e.lgs.write(regs.ECC_DBE, 0)
    await e.lgs.write(regs.IRQ_STATUS, regs.IRQ_ECC_DBE)


async def irq_level(e):
    await FallingEdge(e.dut.clk)
    await ReadOnly()
    return int(e.dut.irq.value)


async def send_and_drain(e, frames, port=0):
    for frame in frames:
        e.sources[port].send(mac.good(frame), gap=2)
    await e.scoreboard.drain()
    await e.harness.cycles(20)


async def check_counts(e, stimulus, sbe, dbe):
    seen = await ecc_counts(e)
    e.checks.expect(f"{stimulus}: ECC_SBE, ECC_DBE", (sbe, dbe), seen)


async def check_dbe_report(e, stimulus, stage, table, index):
    e.checks.expect(f"{stimulus}: ECC_DBE_LOC", hex(dbe_loc(stage, table, index)),
                    hex(await e.lgs.read(regs.ECC_DBE_LOC)))
    e.checks.expect(f"{stimulus}: IRQ_STATUS", regs.IRQ_ECC_DBE,
                    await e.lgs.read(regs.IRQ_STATUS) & regs.IRQ_ECC_DBE)
    e.checks.expect(f"{stimulus}: irq_o with IRQ_ENABLE.ECC_DBE", 1, await irq_level(e))


# packet reads


@cocotb.test()
async def exact_entry_errors(dut):
    """One and two flipped bits in an installed exact entry, seen by lookups and a delete."""
    e = await bring_up(dut, 41, [setups.lookup_program, error_policy])
    maker = FrameMaker(41)
    frame = maker.sized(64)
    key = setups.exact_key(setups.flow_of(frame))
    status, _ = await e.lgs.exact_insert(0, key, setups.ACT_EGRESS, 7)
    assert status == enc.ST_OK
    place = e.backdoor.find_key(0, key)
    assert place is not None, "installed key not found in any of its candidate slots"
    way, slot = place
    location = (EXACT, 0, way, slot)
    dut._log.info("key installed in way %d slot %d", way, slot)

    # single-bit error in the key field: still a hit, one event per lookup
    await e.backdoor.plant_sbe(location, bit=60)
    await send_and_drain(e, [frame, frame])
    await check_counts(e, "exact SBE, two lookups", 2, 0)
    e.checks.expect("exact SBE, lookups only: stored word", "still damaged",
                    "still damaged" if e.backdoor.damaged() else "rewritten")
    await e.backdoor.write(*location, e.backdoor.original(location))
    e.backdoor.forget()
    await clear_ecc(e)
    e.checks.expect("exact SBE: irq_o", 0, await irq_level(e))

    # double-bit error: miss with the error action, interrupt and location
    _, stored, _, _ = decode_entry(e.backdoor.read(*location))
    await e.backdoor.plant_dbe(location)
    e.errors.damage_exact(0, way, slot, stored)
    await send_and_drain(e, [frame])
    await check_counts(e, "exact DBE, one lookup", 0, 1)
    await check_dbe_report(e, "exact DBE, one lookup", 0, EXACT, exact_index(way, slot))
    last = e.model.packets[max(e.model.packets)]
    e.checks.expect("exact DBE lookup: model queue of the error action", 9, last.egress.tuser.queue)

    # a delete that finds only the damaged copy writes nothing
    status = await e.lgs.exact_delete(0, key)
    e.checks.expect("delete of the key in the damaged slot", "StEccError", enc.STATUS_NAMES[status])
    await check_counts(e, "exact DBE, one lookup and a delete", 0, 2)
    e.checks.expect("delete with StEccError: stored word", "still damaged",
                    "still damaged" if e.backdoor.damaged() else "rewritten")

    # status bit cleared, interrupt falls
    await e.lgs.write(regs.IRQ_STATUS, regs.IRQ_ECC_DBE)
    e.checks.expect("IRQ_STATUS cleared: irq_o", 0, await irq_level(e))
    await e.backdoor.write(*location, e.backdoor.original(location))
    e.errors.repair_exact(0, way, slot)
    await send_and_drain(e, [frame])
    await check_counts(e, "exact entry repaired, one lookup", 0, 2)
    await e.finish()
    e.checks.done()


@cocotb.test()
async def action_word_errors(dut):
    """Errors in the action word of the packets' bank; the other bank and the shadow are not read."""
    def policy(fw, stages):
        fw.stage_policy(0, default_action=setups.ACT_EGRESS, default_data=5,
                        error_action=setups.ACT_QUEUE9)

    e = await bring_up(dut, 42, [setups.lookup_program, policy])
    maker = FrameMaker(42)
    frames = [maker.sized(64 + 4 * i) for i in range(4)]
    bank = 1
    copy = 1 + bank
    word = setups.ACT_EGRESS
    location = (ACTION, 0, copy, word)

    await e.backdoor.plant_sbe(location, bit=200)
    await send_and_drain(e, frames)
    await check_counts(e, "action SBE in the packets' bank, four packets", 4, 0)
    await e.backdoor.write(*location, e.backdoor.original(location))
    e.backdoor.forget()
    await clear_ecc(e)

    # the bank of the other epoch and the shadow are not read by packets
    await e.backdoor.plant_dbe((ACTION, 0, 0, word))
    await e.backdoor.plant_dbe((ACTION, 0, 1, word))
    await send_and_drain(e, frames[:2])
    await check_counts(e, "action DBE in the shadow and bank 0, bank 1 packets", 0, 0)
    for loc in list(e.backdoor.planted):
        await e.backdoor.write(*loc, e.backdoor.original(loc))
    e.backdoor.forget()

    await e.backdoor.plant_dbe(location)
    e.errors.action.add((0, bank, word))
    await send_and_drain(e, frames[:2])
    await check_counts(e, "action DBE in the packets' bank, two packets", 0, 2)
    await check_dbe_report(e, "action DBE", 0, ACTION, action_index(copy, word))
    last = e.model.packets[max(e.model.packets)]
    e.checks.expect("action DBE: model queue of the error word", 9, last.egress.tuser.queue)
    await e.backdoor.write(*location, e.backdoor.original(location))
    e.errors.action.clear()
    await e.finish()
    e.checks.done()


@cocotb.test()
async def stateful_word_errors(dut):
    """Errors in stateful registers: corrected and written back, or write-back blocked."""
    e = await bring_up(dut, 43, [])
    await setups.load(e.lgs, setups.register_program)
    assert await e.lgs.commit() == 2
    await e.lgs.wait_commit_done()
    maker = FrameMaker(43)
    index = setups.REGISTER_INDEX
    await send_and_drain(e, [maker.sized(64) for _ in range(5)])
    await e.lgs.reg_read(0, 0, index)

    # single-bit error: corrected by the packet's read and written back with the update
    await e.backdoor.plant_sbe((SALU0, 0, 0, index), bit=40)
    await send_and_drain(e, [maker.sized(70)])
    await check_counts(e, "stateful SBE, one packet", 1, 0)
    await e.lgs.reg_read(0, 0, index)
    await check_counts(e, "stateful SBE, one packet and a register read", 1, 0)
    e.backdoor.forget()
    await clear_ecc(e)

    # double-bit error: output zero, no write-back, every access reports it
    location = (SALU1, 0, 0, index)
    await e.backdoor.plant_dbe(location)
    e.model.stages[0].inject_dbe("salu1", index)
    await send_and_drain(e, [maker.sized(80), maker.sized(90)])
    await check_counts(e, "stateful DBE, two packets", 0, 2)
    await check_dbe_report(e, "stateful DBE", 0, SALU1, index)
    e.checks.expect("stateful DBE: stored word after two packets", hex(e.backdoor.original(location) ^ 3),
                    hex(e.backdoor.read(*location)))
    rsp = await e.lgs.call(enc.reg_read(0, 1, index))
    e.checks.expect("register read of the damaged word", "StEccError", rsp.name)
    await check_counts(e, "stateful DBE, two packets and a register read", 0, 3)

    # a register write repairs the word
    rsp = await e.lgs.call(enc.reg_write(0, 1, index, 0x1234))
    await send_and_drain(e, [maker.sized(64)])
    await check_counts(e, "stateful DBE repaired by a register write, one packet", 0, 4)
    await e.lgs.reg_read(0, 1, index)
    await e.finish()
    e.checks.done()


@cocotb.test()
async def counter_errors(dut):
    """Errors in the counter pair that every stage updates."""
    e = await bring_up(dut, 44, [setups.busy_program])
    maker = FrameMaker(44)
    stages = e.params["NUM_STAGES"]
    index = setups.COUNTER_INDEX
    last = stages - 1
    await send_and_drain(e, [maker.sized(64) for _ in range(3)])

    await e.backdoor.plant_sbe((COUNTER, last, 0, index), bit=5)
    await send_and_drain(e, [maker.sized(100)])
    await check_counts(e, f"counter SBE in stage {last}, one packet", 1, 0)
    await e.lgs.counter_read(last, index)
    await check_counts(e, f"counter SBE in stage {last}, one packet and a read", 1, 0)
    await clear_ecc(e)

    await e.backdoor.plant_dbe((COUNTER, 0, 0, index))
    e.model.stages[0].inject_dbe("counter", index)
    await send_and_drain(e, [maker.sized(64), maker.sized(65)])
    await check_counts(e, "counter DBE in stage 0, two packets", 0, 2)
    await check_dbe_report(e, "counter DBE", 0, COUNTER, index)
    rsp = await e.lgs.call(enc.counter_read(0, index, clear=True))
    e.checks.expect("counter read with clear of the damaged pair", "StEccError", rsp.name)
    await send_and_drain(e, [maker.sized(64)])
    await check_counts(e, "counter DBE cleared, one packet", 0, 3)
    packets, _ = await e.lgs.counter_read(0, index)
    e.checks.expect("counter after the clear and one packet", 1, packets)
    await e.finish()
    e.checks.done()


@cocotb.test()
async def meter_errors(dut):
    """Errors in a meter: the color is kept on a corrected error and red on an uncorrectable one."""
    e = await bring_up(dut, 45, [meter_program])
    maker = FrameMaker(45)
    assert await e.lgs.meter_cfg(0, METER_INDEX, 1 << 20, 100000, 1 << 21, 200000) == enc.ST_OK
    await send_and_drain(e, [maker.sized(64)])

    await e.backdoor.plant_sbe((METER, 0, 0, METER_INDEX), bit=3)
    await send_and_drain(e, [maker.sized(64)])
    await check_counts(e, "meter SBE, one packet", 1, 0)
    await e.lgs.meter_read(0, METER_INDEX)
    await check_counts(e, "meter SBE, one packet and a meter read", 1, 0)
    await clear_ecc(e)

    await e.backdoor.plant_dbe((METER, 0, 0, METER_INDEX))
    e.model.stages[0].inject_dbe("meter", METER_INDEX)
    await send_and_drain(e, [maker.sized(64)])
    await check_counts(e, "meter DBE, one packet", 0, 1)
    await check_dbe_report(e, "meter DBE", 0, METER, METER_INDEX)
    last = e.model.packets[max(e.model.packets)]
    e.checks.expect("meter DBE: model color in the queue field", S.RED, last.egress.tuser.queue)
    await e.finish()
    e.checks.done()


# scrubber


async def scrub_index(e):
    return await e.lgs.read(regs.SCRUB_INDEX) & SCRUB_INDEX_MASK


async def scrub_pass(e, start, count, interval):
    """Scrub until `count` indices past `start` have been issued, then stop the scrubber."""
    await e.lgs.write(regs.SCRUB_INTERVAL, interval)
    while (await scrub_index(e) - start) % SCRUB_WRAP < count:
        await e.harness.cycles(max(1, interval))
    await e.lgs.write(regs.SCRUB_INTERVAL, 0)
    issued = (await scrub_index(e) - start) % SCRUB_WRAP
    await e.harness.cycles(16 * e.params["NUM_STAGES"] + SETTLE)
    return issued


def lookup_slots(e):
    """Exact slots that the lookups of the model's packets so far have read, by stage."""
    used = [set() for _ in range(e.params["NUM_STAGES"])]
    actions = [set() for _ in range(e.params["NUM_STAGES"])]
    for pkt in e.model.packets.values():
        for step in pkt.trace:
            stage = step["stage"]
            used[stage].update(enumerate(e.errors.slots(stage, step["key"])))
            actions[stage].add(step["action"])
    return used, actions


def untouched_index(e, first, used, actions, busy):
    """The first scrub index from `first` on whose words no packet reads or writes."""
    for offset in range(SCRUB_WRAP):
        index = (first + offset) % SCRUB_WRAP
        slot = index % e.params["EXACT_DEPTH"]
        if any((way, slot) in used[s] for s in range(len(used)) for way in range(4)):
            continue
        if any(index % 256 in a for a in actions) or index % 1024 in busy or index % 512 in busy:
            continue
        return index
    raise AssertionError("no free scrub index")


async def plant_everywhere(e, index, dbe=False):
    """One error in every RAM of every stage at one scrub index; returns the locations."""
    locations = [loc for table in TABLES for loc in e.backdoor.locations(table, index)]
    for loc in locations:
        if dbe:
            await e.backdoor.plant_dbe(loc)
        else:
            await e.backdoor.plant_sbe(loc, bit=7)
    return locations


async def read_stateful(e, index):
    """Control reads of the stateful, counter and meter words at one scrub index in every stage."""
    for stage in range(e.params["NUM_STAGES"]):
        for array in (0, 1):
            await e.lgs.reg_read(stage, array, index % e.params["SALU_DEPTH"])
        await e.lgs.counter_read(stage, index % 1024)
        await e.lgs.meter_read(stage, index % 512)


class Traffic:
    """Template frames on every port at about half the line rate until stopped."""

    def __init__(self, e, frames, seed):
        self.e = e
        self.frames = frames
        self.rng = random.Random(seed)
        self.running = True
        self.sent = 0

    async def run(self):
        while self.running:
            await FallingEdge(self.e.dut.clk)
            for source in self.e.sources:
                if len(source.queue) < 2:
                    source.send(mac.good(self.rng.choice(self.frames)), gap=6)
                    self.sent += 1


@cocotb.test()
async def scrub_every_ram(dut):
    """The scrubber corrects and counts an error in every RAM of every stage, under traffic."""
    e = await bring_up(dut, 46, [setups.lookup_program, setups.busy_program])
    e.model.trace = True
    maker = FrameMaker(46)
    stages = e.params["NUM_STAGES"]
    frames = [maker.sized(64 + 8 * i) for i in range(12)]
    for i, frame in enumerate(frames[:6]):
        status, _ = await e.lgs.exact_insert(0, setups.exact_key(setups.flow_of(frame)), setups.ACT_EGRESS, i)
        assert status == enc.ST_OK

    # every template on every port once, so that the lookups of the traffic are known
    for port in range(4):
        for frame in frames:
            e.sources[port].send(mac.good(frame), gap=2)
    await e.scoreboard.drain()
    used, actions = lookup_slots(e)
    start = await scrub_index(e)
    index = untouched_index(e, start + 48, used, actions, {setups.COUNTER_INDEX})
    await clear_ecc(e)

    traffic = Traffic(e, frames, 46)
    cocotb.start_soon(traffic.run())
    locations = await plant_everywhere(e, index)
    dut._log.info("%d single-bit errors planted at scrub index %d", len(locations), index)
    await scrub_pass(e, start, (index - start) % SCRUB_WRAP + 1, 16)
    await check_counts(e, f"one SBE in each of the {len(locations)} RAMs, scrub under traffic",
                       len(locations), 0)
    e.checks.expect("SBE words left uncorrected by the scrub pass", [], e.backdoor.damaged())
    after_pass = await ecc_counts(e)
    await read_stateful(e, index)
    e.checks.expect("stateful, counter and meter words read after the scrub pass: ECC_SBE, ECC_DBE",
                    after_pass, await ecc_counts(e))
    e.backdoor.forget()

    # uncorrectable errors: each counted once per pass, the last stage recorded
    await clear_ecc(e)
    start = await scrub_index(e)
    index = untouched_index(e, start + 48, used, actions, {setups.COUNTER_INDEX})
    locations = await plant_everywhere(e, index, dbe=True)
    issued = await scrub_pass(e, start, (index - start) % SCRUB_WRAP + 1, 16)

    # a second visit of the smallest RAM would count its words twice
    assert issued <= (index - start) % SCRUB_WRAP + 256, f"scrub ran {issued} slots past {start}"
    await check_counts(e, f"one DBE in each of the {len(locations)} RAMs, scrub under traffic",
                       0, len(locations))
    loc = await e.lgs.read(regs.ECC_DBE_LOC)
    planted = {dbe_loc(s, table, idx if table not in (EXACT, ACTION) else
                       (exact_index(u, idx) if table == EXACT else action_index(u, idx)))
               for table, s, u, idx in locations if s == stages - 1}
    e.checks.expect("ECC_DBE_LOC after the pass names a planted word of the last stage", True,
                    loc in planted)
    e.checks.expect("DBE words after the scrub pass (left in place)", len(locations), len(e.backdoor.damaged()))
    e.checks.expect("irq_o after scrub DBE", 1, await irq_level(e))
    for loc in list(e.backdoor.planted):
        await e.backdoor.write(*loc, e.backdoor.original(loc))
    e.backdoor.forget()

    traffic.running = False
    await e.finish()
    dut._log.info("traffic frames during the scrub passes: %d", traffic.sent)
    e.checks.done()


def keys_avoiding(e, maker, count, damaged):
    """Exact keys none of whose candidate slots is a damaged (way, slot)."""
    keys = []
    while len(keys) < count:
        key = setups.exact_key(setups.flow_of(maker.sized(64)))
        if not any((way, slot) in damaged for way, slot in enumerate(e.backdoor.exact_slots(key))):
            keys.append(key)
    return keys


@cocotb.test()
async def scrub_during_inserts(dut):
    """Shortest scrub interval while inserts run back to back: every planted error is corrected."""
    e = await bring_up(dut, 47, [setups.lookup_program])
    rng = random.Random(47)
    maker = FrameMaker(47)
    depth = e.params["EXACT_DEPTH"]
    start = await scrub_index(e)
    first = depth // 2

    # single-bit errors in every way at slots that no insert will read
    damaged = set()
    for way in range(4):
        for slot in rng.sample(range(first, depth), 12):
            damaged.add((way, (start + slot) % depth))
    for way, slot in sorted(damaged):
        await e.backdoor.plant_sbe((EXACT, 0, way, slot), bit=rng.randrange(169))
    keys = keys_avoiding(e, maker, 3 * depth // 4, damaged)

    # action words: every copy of two words
    words = [(start + first + 5) % 256, (start + first + 100) % 256]
    for word in words:
        for copy in range(3):
            await e.backdoor.plant_sbe((ACTION, 0, copy, word), bit=rng.randrange(2304))
    planted = len(e.backdoor.planted)

    done = {"inserts": 0, "statuses": {}}

    async def inserts():
        batch = []
        for number, key in enumerate(keys):
            batch += enc.exact_insert(0, key, setups.ACT_EGRESS, number)
            if len(batch) >= 24:
                for rsp in await e.lgs.run(batch):
                    if rsp.opcode == enc.OP_EXACT_INSERT:
                        done["inserts"] += 1
                        done["statuses"][rsp.name] = done["statuses"].get(rsp.name, 0) + 1
                batch = []

    task = cocotb.start_soon(inserts())
    await e.harness.cycles(200)
    issued = await scrub_pass(e, start, depth, 1)
    inserts_during = done["inserts"]
    assert issued - depth < first, f"scrub ran {issued - depth} slots past one pass"
    await task
    dut._log.info("scrub slots issued %d, inserts during the pass %d, statuses %s", issued,
                  inserts_during, done["statuses"])
    e.checks.expect("inserts running during the scrub pass", True, inserts_during > 0)
    left = e.backdoor.damaged()
    e.checks.expect("planted words left uncorrected after one pass at interval 1",
                    [], sorted(left))
    await check_counts(e, f"{planted} SBE planted, one scrub pass at interval 1 during inserts", planted, 0)
    await e.finish()
    e.checks.done()


@cocotb.test()
async def scrub_action_copies(dut):
    """Errors in all three copies of an action word are all corrected in the pass that finds them."""
    e = await bring_up(dut, 48, [setups.lookup_program])
    stages = e.params["NUM_STAGES"]
    start = await scrub_index(e)
    word = (start + 40) % 256
    for stage in range(stages):
        for copy in range(3):
            await e.backdoor.plant_sbe((ACTION, stage, copy, word), bit=11 + 300 * copy)
    await scrub_pass(e, start, 41, 8)
    await check_counts(e, f"SBE in the three copies of word {word} in every stage, one pass",
                       3 * stages, 0)
    e.checks.expect("action copies left uncorrected after the pass", [], sorted(e.backdoor.damaged()))
    await e.finish()
    e.checks.done()
