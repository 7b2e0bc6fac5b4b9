import random

import cocotb
import env  # noqa: F401, before the model imports
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.types import LogicArray
from lgsmodel import ecc
from lgsmodel import encoder as enc
from lgsmodel import phv as P
from lgsmodel import stage as S
from lgsmodel.crc import exact_index_pair, exact_way_indices
from lgsmodel.exact import key_for_slots
from lgsmodel.model import LOAD_CYCLES

import setups
from env import mac, regs
from env.backdoor import (ACTION, COUNTER, EXACT, METER, SALU0, SALU1, TABLES, Backdoor,
                          action_index, dbe_loc, decode_entry, exact_index)
from env.lgs import CommandFailed
from env.monitor import FRAME_SLOTS, SLOT_CTRL, SLOT_SCRUB
from env.top import Env
from env.traffic import FrameMaker

WATCHDOG = 1500000
SCRUB_INDEX_MASK = 0x3FFF
SCRUB_WRAP = 1 << 14
SETTLE = 400

ACT_METER = 7
METER_INDEX = 9
METER_RATES = (1 << 20, 100000, 1 << 21, 200000)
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
    e.model.ecc.clear_sbe()
    e.model.ecc.clear_dbe()


async def irq_level(e):
    await FallingEdge(e.dut.clk)
    await ReadOnly()
    return int(e.dut.irq.value)


async def send_and_drain(e, frames, port=0):
    for frame in frames:
        e.sources[port].send(mac.good(frame), gap=2)
    await e.scoreboard.drain()
    await e.harness.cycles(20)


async def answer_of(e, descriptors):
    """Status name of the last response of one call, also when the model expected another."""
    try:
        rsp = await e.lgs.call(descriptors)
    except CommandFailed as failure:
        e.checks.failed.append(str(failure))
        rsp = e.lgs.history[-1][1]
    return rsp.name


async def check_counts(e, stimulus, sbe, dbe):
    seen = await ecc_counts(e)
    e.checks.expect(f"{stimulus}: ECC_SBE, ECC_DBE", (sbe, dbe), seen)


async def check_model_counts(e, stimulus):
    """ECC_SBE and ECC_DBE against the events of the model since the last clear.

    Every commit of these tests finds the engine idle, so the model must have placed every
    scrub read and gives one value for each counter.
    """
    seen = await ecc_counts(e)
    (sbe, sbe_high), (dbe, dbe_high) = e.model.ecc.range()
    e.dut._log.info("%s: ECC_SBE, ECC_DBE %s, model %s", stimulus, seen, (sbe, dbe))
    e.checks.expect(f"{stimulus}: events the model left open", (0, 0), (sbe_high - sbe, dbe_high - dbe))
    e.checks.expect(f"{stimulus}: ECC_SBE, ECC_DBE against the model", (sbe, dbe), seen)
    return seen


def model_word(location):
    """(unit, index) of a backdoor location as the model and ECC_DBE_LOC name it."""
    table, _, unit, index = location
    if table == EXACT:
        return table, exact_index(unit, index)
    if table == ACTION:
        return table, action_index(unit, index)
    return table, index


async def plant(e, location, dbe=False, bit=7):
    """One bit error through the backdoor, planted in the model as well."""
    if dbe:
        await e.backdoor.plant_dbe(location)
    else:
        await e.backdoor.plant_sbe(location, bit=bit)
    table, stage, unit, index = location
    location = (table, stage, unit, index % e.backdoor.depth[table])
    e.model.stages[stage].plant(*model_word(location), ecc.DBE if dbe else ecc.SBE)
    return location


