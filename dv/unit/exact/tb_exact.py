"""cocotb tests of lgs_exact against the model of its format document."""

import collections
import os
import random
import statistics

import cocotb

from exact_bench import ExactBench
from exact_model import (
    CODE_W,
    NUM_WAYS,
    ST_BAD_OPCODE,
    ST_DUP,
    ST_ECC_ERROR,
    ST_FULL,
    ST_LOCKED,
    ST_MISSING,
    ST_OK,
    STASH_ENTRIES,
    VALID_BIT,
    is_codeword,
    key_for_slots,
)

DEPTH = int(os.environ.get("EXACT_DEPTH", "1024"))
SEED = 0x5EED + DEPTH
TABLE = NUM_WAYS * DEPTH
UNIT_EXACT = 0


def rand_action(rng):
    return rng.getrandbits(8), rng.getrandbits(32)


async def bench_up(dut, salt):
    bench = ExactBench(dut, DEPTH, SEED + salt)
    await bench.start()
    return bench


async def fill(bench, count, rng):
    """Insert fresh random keys until the model holds count keys."""
    while len(bench.model.keys) < count:
        key = rng.getrandbits(128)
        req = await bench.insert(key, *rand_action(rng))
        assert req.status == ST_OK, f"insert at {len(bench.model.keys)} keys gave {req.status}"
    bench.check()


def full_candidates(bench, key, where_of):
    """The candidates of key, when all four hold keys, as (way, slot, key)."""
    slots = bench.model.slots(key)
    out = []
    for w, s in enumerate(slots):
        occupant = where_of.get((w, s))
        if occupant is None:
            return None
        out.append((w, s, occupant))
    return out