async def restore_planted(e):
    """Every planted word back to its value before the first flip, in the model too."""
    for location in list(e.backdoor.planted):
        await e.backdoor.write(*location, e.backdoor.original(location))
        unit, index = model_word(location)
        stage = e.model.stages[location[1]]
        stage.faults.repair(unit, index)
        stage.dbe.get(unit, set()).discard(index)
    e.backdoor.forget()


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

    # a register read writes the corrected word back
    await e.backdoor.plant_sbe((SALU0, 0, 0, index + 2), bit=17)
    for _ in range(2):
        await e.lgs.reg_read(0, 0, index + 2)
    await check_counts(e, "stateful SBE, two register reads", 1, 0)
    e.checks.expect("stateful SBE after a register read: stored word", [], e.backdoor.damaged())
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
    e.backdoor.forget()
    await clear_ecc(e)

    # a read without clear writes the corrected pair back
    await e.backdoor.plant_sbe((COUNTER, 0, 0, index + 5), bit=40)
    for _ in range(2):
        await e.lgs.counter_read(0, index + 5)
    await check_counts(e, "counter SBE, two reads without clear", 1, 0)
    e.checks.expect("counter SBE after a read: stored word", [], e.backdoor.damaged())
    e.backdoor.forget()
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
    assert await e.lgs.meter_cfg(0, METER_INDEX, *METER_RATES) == enc.ST_OK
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

    # a configuration rewrites the damaged meter and still reports the word it read
    await clear_ecc(e)
    status = await answer_of(e, enc.meter_cfg(0, METER_INDEX, *METER_RATES))
    e.checks.expect("OpMeterCfg of the meter with a DBE", "StEccError", status)
    await check_counts(e, "meter DBE, OpMeterCfg", 0, 1)
    await check_dbe_report(e, "meter DBE, OpMeterCfg", 0, METER, METER_INDEX)
    e.checks.expect("meter DBE after OpMeterCfg: stored word", [], e.backdoor.damaged())
    e.backdoor.forget()
    await send_and_drain(e, [maker.sized(64), maker.sized(64)])
    await check_counts(e, "meter reconfigured, two packets", 0, 1)
    status = await answer_of(e, enc.meter_cfg(0, METER_INDEX, *METER_RATES))
    e.checks.expect("OpMeterCfg of the repaired meter", "StOk", status)

    # a corrected error in the word that a configuration replaces
    await clear_ecc(e)
    await e.backdoor.plant_sbe((METER, 0, 0, METER_INDEX), bit=70)
    status = await answer_of(e, enc.meter_cfg(0, METER_INDEX, *METER_RATES))
    e.checks.expect("OpMeterCfg of the meter with an SBE", "StOk", status)
    await check_counts(e, "meter SBE, OpMeterCfg", 1, 0)
    e.checks.expect("meter SBE after OpMeterCfg: stored word", [], e.backdoor.damaged())
    await send_and_drain(e, [maker.sized(64)])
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
        await plant(e, loc, dbe=dbe)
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
    await check_model_counts(e, "SBE scrub pass under traffic")
    e.checks.expect("SBE words left uncorrected by the scrub pass", [], e.backdoor.damaged())
    after_pass = await ecc_counts(e)
    await read_stateful(e, index)
    e.checks.expect("stateful, counter and meter words read after the scrub pass: ECC_SBE, ECC_DBE",
                    after_pass, await ecc_counts(e))
    await check_model_counts(e, "SBE scrub pass and control reads")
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
    await check_model_counts(e, "DBE scrub pass under traffic")
    loc = await e.lgs.read(regs.ECC_DBE_LOC)
    planted = {dbe_loc(s, table, idx if table not in (EXACT, ACTION) else
                       (exact_index(u, idx) if table == EXACT else action_index(u, idx)))
               for table, s, u, idx in locations if s == stages - 1}
    e.checks.expect("ECC_DBE_LOC after the pass names a planted word of the last stage", True,
                    loc in planted)
    e.checks.expect("DBE words after the scrub pass (left in place)", len(locations), len(e.backdoor.damaged()))
    e.checks.expect("irq_o after scrub DBE", 1, await irq_level(e))
    await restore_planted(e)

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
        await plant(e, (EXACT, 0, way, slot), bit=rng.randrange(169))
    keys = keys_avoiding(e, maker, 3 * depth // 4, damaged)

    # action words: every copy of two words
    words = [(start + first + 5) % 256, (start + first + 100) % 256]
    for word in words:
        for copy in range(3):
            await plant(e, (ACTION, 0, copy, word), bit=rng.randrange(2304))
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
    await check_model_counts(e, "scrub pass at interval 1 during inserts")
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
            await plant(e, (ACTION, stage, copy, word), bit=11 + 300 * copy)
    await scrub_pass(e, start, 41, 8)
    await check_counts(e, f"SBE in the three copies of word {word} in every stage, one pass",
                       3 * stages, 0)
    await check_model_counts(e, "scrub pass over three damaged action copies")
    e.checks.expect("action copies left uncorrected after the pass", [], sorted(e.backdoor.damaged()))
    await e.finish()
    e.checks.done()


# exact entries on a cuckoo path


def move_program(fw, stages):
    """Exact lookups on the TCP key select; the error action queues to 9 with data 0x55."""
    setups.cuckoo_program(fw, stages)
    fw.action_word(0, setups.ACT_QUEUE9, S.action_word(
        [S.op(S.ALU_SET, P.B(P.B_EGRESS_QUEUE), width=4, src=9)]))
    fw.stage_policy(0, default_action=setups.ACT_NOP, error_action=setups.ACT_QUEUE9,
                    error_data=ERROR_DATA)


# (home way, candidate slots in ways 0 to 3), placed in this order by inserts with 0 moves
# into the empty candidate of the lowest way; every other slot of the four keys around
# SEARCH_TARGET is occupied, so a search for it reads those occupants at level 2
SEARCH_TARGET = (10, 11, 12, 13)
SEARCH_LAYOUT = [
    (0, (30, 200, 201, 202)), (0, (40, 200, 201, 202)), (0, (50, 200, 201, 202)),
    (0, (10, 20, 21, 22)),
    (1, (30, 20, 201, 202)), (1, (30, 41, 201, 202)), (1, (30, 51, 201, 202)),
    (1, (30, 11, 31, 32)),
    (2, (30, 20, 21, 202)), (2, (30, 20, 31, 202)), (2, (30, 20, 52, 202)),
    (2, (40, 41, 12, 42)),
    (3, (30, 20, 21, 22)), (3, (30, 20, 21, 32)), (3, (30, 20, 21, 42)),
    (3, (50, 51, 52, 13)),
]
SEARCH_NEIGHBOURS = [3, 7, 11, 15]

# the four keys around MOVE_TARGET have free other slots, so its insert moves one of them
MOVE_TARGET = (110, 111, 112, 113)
MOVE_LAYOUT = [
    (0, (110, 150, 151, 152)),
    (1, (110, 111, 153, 154)),
    (2, (110, 111, 112, 155)),
    (3, (110, 111, 112, 113)),
]


async def place_keys(e, rng, layout, first_data):
    """Insert the keys of a layout; each must land in its home way with 0 moves."""
    depth = e.params["EXACT_DEPTH"]
    keys = []
    for number, (home, slots) in enumerate(layout):
        key = key_for_slots(slots, depth, rng=rng)
        status, moves = await e.lgs.exact_insert(0, key, setups.ACT_EGRESS, first_data + number)
        assert (status, moves) == (enc.ST_OK, 0), f"layout key {number}: {enc.STATUS_NAMES[status]}, {moves} moves"
        assert e.backdoor.find_key(0, key) == (home, slots[home]), f"layout key {number} not in way {home}"
        keys.append(key)
    return keys


def home_word(e, layout, number):
    home, slots = layout[number]
    return e.backdoor.read(EXACT, 0, home, slots[home])


def expect_insert_status(e, key, status):
    """The model answers an insert of `key` with `status` and leaves the table unchanged."""
    table = e.model.stages[0].exact
    insert = table.insert
    wanted = int.from_bytes(bytes(key), "little")

    def insert_with_status(k, action, data):
        if k == wanted:
            return status, {status}, 0
        return insert(k, action, data)

    table.insert = insert_with_status


async def lookups(e, keys, port=0):
    await send_and_drain(e, [setups.tcp_frame_for_key(key) for key in keys], port=port)


@cocotb.test()
async def exact_dbe_on_move_path(dut):
    """Uncorrectable errors in exact entries that an insert would move, found before and after
    the search reads them."""
    e = await bring_up(dut, 49, [move_program])
    rng = random.Random(49)
    depth = e.params["EXACT_DEPTH"]
    table = e.model.stages[0].exact

    # an uncorrectable candidate of the new key ends the insert before any search
    search_keys = await place_keys(e, rng, SEARCH_LAYOUT, 0x100)
    target = key_for_slots(SEARCH_TARGET, depth, rng=rng)
    home, slots = SEARCH_LAYOUT[SEARCH_NEIGHBOURS[2]]
    candidate = (EXACT, 0, home, slots[home])
    await clear_ecc(e)
    await plant(e, candidate, dbe=True)
    expect_insert_status(e, target, enc.ST_ECC_ERROR)
    status = await answer_of(e, enc.exact_insert(0, target, setups.ACT_EGRESS, 0x200))
    e.checks.expect("insert whose candidate holds a DBE", "StEccError", status)
    e.checks.expect("insert whose candidate holds a DBE: key placed", None, e.backdoor.find_key(0, target))
    await check_counts(e, "insert whose candidate holds a DBE", 0, 1)
    await check_dbe_report(e, "insert whose candidate holds a DBE", 0, EXACT, exact_index(home, slots[home]))
    await restore_planted(e)

    # an uncorrectable entry read by the search at level 2 ends it, and nothing is written
    await clear_ecc(e)
    victims = [n for n in range(len(SEARCH_LAYOUT)) if n not in SEARCH_NEIGHBOURS]
    planted = set()
    for n in victims:
        home, slots = SEARCH_LAYOUT[n]
        await plant(e, (EXACT, 0, home, slots[home]), dbe=True)
        e.errors.damage_exact(0, home, slots[home], int.from_bytes(search_keys[n], "little"))
        planted.add(dbe_loc(0, EXACT, exact_index(home, slots[home])))
    words = [home_word(e, SEARCH_LAYOUT, n) for n in range(len(SEARCH_LAYOUT))]
    status = await answer_of(e, enc.exact_insert(0, target, setups.ACT_EGRESS, 0x201))
    e.checks.expect("insert whose search reads DBE entries at level 2", "StEccError", status)
    changed = [n for n, word in enumerate(words) if home_word(e, SEARCH_LAYOUT, n) != word]
    e.checks.expect("insert ended by a DBE in the search: way words written", [], changed)
    e.checks.expect("insert ended by a DBE in the search: key placed", None, e.backdoor.find_key(0, target))

    # the three other slots of the chosen link are read, all damaged
    await check_counts(e, "search reading the three damaged slots of one link", 0, 3)
    e.checks.expect("search DBE: ECC_DBE_LOC names a damaged victim", True,
                    await e.lgs.read(regs.ECC_DBE_LOC) in planted)

    # damaged keys take the error action, clean neighbours still hit, the new key misses
    await clear_ecc(e)
    await lookups(e, search_keys + [target])
    await check_model_counts(e, "lookups around the damaged victims")
    queues = {n: e.model.packets[max(e.model.packets) - len(search_keys) + n].egress.tuser.queue
              for n in range(len(search_keys))}
    e.checks.expect("model: damaged victims take the error action", {n: 9 for n in victims},
                    {n: queues[n] for n in victims})
    await restore_planted(e)
    for n in victims:
        home, slots = SEARCH_LAYOUT[n]
        e.errors.repair_exact(0, home, slots[home])
    await lookups(e, search_keys)

    # a DBE that strikes a moved entry's old slot after the search read it is overwritten
    # by the next write of the path, so the key is never lost
    move_keys = await place_keys(e, rng, MOVE_LAYOUT, 0x300)
    target = key_for_slots(MOVE_TARGET, depth, rng=rng)
    await clear_ecc(e)
    watch = MoveWatch(e, move_keys, MOVE_LAYOUT, target)
    watcher = cocotb.start_soon(watch.run())
    status, moves = await e.lgs.exact_insert(0, target, setups.ACT_EGRESS, 0x310)
    await e.harness.cycles(10)
    watch.running = False
    await watcher
    dut._log.info("move path: %s", watch.report())
    e.checks.expect("insert next to four keys with free slots: status, moves", ("StOk", 1),
                    (enc.STATUS_NAMES[status], moves))
    e.checks.expect("moved key written to a free slot while the insert ran", True, watch.struck is not None)
    e.checks.expect("cycles with an installed key in no clean slot", [], watch.missing)
    if watch.struck is not None:
        way, slot, flipped = watch.struck
        valid, stored, _, _ = decode_entry(e.backdoor.read(EXACT, 0, way, slot))
        e.checks.expect("old slot of the moved key after the insert", (1, hex(int.from_bytes(target, "little"))),
                        (valid, hex(stored)))
        e.checks.expect("old slot of the moved key still holds the planted DBE", False,
                        e.backdoor.read(EXACT, 0, way, slot) == flipped)
    await check_counts(e, "DBE struck after the search, no lookup", 0, 0)
    await lookups(e, move_keys + [target])
    await check_counts(e, "DBE overwritten by the path, lookups of every key", 0, 0)
    e.checks.expect("model: moved and new keys hit", [0x300, 0x301, 0x302, 0x303, 0x310],
                    [table.lookup(int.from_bytes(k, "little"))[1] for k in move_keys + [target]])
    await e.finish()
    e.checks.done()


class MoveWatch:
    """Watches the way words of a move cluster each cycle and strikes the first moved key's old
    slot with a DBE as soon as its new copy is written."""

    def __init__(self, e, keys, layout, target):
        self.e = e
        self.array = {way: e.backdoor.array(EXACT, 0, way) for way in range(4)}
        self.keys = [int.from_bytes(k, "little") for k in keys]
        self.homes = [(home, slots[home]) for home, slots in layout]
        self.slots = [list(enumerate(slots)) for _, slots in layout]
        self.target = int.from_bytes(target, "little")
        self.running = True
        self.struck = None
        self.flipped = set()
        self.events = []
        self.missing = []

    def word(self, way, slot):
        return int(self.array[way][slot].value)

    def holds(self, way, slot, key):
        if (way, slot) in self.flipped:
            return False
        valid, stored, _, _ = decode_entry(self.word(way, slot))
        return valid and stored == key

    async def run(self):
        cycle = 0
        while self.running:
            await FallingEdge(self.e.dut.clk)
            cycle += 1
            for number, key in enumerate(self.keys):
                places = [(way, slot) for way, slot in self.slots[number] if self.holds(way, slot, key)]
                if not places:
                    self.missing.append((cycle, number))
                moved = [place for place in places if place != self.homes[number]]
                if moved and self.struck is None:
                    way, slot = self.homes[number]
                    flipped = self.word(way, slot) ^ 3
                    # deposit now, between the write of the new copy and the next write of the path
                    self.array[way][slot].value = LogicArray.from_unsigned(flipped, len(self.array[way][slot].value))
                    self.flipped.add((way, slot))
                    self.struck = (way, slot, flipped)
                    self.events.append((cycle, "key %d copied to way %d slot %d, old slot struck" %
                                        (number, *moved[0])))
            if self.struck is not None and len(self.events) == 1:
                way, slot, flipped = self.struck
                valid, stored, _, _ = decode_entry(self.word(way, slot))
                if valid and stored == self.target:
                    self.flipped.discard((way, slot))
                    self.events.append((cycle, "new key written to the struck slot"))

    def report(self):
        return "; ".join(f"cycle {cycle}: {text}" for cycle, text in self.events) or "no move seen"


# events of several sources in one cycle

CROSS_WINDOW = 80
CROSS_INTERVAL = 8
ENGINE_REGION = (164, 256)
PACKET_WORDS = {setups.ACT_NOP, setups.ACT_EGRESS, setups.ACT_QUEUE9}

# (offset of the slot in each way, way of the damaged candidate, stage 0 error, stage 1 error,
# stage where the key is installed)
HOT_FLOWS = [
    ((145, 150, 5, 10), 1, ecc.SBE, ecc.SBE, 0),
    ((146, 15, 151, 20), 2, ecc.SBE, ecc.DBE, None),
    ((147, 25, 30, 152), 3, ecc.DBE, None, 0),
    ((148, 35, 40, 45), None, None, None, 1),
    ((149, 50, 200, 65), 2, ecc.SBE, ecc.DBE, None),
]


def crossing_program(fw, stages):
    """Exact lookups on tcp_key_select in stages 0 and 1; an uncorrectable lookup queues to 9."""
    for stage in range(2):
        fw.xbar_select(stage, setups.tcp_key_select())
        fw.stage_policy(stage, default_action=setups.ACT_NOP, error_action=setups.ACT_QUEUE9,
                        error_data=ERROR_DATA)
        fw.action_word(stage, setups.ACT_EGRESS, S.action_word(
            [S.op(S.ALU_SET, P.B(P.B_EGRESS_PORT), src_kind=S.SRC_ACTION_DATA)]))
        fw.action_word(stage, setups.ACT_QUEUE9, S.action_word(
            [S.op(S.ALU_SET, P.B(P.B_EGRESS_QUEUE), width=4, src=9)]))


class EngineView:
    """Occupancy and planted errors of the ways of one stage, as the insertion engine reads them.

    An insert that has an empty candidate reads its four candidates once and writes the key
    into the empty candidate of the lowest way, so its events and its repair follow from this
    view alone.
    """

    def __init__(self, e, stage):
        self.e = e
        self.stage = stage
        depth = e.params["EXACT_DEPTH"]
        self.occupied = {(way, slot) for way in range(4) for slot in range(depth)
                         if decode_entry(e.backdoor.read(EXACT, stage, way, slot))[0]}
        self.damage = {}
        self.keep = set()

    def free_way(self, slots):
        for way, slot in enumerate(slots):
            if (way, slot) not in self.occupied:
                return way
        return None

    def insert(self, slots):
        """Events of the candidate reads, then the write into the lowest empty candidate."""
        events = [ecc.Event(self.stage, ecc.EXACT, exact_index(way, slot), self.damage[(way, slot)] == ecc.DBE)
                  for way, slot in enumerate(slots) if (way, slot) in self.damage]
        way = self.free_way(slots)
        self.occupied.add((way, slots[way]))
        self.repair(way, slots[way])
        return events, (way, slots[way])

    def repair(self, way, slot):
        self.damage.pop((way, slot), None)
        self.e.model.stages[self.stage].faults.repair(ecc.EXACT, exact_index(way, slot))


def shifted_layout(layout, place):
    return [(home, tuple(place(slot) for slot in slots)) for home, slots in layout]


async def place_layout(e, stage, rng, layout, first_data):
    """Insert the keys of a layout in one stage; each must land in its home way with 0 moves."""
    depth = e.params["EXACT_DEPTH"]
    keys = []
    for number, (home, slots) in enumerate(layout):
        key = key_for_slots(slots, depth, rng=rng)
        status, moves = await e.lgs.exact_insert(stage, key, setups.ACT_EGRESS, first_data + number)
        assert (status, moves) == (enc.ST_OK, 0), f"stage {stage} layout key {number}: {enc.STATUS_NAMES[status]}, {moves} moves"
        assert e.backdoor.find_key(stage, key) == (home, slots[home]), f"stage {stage} layout key {number} not in way {home}"
        keys.append(key)
    return keys


def scrub_cycle(e, index, after=0):
    """Parser output cycle of the last scrub slot with `index` at or after cycle `after`."""
    cycles = [slot.cycle for slot in e.monitor.slots
              if slot.kind == SLOT_SCRUB and slot.index == index and slot.cycle >= after]
    return cycles[-1] if cycles else None


def tie_expectation(e, late, early, after):
    """ECC_DBE_LOC after two groups of uncorrectable words of one unit, read by the scrub slots
    of index late[0] in stage 0 and early[0] in stage 1; each group is (index, location value)."""
    c_late, c_early = scrub_cycle(e, late[0], after), scrub_cycle(e, early[0], after)
    if c_late is None or c_early is None:
        return None, None
    gap = c_late - c_early
    return gap, (early[1] if gap <= 16 else late[1])


async def restore_words(e, locations):
    """Planted words back to their value before the flip, also in the model."""
    for location in locations:
        await e.backdoor.write(*location, e.backdoor.original(location))
        table, stage, unit, index = location
        model_unit, model_index = model_word(location)
        e.model.stages[stage].faults.repair(model_unit, model_index)
        if table == EXACT:
            e.errors.repair_exact(stage, unit, index)


@cocotb.test()
async def ecc_sources_in_one_cycle(dut):
    """Lookups, inserts whose paths cross damaged entries and scrub slots report errors of both
    stages in the same cycles; every event is counted and ECC_DBE_LOC follows the tie rule."""
    e = await bring_up(dut, 50, [crossing_program])
    rng = random.Random(50)
    depth = e.params["EXACT_DEPTH"]
    start = await scrub_index(e)

    def at(offset):
        return (start + offset) % depth

    # hot flows: installed keys, then errors in their candidates
    hot_keys, hot_locations, hot_slots = [], [], set()
    for number, (offsets, way, stage0, stage1, installed) in enumerate(HOT_FLOWS):
        slots = tuple(at(offset) for offset in offsets)
        key = key_for_slots(slots, depth, rng=rng)
        hot_keys.append(key)
        hot_slots.update(enumerate(slots))
        if installed is not None:
            status, _ = await e.lgs.exact_insert(installed, key, setups.ACT_EGRESS, number)
            assert status == enc.ST_OK
        for stage, kind in ((0, stage0), (1, stage1)):
            if kind is None:
                continue
            location = await plant(e, (EXACT, stage, way, slots[way]), dbe=kind == ecc.DBE,
                                   bit=rng.randrange(169))
            hot_locations.append(location)
            if kind == ecc.DBE:
                e.errors.damage_exact(stage, way, slots[way])
    frames = [setups.tcp_frame_for_key(key, 64 + 8 * n) for n, key in enumerate(hot_keys)]

    # cuckoo layouts in both stages with single-bit errors in every entry a search reads at level 2
    def place(slot):
        return at(90 + slot - 10) if slot < 200 else at(140 + slot - 200)

    layout = shifted_layout(SEARCH_LAYOUT, place)
    victims = [n for n in range(len(layout)) if n not in SEARCH_NEIGHBOURS]
    views = []
    for stage in range(2):
        await place_layout(e, stage, rng, layout, 0x100 * (stage + 1))
        for n in victims:
            home, slots = layout[n]
            await plant(e, (EXACT, stage, home, slots[home]), bit=rng.randrange(169))
    targets = [key_for_slots(tuple(place(slot) for slot in SEARCH_TARGET), depth, rng=rng) for _ in range(2)]

    # errors in empty engine slots: single-bit ones, and uncorrectable ones that no insert finds occupied
    low, high = ENGINE_REGION
    for stage in range(2):
        view = EngineView(e, stage)
        cells = rng.sample([(way, at(offset)) for way in range(4) for offset in range(low, high)
                            if (way, at(offset)) not in hot_slots], 16)
        for number, (way, slot) in enumerate(cells):
            kind = ecc.DBE if number < 4 else ecc.SBE
            await plant(e, (EXACT, stage, way, slot), dbe=kind == ecc.DBE, bit=rng.randrange(169))
            view.damage[(way, slot)] = kind

        # a damaged candidate of a hot flow is read by lookups and inserts, and never written
        for _, hot_stage, way, slot in hot_locations:
            if hot_stage == stage and slot in {at(offset) for offset in range(low, high)}:
                view.damage[(way, slot)] = e.model.stages[stage].faults.kind[(ecc.EXACT, exact_index(way, slot))]
                view.keep.add((way, slot))
        views.append(view)

    # inserts that cross the damaged engine slots, with their events worked out in order
    inserts = []
    for number in range(24):
        stage = number % 2
        view = views[stage]
        while True:
            slots = []
            for way in range(4):
                damaged = [slot for w, slot in view.damage if w == way]
                if damaged and rng.random() < 0.5:
                    slots.append(rng.choice(damaged))
                else:
                    slots.append(at(rng.randrange(low, high)))
            way = view.free_way(slots)
            if way is not None and (way, slots[way]) not in view.keep:
                break
        events, place_at = view.insert(slots)
        inserts.append((stage, key_for_slots(tuple(slots), depth, rng=rng), 0, place_at, events))
        if number in (9, 16):
            inserts.append((number % 2, targets[number % 2], 2, None, None))

    shared = sum(1 for stage, _, _, _, events in inserts if events
                 for event in events if (event.index >> 12, event.index & 0xFFF) in views[stage].keep)
    dut._log.info("engine reads of damaged candidates: %d single-bit, %d uncorrectable, %d of a hot candidate",
                  sum(1 for *_, events in inserts if events for event in events if not event.dbe),
                  sum(1 for *_, events in inserts if events for event in events if event.dbe), shared)
    e.checks.expect("inserts that read a damaged candidate which lookups read too", True, shared > 0)

    # scrub window: errors of every RAM in both stages, several per slot
    window = []
    for offset in range(2, CROSS_WINDOW - 2):
        index = start + offset
        salu = index % e.params["SALU_DEPTH"]
        for stage in range(2):
            window.append((SALU0, stage, 0, salu, False))
            if offset % 3 == 0:
                window += [(EXACT, stage, way, index % depth, offset % 27 == 0) for way in range(4)
                           if (way, index % depth) not in hot_slots]
                if index % 256 not in PACKET_WORDS:
                    window += [(ACTION, stage, copy, index % 256, False) for copy in range(3)]
            if offset % 5 == 0:
                window += [(SALU1, stage, 0, salu, offset % 25 == 0), (COUNTER, stage, 0, index % 1024, False),
                           (METER, stage, 0, index % 512, offset % 35 == 0)]
    for table, stage, unit, index, dbe in window:
        await plant(e, (table, stage, unit, index), dbe=dbe, bit=rng.randrange(e.backdoor.width(table, stage, unit)))
    dut._log.info("%d words planted in the scrub window, %d hot candidates", len(window), len(hot_locations))
    await clear_ecc(e)

    traffic = Traffic(e, frames, 50)
    cocotb.start_soon(traffic.run())
    progress = {"done": 0}

    async def run_inserts():
        for stage, key, moves, place_at, events in inserts:
            status = await answer_of(e, enc.exact_insert(stage, key, setups.ACT_EGRESS, 0x400 + progress["done"]))
            progress["done"] += 1
            if place_at is not None:
                e.checks.expect(f"stage {stage} insert reading {len(events)} damaged candidates", "StOk", status)
                e.checks.expect(f"stage {stage} insert: way and slot", place_at, e.backdoor.find_key(stage, key))
                e.model.ecc.record(events)
                continue

            # the three entries read at level 2 all hold a single-bit error, and one of them moves
            e.checks.expect(f"stage {stage} insert whose search reads three damaged victims", ("StOk", moves),
                            (status, e.lgs.history[-1][1].moves))
            moved = [n for n in victims
                     if e.backdoor.read(*victim_at(stage, n)) != e.backdoor.flipped[victim_at(stage, n)]]
            e.checks.expect(f"stage {stage}: victims moved by the insert", 1, len(moved))
            for n in moved:
                home, slots = layout[n]
                views[stage].repair(home, slots[home])
            e.model.ecc.record([ecc.Event(stage, ecc.EXACT, 0, False)] * 3)

    def victim_at(stage, number):
        home, slots = layout[number]
        return EXACT, stage, home, slots[home]

    task = cocotb.start_soon(run_inserts())
    await e.harness.cycles(150)
    first = e.harness.cycle
    issued = await scrub_pass(e, start, CROSS_WINDOW, CROSS_INTERVAL)
    during = progress["done"]
    await task
    traffic.running = False
    await e.scoreboard.drain()
    await e.harness.cycles(SETTLE)
    dut._log.info("scrub window of %d slots from cycle %d; %d of %d inserts done in it; %d frames",
                  issued, first, during, len(inserts), traffic.sent)
    e.checks.expect("inserts done while the scrub window ran", True, 0 < during < len(inserts))
    assert issued - CROSS_WINDOW < 10, f"scrub ran {issued - CROSS_WINDOW} slots past the window"

    await check_model_counts(e, "lookups, inserts across damaged entries and a scrub window in both stages")
    error_packets = [pkt for pkt in e.model.packets.values() if pkt.egress.tuser.queue == 9]
    e.checks.expect("model: packets of the flow with an uncorrectable stage 1 candidate take the error action",
                    True, len(error_packets) > 0)
    loc = await e.lgs.read(regs.ECC_DBE_LOC)
    planted_dbe = {dbe_loc(s, *model_word((t, s, u, i))) for t, s, u, i, d in window if d}
    planted_dbe |= {dbe_loc(loc_[1], *model_word(loc_)) for loc_ in hot_locations
                    if e.model.stages[loc_[1]].faults.kind.get(model_word(loc_)) == ecc.DBE}
    e.checks.expect("ECC_DBE_LOC after the window names a planted uncorrectable word", True, loc in planted_dbe)
    e.checks.expect("IRQ_STATUS after uncorrectable lookups and scrub reads", regs.IRQ_ECC_DBE,
                    await e.lgs.read(regs.IRQ_STATUS) & regs.IRQ_ECC_DBE)
    e.checks.expect("irq_o after uncorrectable lookups and scrub reads", 1, await irq_level(e))
    scrubbed = [(t, s, u, i) for t, s, u, i, d in window if not d]
    e.checks.expect("single-bit errors of the window left after its pass", [],
                    sorted(loc_ for loc_ in scrubbed if loc_ in e.backdoor.damaged()))

    # tie rule: stage 1 reads its words in the cycle in which stage 0 reads words 16 slots later
    await restore_words(e, hot_locations)
    traffic = Traffic(e, frames, 51)
    cocotb.start_soon(traffic.run())
    busy = {slot for _, slots in layout for slot in slots} | {slot for _, slot in hot_slots}
    for unit_name, stage1_units, stage0_units in (("action", (0, 1), (0, 1, 2)), ("exact", (0, 2), (1, 3))):
        await clear_ecc(e)
        begin = await scrub_index(e)
        early = begin + 4
        while True:
            late = early + 16
            if unit_name == "action":
                ok = early % 256 not in PACKET_WORDS and late % 256 not in PACKET_WORDS
            else:
                ok = early % depth not in busy and late % depth not in busy
            if ok:
                break
            early += 1
        table = ACTION if unit_name == "action" else EXACT
        plants = [(table, 1, unit, early % e.backdoor.depth[table]) for unit in stage1_units]
        plants += [(table, 0, unit, late % e.backdoor.depth[table]) for unit in stage0_units]
        for location in plants:
            await plant(e, location, dbe=True)
        after = e.harness.cycle
        await scrub_pass(e, begin, (late - begin) % SCRUB_WRAP + 1, 1)
        early_loc = dbe_loc(1, *model_word(plants[len(stage1_units) - 1]))
        late_loc = dbe_loc(0, *model_word(plants[-1]))
        gap, want = tie_expectation(e, (late, late_loc), (early, early_loc), after)
        dut._log.info("%s tie: scrub slots %d and %d %s cycles apart, ECC_DBE_LOC %#x expected", unit_name,
                      early, late, gap, want or 0)
        e.checks.expect(f"{unit_name} tie: cycles between scrub slots {early} and {late} at interval 1", 16, gap)
        if want is not None:
            e.checks.expect(f"{unit_name} tie: ECC_DBE_LOC after stage 1 units {stage1_units} and stage 0 units "
                            f"{stage0_units} report in one cycle", hex(want),
                            hex(await e.lgs.read(regs.ECC_DBE_LOC)))
        await check_model_counts(e, f"{unit_name} tie pass")
        await restore_words(e, plants)
        for location in plants:
            e.backdoor.planted.pop(location, None)

    traffic.running = False
    await e.scoreboard.drain()
    await e.harness.cycles(SETTLE)
    await check_model_counts(e, "tie passes under traffic")
    await e.finish()
    e.checks.done()


# scrubbing at interval 1 against control slots and inserts


def still_damaged(e, location, written):
    """A planted word that holds its error; a word that a control write replaced must not
    hold the flipped value either."""
    word = e.backdoor.read(*location)
    if location in written or location[0] == METER:
        return word == e.backdoor.flipped[location]
    return word != e.backdoor.original(location)


def scrub_slots_since(e, cycle):
    return [slot for slot in e.monitor.slots if slot.kind == SLOT_SCRUB and slot.cycle >= cycle]


@cocotb.test()
async def scrub_interval_one_with_control(dut):
    """One pass at interval 1 while register reads and writes, counter and meter reads and
    inserts compete: every single-bit error is corrected once and no scrub index is lost."""
    e = await bring_up(dut, 51, [setups.lookup_program])
    rng = random.Random(51)
    maker = FrameMaker(51)
    depth = e.params["EXACT_DEPTH"]
    salu_depth = e.params["SALU_DEPTH"]
    frames = [maker.sized(64 + 4 * i) for i in range(8)]
    lookups = set()
    for number, frame in enumerate(frames):
        key = setups.exact_key(setups.flow_of(frame))
        lookups.update(enumerate(e.backdoor.exact_slots(key)))
        if number < 3:
            assert (await e.lgs.exact_insert(0, key, setups.ACT_EGRESS, number))[0] == enc.ST_OK
    start = await scrub_index(e)
    count = 2048

    # single-bit errors of every RAM of both stages at indices of the pass
    def indices(amount, low=16):
        return [start + offset for offset in rng.sample(range(low, count), amount)]

    locations, damaged_exact = [], set()
    for stage in range(2):
        for way in range(4):
            for index in indices(10):
                if (way, index % depth) not in lookups:
                    locations.append((EXACT, stage, way, index % depth))
                    damaged_exact.add((way, index % depth))
        for index in indices(14):
            if index % 256 >= 8:
                copies = range(3) if index % 4 == 0 else [rng.randrange(3)]
                locations += [(ACTION, stage, copy, index % 256) for copy in copies]
        for table, depth_of in ((SALU0, salu_depth), (SALU1, salu_depth), (COUNTER, 1024), (METER, 512)):
            locations += [(table, stage, 0, index % depth_of) for index in indices(24)]
    locations = list(dict.fromkeys(locations))
    for location in locations:
        await plant(e, location, bit=rng.randrange(e.backdoor.width(location[0], location[1], location[2])))
    dut._log.info("%d single-bit errors planted from scrub index %d", len(locations), start)

    # control operations on damaged and clean words, interleaved with inserts in both stages
    written = set()
    calls = []
    stateful = [loc for loc in locations if loc[0] in (SALU0, SALU1, COUNTER, METER)]
    for table, stage, _, index in rng.sample(stateful, len(stateful) // 3):
        if table in (SALU0, SALU1):
            array = int(table[-1])
            if rng.random() < 0.5:
                calls.append(enc.reg_write(stage, array, index, rng.getrandbits(64)))
                written.add((table, stage, 0, index))
            else:
                calls.append(enc.reg_read(stage, array, index))
        elif table == COUNTER:
            clear = rng.random() < 0.5
            calls.append(enc.counter_read(stage, index, clear=clear))
            if clear:
                written.add((table, stage, 0, index))
        else:
            calls.append(enc.meter_read(stage, index))
    for _ in range(40):
        stage = rng.randrange(2)
        calls.append(rng.choice([enc.reg_read(stage, rng.randrange(2), (start + rng.randrange(count)) % salu_depth),
                                 enc.counter_read(stage, (start + rng.randrange(count)) % 1024)]))
    rng.shuffle(calls)
    keys = keys_avoiding(e, maker, 48, damaged_exact)
    inserts = [enc.exact_insert(number % 2, key, setups.ACT_EGRESS, number) for number, key in enumerate(keys)]
    done = {"calls": 0}

    # control descriptors go sixteen at a time, so that their slots come close together
    async def commands():
        controls = [d for descriptors in calls for d in descriptors]
        while controls or inserts:
            batch, controls = controls[:16], controls[16:]
            if batch:
                try:
                    await e.lgs.run(batch, batch=16)
                except CommandFailed as failure:
                    e.checks.failed.append(str(failure))
                done["calls"] += len(batch)
            for descriptors in inserts[:2]:
                status = await answer_of(e, descriptors)
                e.checks.expect("insert of a key with clean candidates during the pass", "StOk", status)
                done["calls"] += 1
            del inserts[:2]

    await clear_ecc(e)
    traffic = Traffic(e, frames, 51)
    cocotb.start_soon(traffic.run())
    task = cocotb.start_soon(commands())
    await e.harness.cycles(50)
    first = e.harness.cycle
    issued = await scrub_pass(e, start, count, 1)
    during = done["calls"]
    await task
    traffic.running = False
    await e.scoreboard.drain()
    await e.harness.cycles(SETTLE)

    # every index of the pass reached the parser output once, in order
    seen = [slot.index for slot in scrub_slots_since(e, first)]
    gaps = [(a, b) for a, b in zip(seen, seen[1:]) if (b - a) % SCRUB_WRAP != 1]
    e.checks.expect("scrub slots at the parser output: first index, number", (start, issued),
                    (seen[0] if seen else None, len(seen)))
    e.checks.expect("scrub indices skipped or repeated during the pass", [], gaps[:8])
    last = max((slot.cycle for slot in scrub_slots_since(e, first)), default=first)
    control = [slot for slot in e.monitor.slots if slot.kind == SLOT_CTRL and first <= slot.cycle <= last]
    dut._log.info("%d scrub slots, %d control slots among them, %d of %d commands during the pass, %d frames",
                  len(seen), len(control), during, len(calls) + len(keys), traffic.sent)
    e.checks.expect("at least 24 control slots between the scrub slots of the pass", True, len(control) >= 24)

    left = sorted(loc for loc in locations if still_damaged(e, loc, written))
    e.checks.expect("single-bit errors left after one pass at interval 1", [], left)
    await check_counts(e, f"{len(locations)} single-bit errors, one pass with control slots and inserts",
                       len(locations), 0)
    await check_model_counts(e, "pass at interval 1 with control slots and inserts")
    await e.finish()
    e.checks.done()


# action copies while a commit loads a bank

LOAD_EDGES = (0, 1, LOAD_CYCLES, LOAD_CYCLES + 1)


async def timed_commit(e):
    """Start a commit; return its task and the scoreboard's record of its load once the fourth
    descriptor word has been written."""
    count = len(e.scoreboard.loads)
    task = cocotb.start_soon(e.lgs.commit())
    for _ in range(2000):
        if len(e.scoreboard.loads) > count and e.scoreboard.loads[-1]["written"] is not None:
            return task, e.scoreboard.loads[-1]
        await e.harness.cycles(1)
    raise AssertionError("the commit's descriptor was not written")


def load_report(e, load):
    """Per stage, the scrub reads placed before, inside and after one load, and which of the
    offsets 0, 1, 258 and 259 from the load pulse they met."""
    stages = e.params["NUM_STAGES"]
    places = [[0, 0, 0] for _ in range(stages)]
    edges = [set() for _ in range(stages)]
    for pulse, _, reads in e.scoreboard.placements:
        if pulse != load["pulse"]:
            continue
        for stage, offset in enumerate(reads):
            places[stage][0 if offset <= 0 else 1 if offset <= LOAD_CYCLES else 2] += 1
            if offset in LOAD_EDGES:
                edges[stage].add(offset)
    e.dut._log.info("load: fourth CMD_DATA write in cycle %s, pulse %s; scrub reads before, inside, "
                    "after by stage %s; edge offsets met %s", load["written"], load["pulse"], places,
                    [sorted(hit) for hit in edges])
    return [sorted(hit) for hit in edges]


@cocotb.test()
async def action_copies_during_commit(dut):
    """Damaged action copies while a commit loads a bank: packets use corrected words, the load
    writes the shadow words corrected, and one further pass leaves no damaged copy. A third
    commit meets single- and double-bit errors in every word with a scrub read in every cycle
    of the load's edges."""
    e = await bring_up(dut, 52, [setups.lookup_program])
    rng = random.Random(52)
    maker = FrameMaker(52)
    frames = [maker.sized(64 + 4 * i) for i in range(8)]
    for number, frame in enumerate(frames[:6]):
        key = setups.exact_key(setups.flow_of(frame))
        stage, action = (0, setups.ACT_EGRESS) if number < 3 else (1, setups.ACT_SESSION)
        assert (await e.lgs.exact_insert(stage, key, action, number + 1))[0] == enc.ST_OK
    used = {setups.ACT_NOP, setups.ACT_EGRESS, setups.ACT_SESSION}

    # bring the scrubber to word 128, so the commit load meets the words of the packets later
    start = await scrub_index(e)
    await scrub_pass(e, start, (128 - start) % 256 or 256, 1)
    start = await scrub_index(e)

    # copy 2 is the bank of the packets, copy 1 the bank that the commit loads
    clean = {}
    for stage in range(2):
        for copy in range(3):
            for word in range(256):
                clean[(stage, copy, word)] = e.backdoor.read(ACTION, stage, copy, word)
    locations = []
    for stage in range(2):
        others = rng.sample(range(8, 256), 24)
        words = {2: sorted(used) + others[:8], 0: [1, 3] + others[4:12], 1: [2, 3, 5, 6] + others[8:16]}
        for copy, chosen in words.items():
            locations += [(ACTION, stage, copy, word) for word in chosen]
    for location in locations:
        await plant(e, location, bit=rng.randrange(e.backdoor.width(ACTION)))
    shadow_flipped = {(loc[1], loc[3]): e.backdoor.flipped[loc] for loc in locations if loc[2] == 0}
    await clear_ecc(e)

    # commit with the scrubber at interval 2 and traffic on every port
    traffic = Traffic(e, frames, 52)
    cocotb.start_soon(traffic.run())
    await e.harness.cycles(100)
    await e.lgs.write(regs.SCRUB_INTERVAL, 2)
    task, load = await timed_commit(e)
    epoch = await task
    await e.lgs.wait_commit_done()
    await e.lgs.write(regs.SCRUB_INTERVAL, 0)
    during = (await scrub_index(e) - start) % SCRUB_WRAP
    await e.harness.cycles(400)
    traffic.running = False
    await e.scoreboard.drain()
    await e.harness.cycles(SETTLE)
    e.checks.expect("epoch after the commit", 2, epoch)
    dut._log.info("%d scrub slots while the commit ran, %d frames", during, traffic.sent)
    e.checks.expect("commit with the engine idle: load cycle known", True, load["pulse"] is not None)
    load_report(e, load)
    await check_model_counts(e, "scrub slots at interval 2 before, during and after a commit load")

    # the loaded bank holds every shadow word corrected
    loaded_wrong, propagated, damaged = [], 0, 0
    for stage in range(2):
        for word in range(256):
            bank = e.backdoor.read(ACTION, stage, 1, word)
            shadow = clean[(stage, 0, word)]
            if bank == shadow_flipped.get((stage, word)):
                propagated += 1
            elif bank != shadow:
                loaded_wrong.append((stage, word))
            for copy, want in ((0, shadow), (1, shadow), (2, clean[(stage, 2, word)])):
                damaged += e.backdoor.read(ACTION, stage, copy, word) != want
    dut._log.info("after the commit: %d damaged copies, %d bank words loaded with the shadow's error",
                  damaged, propagated)
    e.checks.expect("bank words after the load that differ from the shadow word", [], loaded_wrong[:8])
    e.checks.expect("bank words loaded with the shadow's single-bit error", 0, propagated)
    new_epoch = sum(1 for pkt in e.model.packets.values() if pkt.epoch == epoch & 1)
    dut._log.info("%d packets of the new epoch", new_epoch)
    e.checks.expect("packets of the new epoch after the commit", True, new_epoch > 0)
    before = await ecc_counts(e)
    e.checks.expect("ECC_DBE with single-bit errors only", 0, before[1])

    # one further pass without traffic corrects every copy, one event each
    begin = await scrub_index(e)
    await scrub_pass(e, begin, 256, 1)
    left = [(stage, copy, word) for stage in range(2) for copy in range(3) for word in range(256)
            if e.backdoor.read(ACTION, stage, copy, word) != clean[(stage, 0 if copy < 2 else 2, word)]]
    e.checks.expect("damaged action copies after a further pass", [], left[:8])
    after = await ecc_counts(e)
    e.checks.expect("events of the further pass: ECC_SBE, ECC_DBE increase", (damaged, 0),
                    (after[0] - before[0], after[1] - before[1]))
    await check_model_counts(e, "commit load and a further pass")
    e.checks.expect("irq_o with single-bit errors only", 0, await irq_level(e))

    # Errors in the shadow and the loaded bank of every word, double-bit ones in 24 words of
    # each stage. Copy 1 serves the packets until the switch, so its words that they read
    # stay clean.
    e.backdoor.forget()
    await clear_ecc(e)
    width = e.backdoor.width(ACTION)
    planted = []
    for stage in range(2):
        doubles = set(rng.sample(range(8, 256), 24))
        for word in range(256):
            if word in doubles:
                kinds = {0: True, 2: word % 2 == 1}
                if word % 3 == 0:
                    kinds[1] = False
            else:
                kinds = {0: False, 2: False}
                if word % 2 == 0 and word not in used:
                    kinds[1] = False
            planted += [((ACTION, stage, copy, word), dbe) for copy, dbe in kinds.items()]
    for location, dbe in planted:
        await plant(e, location, dbe=dbe, bit=rng.randrange(width))
    doubles_planted = sum(dbe for _, dbe in planted)
    dut._log.info("%d single-bit and %d double-bit errors planted in the action copies",
                  len(planted) - doubles_planted, doubles_planted)

    # A scrub slot in every cycle puts a read of each stage on both edges of the load.
    # The scrubber stops once the last stage has read past the load, because no frame leaves
    # the parser while scrub slots take every cycle, so the old epoch could not drain.
    traffic = Traffic(e, frames, 53)
    cocotb.start_soon(traffic.run())
    await e.harness.cycles(100)
    await e.lgs.write(regs.SCRUB_INTERVAL, 1)
    await e.harness.cycles(40)
    task, load = await timed_commit(e)
    e.checks.expect("third commit with the engine idle: load cycle known", True, load["pulse"] is not None)
    stop = (load["pulse"] or load["written"]) + LOAD_CYCLES + 16 * e.params["NUM_STAGES"] + 40
    await e.harness.cycles(max(stop - e.harness.cycle, 1))
    await e.lgs.write(regs.SCRUB_INTERVAL, 0)
    epoch = await task
    await e.lgs.wait_commit_done()
    traffic.running = False
    await e.scoreboard.drain()
    await e.harness.cycles(SETTLE)
    e.checks.expect("epoch after the third commit", 3, epoch)
    dut._log.info("%d frames during the third commit", traffic.sent)
    edges = load_report(e, load)
    e.checks.expect("scrub reads on offsets 0, 1, 258 and 259 from the load pulse, by stage",
                    [list(LOAD_EDGES)] * e.params["NUM_STAGES"], edges)
    counts = await check_model_counts(e, "single- and double-bit errors in every action word, "
                                         "commit at scrub interval 1")
    e.checks.expect("third commit: both kinds of event counted", True, counts[0] > 0 and counts[1] > 0)

    await restore_planted(e)
    await clear_ecc(e)
    await send_and_drain(e, frames)
    await e.finish()
    e.checks.done()


# exact write-backs against cuckoo searches


def random_keys_avoiding(e, rng, count, damaged):
    keys = []
    while len(keys) < count:
        key = rng.getrandbits(128).to_bytes(16, "little")
        if not any((way, slot) in damaged for way, slot in enumerate(e.backdoor.exact_slots(key))):
            keys.append(key)
    return keys


async def insert_batches(e, stage_keys, data, statuses, size=5):
    """Inserts of (stage, key) pairs, `size` at a time, so that the engine runs them back to back."""
    for first in range(0, len(stage_keys), size):
        descriptors = []
        for stage, key in stage_keys[first:first + size]:
            descriptors += enc.exact_insert(stage, key, setups.ACT_EGRESS, data)
        for rsp in await e.lgs.run(descriptors, batch=3 * size):
            if rsp.opcode == enc.OP_EXACT_INSERT:
                statuses.append((rsp.name, rsp.moves))


@cocotb.test()
async def scrub_write_backs_during_searches(dut):
    """Every slot of a run of each way holds a single-bit error while inserts into a well filled
    table search and move back to back: each pass at interval 1 corrects them all, and installed
    keys that move are never missed."""
    e = await bring_up(dut, 53, [setups.lookup_program])
    rng = random.Random(53)
    maker = FrameMaker(53)
    depth = e.params["EXACT_DEPTH"]
    start = await scrub_index(e)
    run = [(start + offset) % depth for offset in range(16, 64)]
    damaged = {(way, slot) for way in range(4) for slot in run}

    # traffic looks up keys that are installed and may move
    frames = []
    while len(frames) < 8:
        frame = maker.sized(64 + 4 * len(frames))
        key = setups.exact_key(setups.flow_of(frame))
        if not any((way, slot) in damaged for way, slot in enumerate(e.backdoor.exact_slots(key))):
            frames.append(frame)
            for stage in range(2):
                assert (await e.lgs.exact_insert(stage, key, setups.ACT_EGRESS, len(frames)))[0] == enc.ST_OK

    # the stage 0 table filled to about 85 percent of the clean slots; stage 1 is damaged alike
    # and scrubbed beside it without searches
    statuses = []
    fill = random_keys_avoiding(e, rng, 700, damaged)
    await insert_batches(e, [(0, key) for key in fill], 0x77, statuses)
    dut._log.info("fill: %d inserts, %d with moves, statuses %s", len(statuses),
                  sum(1 for _, moves in statuses if moves), sorted({name for name, _ in statuses}))

    traffic = Traffic(e, frames, 53)
    cocotb.start_soon(traffic.run())
    moved = []
    for round_number in range(3):
        start = await scrub_index(e)
        locations = []
        for stage in range(2):
            for way, slot in sorted(damaged):
                locations.append(await plant(e, (EXACT, stage, way, slot), bit=rng.randrange(169)))
        await clear_ecc(e)

        more = random_keys_avoiding(e, rng, 30, damaged)
        during = []
        task = cocotb.start_soon(insert_batches(e, [(0, key) for key in more], 0x78, during))
        await e.harness.cycles(60)
        first = e.harness.cycle
        issued = await scrub_pass(e, start, depth, 1)
        in_pass = list(during)
        await task
        moved += [moves for _, moves in in_pass if moves]
        dut._log.info("round %d: %d scrub slots, %d inserts in the pass, moves %s", round_number, issued,
                      len(in_pass), [moves for _, moves in in_pass])

        seen = [slot.index for slot in scrub_slots_since(e, first)]
        e.checks.expect(f"round {round_number}: scrub indices skipped or repeated", [],
                        [(a, b) for a, b in zip(seen, seen[1:]) if (b - a) % SCRUB_WRAP != 1][:8])
        left = sorted(loc for loc in locations if e.backdoor.read(*loc) != e.backdoor.original(loc))
        e.checks.expect(f"round {round_number}: single-bit errors left after one pass against searches", [],
                        left[:8])
        await check_counts(e, f"round {round_number}: {len(locations)} single-bit errors in runs of every way",
                           len(locations), 0)
        e.backdoor.forget()

    traffic.running = False
    await e.scoreboard.drain()
    await e.harness.cycles(SETTLE)
    dut._log.info("%d inserts with moves during the passes, %d frames", len(moved), traffic.sent)
    e.checks.expect("inserts with moves while the passes ran", True, len(moved) > 0)
    await e.finish()
    e.checks.done()


# packet reads against the write-back of a scrub correction

WRITE_BACK_WORD = 40
WRITE_BACK_PORT = 2
WRITE_BACK_QUEUE = 5
WRITE_BACK_STAGES = 2
WRITE_BACK_INTERVAL = 16
WRITE_BACK_LEAD = 24
# a stage writes a scrub correction back in t+9, two cycles after its read in t+7
SCRUB_WRITE_BACK = 2
# packet reads against the scrub read of the same word: t+9, then t+8, t+10 and one ahead of it
WRITE_BACK_TARGETS = (SCRUB_WRITE_BACK, 1, 3, -1)
WRITE_BACK_ATTEMPTS = 3
FIRST_DELTA = -40


def write_back_program(fw, stages):
    """Every packet misses and runs word 40: stage 0 sets the egress port, stage 1 the queue."""
    fw.action_word(0, WRITE_BACK_WORD, S.action_word(
        [S.op(S.ALU_SET, P.B(P.B_EGRESS_PORT), src_kind=S.SRC_ACTION_DATA)]))
    fw.stage_policy(0, default_action=WRITE_BACK_WORD, default_data=WRITE_BACK_PORT)
    fw.action_word(1, WRITE_BACK_WORD, S.action_word(
        [S.op(S.ALU_SET, P.B(P.B_EGRESS_QUEUE), width=4, src_kind=S.SRC_ACTION_DATA)]))
    fw.stage_policy(1, default_action=WRITE_BACK_WORD, default_data=WRITE_BACK_QUEUE)


class WordWatch:
    """Cycles in which watched RAM words change, sampled between clock edges."""

    def __init__(self, e, locations):
        self.e = e
        self.changes = {location: [] for location in locations}
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        backdoor, harness = self.e.backdoor, self.e.harness
        last = {location: backdoor.read(*location) for location in self.changes}
        while self.running:
            await FallingEdge(self.e.dut.clk)
            await ReadOnly()
            for location, changes in self.changes.items():
                word = backdoor.read(*location)
                if word != last[location]:
                    changes.append((harness.cycle, word))
                    last[location] = word


async def write_back_round(e, frame, delta, label):
    """One scrub correction of word 40 in the packets' bank of both stages and one packet sent
    `delta` cycles after the request of that scrub slot is due.

    Returns the cycles from the scrub read of word 40 to the packet's read, placed from the two
    slots at the parser output, and whether the packet read every stage's copy in the cycle of
    its write-back as the RAM arrays showed it, or None without exactly one slot of each.
    """
    copy = 1 + (e.model.epoch & 1)
    start = await scrub_index(e)
    await scrub_pass(e, start, (WRITE_BACK_WORD - WRITE_BACK_LEAD - start) % 256 or 256, 1)
    first = await scrub_index(e)
    ahead = (WRITE_BACK_WORD - first) % 256
    assert 4 <= ahead <= WRITE_BACK_LEAD, f"{label}: scrub index {first} is {ahead} words before word 40"

    # a flip of opcode bit 0 of slot 0 makes the raw stored word a no-op, which the egress would show
    locations = [(ACTION, stage, copy, WRITE_BACK_WORD) for stage in range(WRITE_BACK_STAGES)]
    for location in locations:
        await plant(e, location, bit=0)
    await clear_ecc(e)
    errors = len(e.scoreboard.errors)
    packets = len(e.model.packets)
    egress = [len(sink.frames) for sink in e.sinks]
    watch = WordWatch(e, locations)

    await e.lgs.write(regs.SCRUB_INTERVAL, WRITE_BACK_INTERVAL)
    origin = e.harness.cycle
    await e.harness.cycles(max(1, WRITE_BACK_INTERVAL * (ahead + 1) + delta))
    e.sources[0].send(mac.good(frame))
    while (await scrub_index(e) - first) % SCRUB_WRAP <= ahead:
        await e.harness.cycles(WRITE_BACK_INTERVAL)
    await e.lgs.write(regs.SCRUB_INTERVAL, 0)
    await e.scoreboard.drain()
    await e.harness.cycles(16 * e.params["NUM_STAGES"] + 40)
    watch.running = False

    scrub = [slot for slot in scrub_slots_since(e, origin) if slot.index == (first + ahead) % SCRUB_WRAP]
    sent = [slot for slot in e.monitor.slots if slot.kind in FRAME_SLOTS and slot.cycle >= origin]
    e.checks.expect(f"{label}: scrub slots of word 40, packet slots", (1, 1), (len(scrub), len(sent)))
    if len(scrub) != 1 or len(sent) != 1:
        e.backdoor.forget()
        return None
    scrub, sent = scrub[0], sent[0]
    e.checks.expect(f"{label}: packet slot after the scrub slot, monitor cycles against ts_pipe",
                    sent.ts_pipe - scrub.ts_pipe, sent.cycle - scrub.cycle)

    # Stage k takes a slot 16k cycles after the parser output, so its reads and its write-back
    # follow from the monitor's cycles. A write in cycle c shows in the RAM array from the
    # falling edge of c+1.
    stages = e.model.stages[:WRITE_BACK_STAGES]
    scrub_reads = [stage.action_read(scrub.cycle) for stage in stages]
    reads = [stage.action_read(sent.cycle) for stage in stages]
    offset = reads[0] - scrub_reads[0]
    written = [[(cycle - 1, word) for cycle, word in watch.changes[location]] for location in locations]
    e.checks.expect(f"{label}: write-backs of word 40 by stage, cycle and word, seen in the RAM arrays",
                    [[(read + SCRUB_WRITE_BACK, e.backdoor.original(location))]
                     for read, location in zip(scrub_reads, locations)], written)
    collided = all(len(writes) == 1 and writes[0][0] == read for writes, read in zip(written, reads))
    e.dut._log.info("%s: sent %d cycles after the scrub request was due, packet reads %s and "
                    "write-backs %s by stage, %d cycles after the scrub reads %s", label, delta,
                    reads, [[cycle for cycle, _ in writes] for writes in written], offset, scrub_reads)

    # one scrub read of the damaged copy in each stage, and one more for every packet read
    # that meets the stored word, up to t+9 of the scrub slot
    stimulus = f"{label}, packet read {offset} cycles after the scrub read"
    stored = sum(1 for read, scrub_read in zip(reads, scrub_reads) if read <= scrub_read + SCRUB_WRITE_BACK)
    await check_counts(e, stimulus, len(locations) + stored, 0)
    await check_model_counts(e, stimulus)
    e.checks.expect(f"{stimulus}: IRQ_STATUS.ECC_DBE", 0,
                    await e.lgs.read(regs.IRQ_STATUS) & regs.IRQ_ECC_DBE)
    e.checks.expect(f"{label}: damaged copies after the correction", [], e.backdoor.damaged())

    out = [item for sink, count in zip(e.sinks, egress) for item in sink.frames[count:]]
    e.checks.expect(f"{label}: egress lane, port and queue of the packet and its ts_ingress",
                    [(0, WRITE_BACK_PORT, WRITE_BACK_QUEUE, sent.ts_ingress)],
                    [(item.lane, item.user["egress_port"], item.user["queue"], item.user["ts_ingress"])
                     for item in out])
    pkt = e.model.packets[max(e.model.packets)]
    e.checks.expect(f"{label}: model packets, egress port and queue",
                    (packets + 1, WRITE_BACK_PORT, WRITE_BACK_QUEUE),
                    (len(e.model.packets), pkt.egress.tuser.egress_port, pkt.egress.tuser.queue))
    e.checks.expect(f"{label}: scoreboard mismatches of the packet", [], e.scoreboard.errors[errors:])
    e.backdoor.forget()
    return offset, collided


@cocotb.test()
async def action_read_in_scrub_write_back(dut):
    """A packet reads a damaged action word in the cycle in which a scrub slot writes its
    correction back: it decodes the stored word and reports the error again. The send is moved
    until that read meets the write-back that the RAM arrays show, and further rounds read in
    t+8 and t+10 of the scrub slot and ahead of its read."""
    e = await bring_up(dut, 54, [write_back_program])
    maker = FrameMaker(54)
    frame = maker.sized(64)
    copy = 1 + (e.model.epoch & 1)
    op = S.op(S.ALU_SET, P.B(P.B_EGRESS_PORT), src_kind=S.SRC_ACTION_DATA)
    stored = e.backdoor.read(ACTION, 0, copy, WRITE_BACK_WORD)
    assert stored & ((1 << S.OP_BITS) - 1) == op, "slot 0 of the action word is not in the low bits of the RAM word"

    # the first round finds the distance between a send and the packet's read
    result = await write_back_round(e, frame, FIRST_DELTA, "first round")
    assert result is not None, "first round: no packet and scrub slot pair"
    offset, collided = result
    lag = offset - FIRST_DELTA
    met = {offset: collided}

    def reached(target):
        return target in met or target < 0 and min(met) < 0

    for target in WRITE_BACK_TARGETS:
        for attempt in range(WRITE_BACK_ATTEMPTS):
            if reached(target):
                break
            delta = target - lag
            result = await write_back_round(e, frame, delta, f"target {target}, attempt {attempt}")
            if result is None:
                break
            offset, collided = result
            met[offset] = met.get(offset, False) or collided
            lag = offset - delta
    dut._log.info("packet reads against the scrub read met, with a read in the write-back cycle "
                  "of every stage: %s", sorted(met.items()))
    e.checks.expect("packet read in the write-back cycle of both stages (t+9 of the scrub slot)",
                    True, met.get(SCRUB_WRITE_BACK, False))
    e.checks.expect("packet reads in t+8 and t+10 of the scrub slot and ahead of its read met",
                    (True, True, True), (1 in met, 3 in met, min(met) < 0))
    await e.finish()
    e.checks.done()