def inverse(where):
    return {loc: key for key, loc in where.items() if loc != "stash"}


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def fill_to_full(dut):
    """Random inserts to 90% and on to the first FULL, with lookups every cycle."""
    bench = await bench_up(dut, 1)
    bench.scrub_every = 37
    rng = random.Random(SEED)
    target = (TABLE * 9) // 10
    first_full = None
    inserts = 0
    while first_full is None:
        key = rng.getrandbits(128)
        action, data = rand_action(rng)
        req = await bench.insert(key, action, data)
        inserts += 1
        if req.status == ST_FULL:
            first_full = len(bench.model.keys)
            assert len(bench.stash()) == STASH_ENTRIES, "FULL with a free stash entry"
        else:
            assert req.status == ST_OK
        if len(bench.model.keys) == target:
            bench.check()
            latency_90 = bench.max_latency
            stash_90 = len(bench.stash())
            dut._log.info(
                "90%% load (%d keys): max insert latency %d cycles, stash %d, moves %s",
                target, latency_90, stash_90, dict(sorted(bench.moves.items())))
        if inserts > 2 * TABLE:
            raise AssertionError("no FULL before twice the table size")
    bench.check()
    where = await bench.check_structure()
    in_stash = sum(1 for loc in where.values() if loc == "stash")
    dut._log.info(
        "first FULL after %d keys: load %.1f%% of %d slots (%d in the stash), "
        "max insert latency %d cycles, moves %s, %d lookups of which %d on moving keys",
        first_full, 100.0 * (first_full - in_stash) / TABLE, TABLE, in_stash, bench.max_latency,
        dict(sorted(bench.moves.items())), bench.lookup_count, bench.hot_lookups)
    assert latency_90 <= 64
    assert bench.hot_lookups > 0
    assert not bench.events, f"ecc events on a clean table: {bench.events[:4]}"

    # stash keys: duplicate, delete, reinsert
    stash_keys = [e["key"] for e in bench.stash()]
    req = await bench.insert(stash_keys[0], 1, 2)
    assert req.status == ST_DUP
    req = await bench.delete(stash_keys[0])
    assert req.status == ST_OK
    req = await bench.insert(stash_keys[0], 3, 4)
    assert req.status == ST_OK
    bench.check()
    await bench.check_structure()

    # delete half, check, reinsert with new contents
    keys = list(bench.model.keys)
    rng.shuffle(keys)
    gone = keys[: len(keys) // 2]
    for key in gone:
        req = await bench.delete(key)
        assert req.status == ST_OK
    for key in gone[:50]:
        req = await bench.delete(key)
        assert req.status == ST_MISSING
    await bench.check_structure()
    for key in gone:
        if len(bench.model.keys) >= target - STASH_ENTRIES:
            break
        req = await bench.insert(key, *rand_action(rng))
        assert req.status == ST_OK
    await bench.cycles(20)
    bench.check()
    await bench.check_structure()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def status_codes(dut):
    """DUP, MISSING, LOCKED, seeds and unknown operations."""
    bench = await bench_up(dut, 2)
    rng = random.Random(SEED + 2)
    assert int(dut.seed_a_o.value) == 0 and int(dut.seed_b_o.value) == 0

    keys = [rng.getrandbits(128) for _ in range(40)]
    for key in keys:
        req = await bench.insert(key, *rand_action(rng))
        assert req.status == ST_OK and req.moves == 0
        assert req.latency == 7, f"empty-slot insert took {req.latency} cycles"
    for key in keys[:10]:
        req = await bench.insert(key, 0, 0)
        assert req.status == ST_DUP and req.moves == 0
        assert req.latency == 6
    absent = rng.getrandbits(128)
    req = await bench.delete(absent)
    assert req.status == ST_MISSING and req.latency == 6

    req = await bench.seed(0x12345678, 0x9ABCDEF0)
    assert req.status == ST_LOCKED and req.latency == 1
    assert int(dut.seed_a_o.value) == 0 and int(dut.seed_b_o.value) == 0

    req = await bench.op(3, keys[0])
    assert req.status == ST_BAD_OPCODE and req.latency == 1
    await bench.check_structure()

    # delete then reinsert with new contents
    for key in keys[:20]:
        req = await bench.delete(key)
        assert req.status == ST_OK and req.latency == 7
        req = await bench.delete(key)
        assert req.status == ST_MISSING
    for key in keys[:20]:
        req = await bench.insert(key, 0x5A, 0xC0FFEE)
        assert req.status == ST_OK

    for key in keys:
        req = await bench.delete(key)
        assert req.status == ST_OK
    req = await bench.seed(0x12345678, 0x9ABCDEF0)
    assert req.status == ST_OK
    assert int(dut.seed_a_o.value) == 0x12345678
    assert int(dut.seed_b_o.value) == 0x9ABCDEF0

    # the new seeds place keys and serve lookups
    await fill(bench, (TABLE * 3) // 4, rng)
    await bench.check_structure()
    req = await bench.seed(1, 2)
    assert req.status == ST_LOCKED
    await bench.cycles(20)
    bench.check()


def moved_inserts(bench):
    return sum(n for moves, n in bench.moves.items() if moves)


async def fill_and_look_up(bench, count, rng):
    """Fill with cuckoo moves, then look up every installed key once."""
    before = moved_inserts(bench)
    await fill(bench, count, rng)
    moved = moved_inserts(bench) - before
    bench.dut._log.info(
        "seeds %#x %#x: %d keys, %d inserts with moves, stash %d",
        bench.model.seed_a, bench.model.seed_b, count, moved, len(bench.stash()))
    assert moved > 0, "no insert moved a key"
    for key in bench.key_list():
        await bench.lookup_once(key)
    bench.check()
    await bench.check_structure()


async def empty_table(bench):
    for key in list(bench.model.keys):
        req = await bench.delete(key)
        assert req.status == ST_OK
    assert bench.stash() == []


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def seeded_moves(dut):
    """Victim hashes follow written seeds, including an explicit zero."""
    bench = await bench_up(dut, 7)
    rng = random.Random(SEED + 7)
    count = (TABLE * 3) // 4

    # nonzero seeds
    seed_a, seed_b = rng.getrandbits(32) | 1, rng.getrandbits(32) | 1
    req = await bench.seed(seed_a, seed_b)
    assert req.status == ST_OK
    assert int(dut.seed_a_o.value) == seed_a and int(dut.seed_b_o.value) == seed_b
    await fill_and_look_up(bench, count, rng)
    await empty_table(bench)

    # zero written back
    req = await bench.seed(0, 0)
    assert req.status == ST_OK
    assert int(dut.seed_a_o.value) == 0 and int(dut.seed_b_o.value) == 0
    await fill_and_look_up(bench, count, rng)
    await empty_table(bench)

    # one seed only
    req = await bench.seed(0, seed_b)
    assert req.status == ST_OK
    await fill_and_look_up(bench, count, rng)
    await bench.cycles(20)
    bench.check()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def stash_keys(dut):
    """Keys held in the stash are found by insert, delete and lookup."""
    bench = await bench_up(dut, 8)
    rng = random.Random(SEED + 8)
    while len(bench.stash()) < 3:
        req = await bench.insert(rng.getrandbits(128), *rand_action(rng))
        assert req.status == ST_OK, f"insert at {len(bench.model.keys)} keys gave {req.status}"
    bench.check()
    await bench.check_structure()
    held = [e["key"] for e in bench.stash()]
    placed = [k for k in bench.key_list() if k not in held][:3]

    # duplicates of stash and table keys
    for key in held + placed:
        req = await bench.insert(key, 0xA5, 0x5A5A5A5A)
        assert req.status == ST_DUP, f"key {key:#x} gave {req.status}"
    assert sorted(e["key"] for e in bench.stash()) == sorted(held)

    # delete from the stash
    for key in held:
        req = await bench.delete(key)
        assert req.status == ST_OK, f"key {key:#x} gave {req.status}"
        assert key not in [e["key"] for e in bench.stash()]
        await bench.lookup_once(key)
        req = await bench.delete(key)
        assert req.status == ST_MISSING
    bench.check()
    await bench.check_structure()

    # reinsert with new contents
    for key in held:
        req = await bench.insert(key, 0x3C, key & 0xFFFFFFFF)
        assert req.status == ST_OK
        await bench.lookup_once(key)
        req = await bench.insert(key, 0, 0)
        assert req.status == ST_DUP
    await bench.cycles(20)
    bench.check()
    await bench.check_structure()

    # the entry count follows deletes from the stash, so an emptied table takes seeds
    for key in bench.key_list():
        req = await bench.delete(key)
        assert req.status == ST_OK, f"key {key:#x} gave {req.status}"
    await bench.cycles(20)
    req = await bench.seed(0x0BADCAFE, 0x600DF00D)
    assert req.status == ST_OK, f"seed write on an empty table gave {req.status}"


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def victim_double_error(dut):
    """An uncorrectable victim aborts the insert with nothing written."""
    bench = await bench_up(dut, 3)
    rng = random.Random(SEED + 3)
    await fill(bench, (TABLE * 85) // 100, rng)
    where = await bench.check_structure()
    occupied = inverse(where)

    # a new key whose candidates and all their other slots are taken, so that
    # the search must read keys from the second level
    chosen = None
    for _ in range(200000):
        key = rng.getrandbits(128)
        cands = full_candidates(bench, key, occupied)
        if cands is None:
            continue
        cand_slots = {(w, s) for w, s, _ in cands}
        second = set()
        ok = True
        for w, s, occupant in cands:
            for v, slot in enumerate(bench.model.slots(occupant)):
                if v == w:
                    continue
                if (v, slot) not in occupied or (v, slot) in cand_slots:
                    ok = False
                second.add((v, slot))
        if ok:
            chosen = (key, second)
            break
    assert chosen is not None, "no key needs a second-level search"
    key, second = chosen

    # uncorrectable errors in every possible second-level victim
    bench.lookups_on = False
    await bench.drain()
    for w, s in second:
        await bench.flip(w, s, [60, 61])
    bench.corrupt = {loc: "dbe" for loc in second}
    bench.placement = where
    bench.lookups_on = True
    before = bench.snapshot()
    first_event = len(bench.events)
    req = await bench.insert(key, 7, 0x2A)
    assert req.status == ST_ECC_ERROR, f"status {req.status}"
    assert req.moves == 0
    await bench.cycles(3)
    after = bench.snapshot()
    changed = [(w, i) for w in range(NUM_WAYS) for i in range(DEPTH) if before[0][w][i] != after[0][w][i]]
    assert not changed and before[1] == after[1], f"the aborted insert changed {changed}"
    dbe_events = [e for e in bench.events[first_event:] if e[1] == 1]
    assert any(((e[3] >> 12) & 3, e[3] & 0xFFF) in second for e in dbe_events), "no dbe event"
    await bench.cycles(10)
    bench.check()

    # a lookup of a corrupted key sees the error, not a miss or a hit
    loc = next(iter(second))
    victim = occupied[loc]
    bad = {w << 12 | s for w, s in enumerate(bench.model.slots(victim)) if (w, s) in second}
    events = await bench.lookup_once(victim)
    bench.check()
    assert sorted(e[3] for e in events if e[1] == 1) == sorted(bad), events

    # repaired, the same insert goes through
    bench.lookups_on = False
    await bench.drain()
    for w, s in second:
        await bench.flip(w, s, [60, 61])
    bench.corrupt = {}
    bench.lookups_on = True
    req = await bench.insert(key, 7, 0x2A)
    assert req.status == ST_OK
    assert 2 <= req.moves <= 8, f"moves {req.moves}"
    bench.check()
    await bench.check_structure()

    # an uncorrectable candidate aborts as well, and delete reports it
    where = await bench.check_structure()
    occupied = inverse(where)
    for _ in range(100000):
        key = rng.getrandbits(128)
        cands = full_candidates(bench, key, occupied)
        if cands is not None:
            break
    w, s, occupant = cands[1]
    bench.lookups_on = False
    await bench.drain()
    await bench.flip(w, s, [VALID_BIT - 3, 5])
    bench.corrupt = {(w, s): "dbe"}
    bench.placement = where
    before = bench.snapshot()

    # with lookups off only the engine reads the damaged candidate
    first_event = len(bench.events)
    req = await bench.insert(key, 1, 1)
    assert req.status == ST_ECC_ERROR
    await bench.cycles(4)
    dbe_events = [e for e in bench.events[first_event:] if e[1] == 1]
    assert any(((e[3] >> 12) & 3, e[3] & 0xFFF) == (w, s) for e in dbe_events), "no dbe event for the candidate"
    bench.lookups_on = True
    req = await bench.delete(occupant)
    assert req.status == ST_ECC_ERROR
    req = await bench.insert(occupant, 1, 1)
    assert req.status == ST_ECC_ERROR
    assert bench.snapshot() == before
    bench.lookups_on = False
    await bench.drain()
    await bench.flip(w, s, [VALID_BIT - 3, 5])
    bench.corrupt = {}
    bench.lookups_on = True
    req = await bench.delete(occupant)
    assert req.status == ST_OK
    await bench.cycles(10)
    bench.check()
    await bench.check_structure()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def single_error_and_scrub(dut):
    """Corrected on lookup, written back by a scrub step, one event per damaged read."""
    bench = await bench_up(dut, 4)
    rng = random.Random(SEED + 4)
    await fill(bench, 200, rng)
    bench.lookups_on = False
    await bench.drain()
    where = await bench.check_structure()
    placed = [(k, loc) for k, loc in where.items() if loc != "stash"]
    key, (w, s) = placed[0]
    clean = bench.mem_read(w, s)

    await bench.flip(w, s, [45])
    bench.corrupt = {(w, s): "sbe"}
    bench.placement = where
    events = await bench.lookup_once(key)
    bench.check()
    assert [(e[1], e[2], e[3], e[4]) for e in events] == [(0, UNIT_EXACT, w << 12 | s, w)], events
    assert bench.mem_read(w, s) != clean, "a lookup must not write"

    first_event = len(bench.events)
    await bench.scrub_step(s + 3 * DEPTH)
    assert bench.mem_read(w, s) == clean, "scrub did not write back"
    scrub_events = [(e[1], e[3], e[4]) for e in bench.events[first_event:]]
    assert scrub_events == [(0, w << 12 | s, w)], scrub_events
    bench.corrupt = {}
    events = await bench.lookup_once(key)
    assert not events, events

    # two ways of one slot index, reported together
    slot = s
    for way in (0, 2):
        await bench.flip(way, slot, [CODE_W - 1 - way])
    before = [bench.mem_read(way, slot) for way in range(NUM_WAYS)]
    first_event = len(bench.events)
    await bench.scrub_step(slot)
    got = [(e[0], e[3], e[4]) for e in bench.events[first_event:]]
    assert [g[1:] for g in got] == [(0 << 12 | slot, 0), (2 << 12 | slot, 2)], got
    assert got[0][0] == got[1][0], got
    for way in (0, 2):
        assert bench.mem_read(way, slot) == before[way] ^ (1 << (CODE_W - 1 - way))

    # a scrub step with four corrected ways leaves an insert alone
    slot = placed[2][1][1]
    for way in range(NUM_WAYS):
        await bench.flip(way, slot, [CODE_W - 1])
    bench.scrub = slot
    first_event = len(bench.events)
    req = await bench.insert(rng.getrandbits(128), 1, 2)
    assert req.status == ST_OK
    assert req.latency == 7 and req.moves == 0, f"insert beside a scrub took {req.latency} cycles"
    await bench.cycles(4)
    got = [(e[1], e[3], e[4]) for e in bench.events[first_event:] if e[4] < NUM_WAYS]
    assert got == [(0, way << 12 | slot, way) for way in range(NUM_WAYS)], got
    assert all(is_codeword(bench.mem_read(way, slot)) for way in range(NUM_WAYS))

    # an uncorrectable word is reported and left alone
    key, (w, s) = placed[1]
    await bench.flip(w, s, [1, 2])
    word = bench.mem_read(w, s)
    first_event = len(bench.events)
    await bench.scrub_step(s)
    assert [(e[1], e[3], e[4]) for e in bench.events[first_event:]] == [(1, w << 12 | s, w)]
    assert bench.mem_read(w, s) == word
    await bench.flip(w, s, [1, 2])
    await bench.cycles(10)
    bench.check()
    await bench.check_structure()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def sweep_after_reset(dut):
    """Random RAM contents and a reset in mid-insert are swept to empty."""
    bench = await bench_up(dut, 5)
    rng = random.Random(SEED + 5)
    assert bench.sweep_cycles <= DEPTH + 2, f"sweep took {bench.sweep_cycles} cycles"
    await fill(bench, TABLE // 2, rng)

    # reset while an insert is in flight, with random words everywhere
    old = list(bench.model.keys)
    pending = cocotb.start_soon(bench.insert(rng.getrandbits(128), 1, 1))
    await bench.cycles(9)
    for w in range(NUM_WAYS):
        for i in range(DEPTH):
            bench.mem_write(w, i, rng.getrandbits(CODE_W) | (1 << VALID_BIT))
    cycles = await bench.reset()
    await pending
    assert cycles <= DEPTH + 2, f"sweep took {cycles} cycles"
    for w in range(NUM_WAYS):
        for i in range(DEPTH):
            assert bench.mem_read(w, i) == 0, f"way {w} slot {i} not swept"
    assert bench.stash() == []
    assert int(dut.seed_a_o.value) == 0

    # a request in the first cycle after the sweep, and lookups of old keys
    req = await bench.insert(old[0], 9, 9)
    assert req.status == ST_OK and req.latency == 7
    for key in old[1:200]:
        events = await bench.lookup_once(key)
        assert not events
    await fill(bench, 500, rng)
    await bench.cycles(10)
    bench.check()
    await bench.check_structure()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def crowded_slots(dut):
    """Keys built to share a few slots, so that searches meet their own path."""
    bench = await bench_up(dut, 6)
    rng = random.Random(SEED + 6)
    region = [rng.sample(range(DEPTH), 3) for _ in range(NUM_WAYS)]
    pool = [key_for_slots([rng.choice(region[w]) for w in range(NUM_WAYS)], DEPTH, rng)
            for _ in range(40)]
    results = collections.Counter()
    for step in range(800):
        key = rng.choice(pool)
        if rng.random() < 0.65:
            req = await bench.insert(key, *rand_action(rng))
            results[("insert", req.status, req.moves > 0)] += 1
        else:
            req = await bench.delete(key)
            results[("delete", req.status)] += 1
        if step % 50 == 0:
            await bench.check_structure()
    await bench.cycles(10)
    bench.check()
    await bench.check_structure()
    dut._log.info("crowded slots: %s", dict(results))
    assert results[("insert", ST_FULL, False)] > 0
    assert sum(n for k, n in results.items() if k[0] == "insert" and k[2]) > 20


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def ecc_event_ports(dut):
    """Every read of a damaged word is one event, lookup and engine reads in the same cycle."""
    bench = await bench_up(dut, 9)
    rng = random.Random(SEED + 9)
    await fill(bench, 300, rng)
    bench.lookups_on = False
    await bench.drain()
    where = await bench.check_structure()
    key, (w, s) = next((k, loc) for k, loc in where.items() if loc != "stash")
    await bench.flip(w, s, [17])
    bench.corrupt = {(w, s): "sbe"}
    bench.placement = where

    # the key is looked up in every cycle while the engine reads its slots
    bench.focus = [key]
    bench.focus_rate = 1.0
    first_event = len(bench.events)
    looked = bench.presented[key]
    bench.lookups_on = True
    for _ in range(3):
        req = await bench.insert(key, 1, 1)
        assert req.status == ST_DUP
    await bench.cycles(5)
    bench.lookups_on = False
    await bench.drain()
    looked = bench.presented[key] - looked
    events = bench.events[first_event:]
    bench.check()

    index = w << 12 | s
    assert all((e[1], e[2], e[3]) == (0, UNIT_EXACT, index) for e in events), events
    lookup_cycles = [e[0] for e in events if e[4] == w]
    engine_cycles = [e[0] for e in events if e[4] == NUM_WAYS + w]
    assert len(lookup_cycles) == looked, f"{len(lookup_cycles)} lookup events for {looked} lookups"
    assert len(engine_cycles) == 3, f"{len(engine_cycles)} engine events for 3 candidate reads"
    assert set(engine_cycles) <= set(lookup_cycles), "an engine event without the lookup event beside it"
    dut._log.info("%d lookups and 3 engine reads of a damaged word gave %d events",
                  looked, len(events))

    # a delete rewrites the slot, which ends the events
    req = await bench.delete(key)
    assert req.status == ST_OK
    bench.corrupt = {}
    assert is_codeword(bench.mem_read(w, s))
    events = await bench.lookup_once(key)
    assert not events, events


async def scrub_pass_with_commands(bench, rng, insert_share):
    """Scrub slots in every cycle for one pass, with table commands back to back."""
    start = bench.cycle
    bench.scrub_next = rng.randrange(1 << 14)
    installed = list(bench.key_list())
    rng.shuffle(installed)
    ops = 0
    while bench.cycle - start < DEPTH + 8:
        batch = []
        for _ in range(16):
            if installed and rng.random() >= insert_share:
                batch.append(bench.op(1, installed.pop()))
            else:
                batch.append(bench.op(0, rng.getrandbits(128), *rand_action(rng)))
        tasks = [cocotb.start_soon(b) for b in batch]
        for t in tasks:
            req = await t
            assert req.status in (ST_OK, ST_FULL), f"status {req.status}"
        ops += len(batch)
    bench.scrub_next = None
    await bench.cycles(8)
    return ops


@cocotb.test(timeout_time=800, timeout_unit="ms")
async def scrub_every_cycle(dut):
    """Scrub slots in every cycle over a damaged way and damaged runs, beside inserts with moves."""
    bench = await bench_up(dut, 10)
    rng = random.Random(SEED + 10)
    await fill(bench, (TABLE * 9) // 10, rng)
    bench.lookups_on = False
    await bench.drain()
    bench.max_latency = 0
    moved = moved_inserts(bench)
    rounds = max(2, 4096 // TABLE)
    for damaged_way in range(rounds):
        # every word of one way, and the same run of neighbouring slots in the
        # other ways, so that corrections arrive in every way in every cycle of
        # an eighth of the pass
        planted = {(damaged_way, s) for s in range(DEPTH)}
        run = rng.randrange(DEPTH - DEPTH // 8)
        for w in range(NUM_WAYS):
            planted |= {(w, s) for s in range(run, run + DEPTH // 8)}
            planted |= {(w, s) for s in rng.sample(range(DEPTH), DEPTH // 32)}
        for w, s in sorted(planted):
            await bench.flip(w, s, [rng.randrange(CODE_W)])
        first_event = len(bench.events)
        first_repair = len(bench.repair_events)
        deferred = bench.deferred
        bench.engine_writes = {}
        bench.watch_writes = True

        ops = await scrub_pass_with_commands(bench, rng, 0.7)
        await bench.repaired_all()
        bench.watch_writes = False
        bench.check()
        await bench.check_structure()

        # every planted error corrected, and counted unless the engine rewrote the word
        left = [(w, s) for w in range(NUM_WAYS) for s in range(DEPTH)
                if not is_codeword(bench.mem_read(w, s))]
        assert not left, f"{len(left)} words still damaged: {left[:8]}"
        events = bench.events[first_event:]
        seen = {((e[3] >> 12) & 3, e[3] & 0xFFF) for e in events}
        assert all(e[1] == 0 for e in events), "double-bit event from single-bit damage"
        assert seen <= planted, f"events at {sorted(seen - planted)[:8]}"
        uncounted = sorted(planted - seen - set(bench.engine_writes))
        assert not uncounted, f"{len(uncounted)} planted errors without an event: {uncounted[:8]}"

        # every correction reported once, by its scrub read or, when deferred,
        # by its repair write; the engine's own reads report apart
        corrected = collections.Counter(
            ((e[3] >> 12) & 3, e[3] & 0xFFF) for e in events if e[4] < NUM_WAYS)
        corrected.update(bench.repair_events[first_repair:])
        twice = sorted(loc for loc, n in corrected.items() if n > 1)
        assert not twice, f"{len(twice)} corrections reported twice: {twice[:8]}"
        missing = sorted(planted - set(corrected) - set(bench.engine_writes))
        assert not missing, f"{len(missing)} corrections not reported: {missing[:8]}"
        assert set(corrected) <= planted
        dut._log.info(
            "%d planted errors, %d commands in one pass, %d events, %d corrections met the "
            "engine, %d words rewritten by the engine, max insert latency %d cycles",
            len(planted), ops, len(events), bench.deferred - deferred,
            len(planted & set(bench.engine_writes)), bench.max_latency)
        assert bench.deferred > deferred, "no correction met an engine access"
    assert moved_inserts(bench) > moved, "no insert moved a key"
    assert bench.repaired > 0
    assert bench.max_latency <= 64, f"an insert took {bench.max_latency} cycles"


async def insert_to_full(bench, rng):
    """Insert fresh random keys up to the first FULL, and return the load before it."""
    while True:
        req = await bench.insert(rng.getrandbits(128), *rand_action(rng))
        if req.status == ST_FULL:
            return len(bench.model.keys)
        assert req.status == ST_OK


# First FULL of fresh fills on this RTL, measured with first_full_spread: runs, mean,
# standard deviation and lowest load, by depth. A refill after deletes must reach
# the mean less four deviations. The refills of the same runs averaged 2.7 (depth
# 256) and 1.1 (depth 1,024) keys below the fresh fills, with deviations of 6.6
# and 14.7 keys.
FRESH_FULL = {
    256: (100, 993.2, 7.7, 965),
    1024: (40, 3903.6, 16.0, 3859),
}


def full_bound():
    _, mean, deviation, _ = FRESH_FULL[DEPTH]
    return int(mean - 4 * deviation)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def stash_drains(dut):
    """After deletes the stash moves back into the ways and the table refills to its load."""
    bench = await bench_up(dut, 11)
    rng = random.Random(SEED + 11)
    bench.focus_stash = True
    bench.focus_rate = 0.7

    full_load = await insert_to_full(bench, rng)
    assert len(bench.stash()) == STASH_ENTRIES
    held = [e["key"] for e in bench.stash()]

    # delete a quarter, keeping the stash keys
    keys = [k for k in bench.key_list() if k not in held]
    rng.shuffle(keys)
    for key in keys[: full_load // 4]:
        req = await bench.delete(key)
        assert req.status == ST_OK
    await bench.quiet()
    where = await bench.check_structure()
    left = [k for k in held if where[k] == "stash"]
    drained = len(held) - len(left)
    seen = {k: bench.presented[k] for k in held}
    dut._log.info("after deleting %d of %d keys, %d of %d stash keys moved into the ways",
                  full_load // 4, full_load, drained, len(held))
    assert not left, f"{len(left)} keys still in the stash"
    assert min(seen.values()) > 0

    # refill to the first FULL again, looking up the keys of the stash as it changes
    looked = collections.Counter(bench.presented)
    bench.stash_seen = set()
    refill_load = await insert_to_full(bench, rng)
    await bench.cycles(10)
    bench.check()
    await bench.check_structure()
    passed = [k for k in bench.stash_seen if bench.presented[k] == looked[k]]
    dut._log.info("%d keys went through the stash during the refill", len(bench.stash_seen))
    assert bench.stash_seen and not passed, f"{len(passed)} stash keys never looked up"
    bound = full_bound()
    dut._log.info("first FULL at %d keys, after the refill at %d keys (bound %d), %d lookups",
                  full_load, refill_load, bound, bench.lookup_count)
    assert full_load >= bound, f"first FULL at {full_load} keys"
    assert refill_load >= bound, f"refill stopped at {refill_load} keys, bound {bound}"
    assert len(bench.stash()) == STASH_ENTRIES
    assert not set(held) & {e["key"] for e in bench.stash()}, "an old stash key came back"


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def drain_double_error(dut):
    """An uncorrectable entry read by a drain leaves the stash key where it is."""
    bench = await bench_up(dut, 12)
    rng = random.Random(SEED + 12)
    while not bench.stash():
        req = await bench.insert(rng.getrandbits(128), *rand_action(rng))
        assert req.status == ST_OK
    where = await bench.check_structure()
    key = bench.stash()[0]["key"]
    cands = list(enumerate(bench.model.slots(key)))
    assert all(where.get(k) != "stash" for k in bench.key_list() if k != key)
    w, s = cands[0]
    victim = inverse(where)[(w, s)]

    # damage a candidate of the stash key, then free a slot elsewhere
    bench.focus = [key, victim]
    await bench.flip(w, s, [0, 1])
    bench.corrupt = {(w, s): "dbe"}
    bench.placement = where
    other = next(k for k, loc in where.items() if loc != "stash" and loc not in cands)
    first_event = len(bench.events)
    before = bench.snapshot()
    req = await bench.delete(other)
    assert req.status == ST_OK
    await bench.quiet()
    after = bench.snapshot()
    changed = [(v, i) for v in range(NUM_WAYS) for i in range(DEPTH) if before[0][v][i] != after[0][v][i]]
    assert changed == [where[other]], f"writes beside the delete: {changed}"
    assert [e["key"] for e in bench.stash()] == [key]
    engine_dbe = [e for e in bench.events[first_event:] if e[4] == NUM_WAYS + w and e[1] == 1]
    assert any(e[3] == (w << 12 | s) for e in engine_dbe), "the drain read gave no event"
    del bench.placement[other]
    await bench.cycles(10)
    bench.check()

    # repaired, the next delete lets the key out of the stash
    bench.lookups_on = False
    await bench.drain()
    await bench.flip(w, s, [0, 1])
    bench.corrupt = {}
    bench.lookups_on = True
    for k in [k for k in bench.key_list() if k not in (key, victim)][:64]:
        req = await bench.delete(k)
        assert req.status == ST_OK
        await bench.quiet()
        if not bench.stash():
            break
    assert not bench.stash(), "the stash key never drained"
    await bench.cycles(10)
    bench.check()
    await bench.check_structure()



SPREAD_RUNS = int(os.environ.get("EXACT_SPREAD_RUNS", "0"))


@cocotb.test(timeout_time=100000, timeout_unit="ms", skip=SPREAD_RUNS == 0)
async def first_full_spread(dut):
    """First FULL of fresh fills and of refills after deleting a quarter, over many seeds.

    It gives the figures of FRESH_FULL and runs when EXACT_SPREAD_RUNS is set.
    """
    bench = await bench_up(dut, 13)
    bench.lookups_on = False
    results = []
    for run in range(SPREAD_RUNS):
        rng = random.Random(SEED * 1000 + run)
        if run:
            await bench.reset()
            bench.lookups_on = False
        full_load = await insert_to_full(bench, rng)
        held = [e["key"] for e in bench.stash()]
        keys = [k for k in bench.key_list() if k not in held]
        rng.shuffle(keys)
        for key in keys[: full_load // 4]:
            req = await bench.delete(key)
            assert req.status == ST_OK
        await bench.quiet()
        assert not bench.stash(), "stash keys left after the deletes"
        refill_load = await insert_to_full(bench, rng)
        results.append((full_load, refill_load))
        dut._log.info("run %d: first FULL %d, refill %d", run, full_load, refill_load)
    bench.check()
    fresh = [r[0] for r in results]
    refill = [r[1] for r in results]
    for name, loads in (("fresh", fresh), ("refill", refill)):
        dut._log.info("%s: runs %d, mean %.1f, deviation %.1f, lowest %d, highest %d", name,
                      len(loads), statistics.mean(loads), statistics.pstdev(loads), min(loads),
                      max(loads))
    differences = [b - a for a, b in results]
    dut._log.info("refill less fresh: mean %.1f, deviation %.1f, lowest %d",
                  statistics.mean(differences), statistics.pstdev(differences), min(differences))
    if FRESH_FULL[DEPTH] is not None:
        assert min(refill) >= full_bound(), f"a refill below {full_bound()}: {sorted(refill)[:4]}"
