import copy
import os
import random

import cocotb

import stage_ref as ref
from stage_bench import (CFG_ACTION, CFG_HASH, CFG_POLICY, CFG_SALU, CFG_XBAR, CTRL, CTRL_CNT_READ,
                         CTRL_METER_CFG, CTRL_METER_READ, CTRL_NOP, CTRL_REG_READ, CTRL_REG_WRITE,
                         CTRL_TCAM_WRITE, OUT_OFFSET, SLOT_CTRL, SLOT_DROP, SLOT_NONE, SLOT_PKT,
                         SLOT_PUNT, SLOT_SCRUB, ST_BAD_OPCODE, ST_ECC_ERROR, ST_OK, TBL_INSERT,
                         TBL_SEED,
                         StageBench, slot_value, split_slot)

SALU_DEPTH = int(os.environ.get("STAGE_SALU_DEPTH", "256"))
TCAM_ENTRIES = int(os.environ.get("STAGE_TCAM_ENTRIES", "16"))
STAGE = int(os.environ.get("STAGE_NUMBER", "0"))
EXACT_DEPTH = int(os.environ.get("STAGE_EXACT_DEPTH", "256"))
COUNTERS = 1024
METERS = 512
RED = 2
TIMEOUT_US = 400
WATCHDOG = 40000

W = lambda i: ref.cnt(2, i)  # noqa: E731
H = lambda i: ref.cnt(1, i)  # noqa: E731
B = lambda i: ref.cnt(0, i)  # noqa: E731

# stateful programs: 0 adds operand 0 to lo and returns the new lo, 1 sets lo
# to operand 1, adds k0 = 1 to hi and returns the old lo
UPD_ADD = 2 | 0 << 3 | 0 << 5 | 0 << 8 | 2 << 10
UPD_SET = 1 | 1 << 3 | 2 << 5 | 2 << 8 | 0 << 10
PROGRAMS = {0: 1 << 64 | UPD_ADD << 146, 1: 1 << 64 | UPD_SET << 146}


class Config:
    def __init__(self):
        self.select = [0] * 64
        self.seed0 = self.seed1 = self.mask = 0
        self.policy = 0
        self.words = {}


class Model:
    """Transaction model of one stage, in pipeline order."""

    def __init__(self):
        self.shadow = Config()
        self.banks = [Config(), Config()]
        self.exact = {}
        self.exact_place = {}
        self.seed_a = self.seed_b = 0
        self.tcam = {}
        self.regs = [{}, {}]
        self.counters = {}
        self.keys = []
        self.sources = {}
        self.word_override = {}
        self.exact_dbe = set()
        # planted ecc errors, "sbe" or "dbe", by ("exact", way, slot), ("action", copy, word),
        # ("salu", array, index), ("cnt", index) or ("mtr", index)
        self.errors = {}
        self.ecc = [0, 0]
        self.dbe_seen = []

    def read(self, where, unit, index, fixes=True):
        """A RAM read: report a planted error, and drop a single-bit one that is written back."""
        err = self.errors.get(where)
        if err is None:
            return None
        self.ecc[err == "dbe"] += 1
        if err == "dbe":
            self.dbe_seen.append((unit, index))
        elif fixes:
            del self.errors[where]
        return err

    def commit(self, bank):
        self.banks[bank] = copy.deepcopy(self.shadow)

    def salu(self, array, prog, index, opnd):
        if self.read(("salu", array, index), ref.ECC_SALU0 + array, index) == "dbe":
            return 0
        old = self.regs[array].get(index, 0)
        lo, hi = old & ref.M32, old >> 32
        if prog == 0:
            new_lo, new_hi, out = (lo + opnd[0]) & ref.M32, hi, (lo + opnd[0]) & ref.M32
        elif prog == 1:
            new_lo, new_hi, out = opnd[1], (hi + 1) & ref.M32, lo
        else:
            raise AssertionError("program not used by the bench")
        self.regs[array][index] = new_hi << 32 | new_lo
        return out

    def packet(self, meta, phv):
        cfg = self.banks[meta["epoch"]]
        key = ref.select_key(phv, cfg.select)
        self.keys.append(key)
        hash0, hash1 = ref.hashes(key, cfg.mask, cfg.seed0, cfg.seed1)
        exact = self.exact.get(ref.exact_key(key))
        dbe = ref.exact_key(key) in self.exact_dbe
        if dbe:
            exact = None
        # the lookup reads the four candidate slots, and a clean hit wins
        slots = ref.exact_slots(key, self.seed_a, self.seed_b, EXACT_DEPTH)
        for way, slot in enumerate(slots):
            err = self.read(("exact", way, slot), ref.ECC_EXACT, slot | way << 12, fixes=False)
            if err == "dbe":
                dbe = True
                if self.exact_place.get(ref.exact_key(key)) == (way, slot):
                    exact = None
        dbe = dbe and exact is None
        tcam = ref.tcam_lookup(self.tcam, ref.tcam_key(key))
        action, data = ref.resolve(cfg.policy, exact, dbe, tcam)
        source = (exact is not None, tcam is not None, dbe)
        self.sources[source] = self.sources.get(source, 0) + 1
        word = self.word_override.get((meta["epoch"], action), cfg.words.get(action, 0))
        bank_copy = 1 + meta["epoch"]
        if self.read(("action", bank_copy, action), ref.ECC_ACTION, action | bank_copy << 8,
                     fixes=False) == "dbe":
            word = cfg.words.get(ref.field(cfg.policy, 72, 8), 0)
        out = ref.apply_ops(ref.field(word, 0, 1920), phv, data, hash0, hash1)
        meta = dict(meta)
        meta["hdr_valid"] = ref.apply_header_masks(meta.get("hdr_valid", 0), word)
        writes = []
        for a in range(2):
            ctl = ref.field(word, ref.SALU_LSB[a], 48)
            if not ctl & 1:
                continue
            index = ref.index_value(ref.field(ctl, 3, 15), phv, data, hash0, hash1, SALU_DEPTH)
            opnd = [data if ref.field(ctl, 24, 2) == 3 else ref.cnt_read(phv, ref.field(ctl, 18, 8)),
                    data if ref.field(ctl, 32, 2) == 3 else ref.cnt_read(phv, ref.field(ctl, 26, 8))]
            value = self.salu(a, ref.field(ctl, 1, 2), index, opnd)
            if ref.field(ctl, 34, 1):
                writes.append((ref.field(ctl, 35, 8), value))
        cm = ref.field(word, ref.CNTMTR_LSB, 64)
        if cm & 1:
            index = ref.index_value(ref.field(cm, 1, 15), phv, data, hash0, hash1, COUNTERS)
            if self.read(("cnt", index), ref.ECC_COUNTER, index) != "dbe":
                packets, nbytes = self.counters.get(index, (0, 0))
                self.counters[index] = (packets + 1, nbytes + meta.get("frame_len", 0))
        if ref.field(cm, 16, 1):
            index = ref.index_value(ref.field(cm, 17, 15), phv, data, hash0, hash1, METERS)
            self.read(("mtr", index), ref.ECC_METER, index)
        if ref.field(cm, 16, 1) and ref.field(cm, 40, 1):
            # meters are never configured with a rate here, so every packet is red
            writes.append((ref.field(cm, 41, 8), RED))
        for cid, value in writes:
            out = ref.cnt_write(out, cid, value)
        return meta, out

    def control(self, meta, phv, stage):
        ctrl = CTRL.unpack(meta.get("ctrl", 0))
        if meta["kind"] != SLOT_CTRL or ctrl["stage"] != stage:
            return meta, phv
        operand = 0
        for i in range(8):
            operand |= ref.cnt_read(phv, W(i)) << (32 * i)
        status, result = ST_OK, 0
        op = ctrl["op"]
        if op == CTRL_TCAM_WRITE:
            self.tcam[ctrl["index"] % TCAM_ENTRIES] = operand & ((1 << 169) - 1)
        elif op in (CTRL_REG_READ, CTRL_REG_WRITE):
            array = ctrl["array"]
            regs = self.regs[array]
            index = ctrl["index"] % SALU_DEPTH
            result = regs.get(index, 0)
            if self.read(("salu", array, index), ref.ECC_SALU0 + array, index) == "dbe":
                status, result = ST_ECC_ERROR, 0
            if op == CTRL_REG_WRITE:
                regs[index] = operand & (2**64 - 1)
                self.errors.pop(("salu", array, index), None)
        elif op == CTRL_CNT_READ:
            index = ctrl["index"] % COUNTERS
            packets, nbytes = self.counters.get(index, (0, 0))
            result = packets | nbytes << 64
            if self.read(("cnt", index), ref.ECC_COUNTER, index) == "dbe":
                status, result = ST_ECC_ERROR, 0
            if ctrl["clear"]:
                self.counters[index] = (0, 0)
                self.errors.pop(("cnt", index), None)
        elif op in (CTRL_METER_CFG, CTRL_METER_READ):
            # only zero meter settings are used, so buckets read as zero
            result = 0
        else:
            status = ST_BAD_OPCODE
        ctrl["status"] = status
        meta = dict(meta, ctrl=CTRL.pack(**ctrl))
        for i in range(4):
            phv = ref.cnt_write(phv, W(8 + i), ref.field(result, 32 * i, 32))
        return meta, phv

    def scrub(self, index):
        """A scrub slot reads one index of every ECC-protected RAM."""
        slot = index % EXACT_DEPTH
        for way in range(4):
            self.read(("exact", way, slot), ref.ECC_EXACT, slot | way << 12)
        word = index % 256
        for bank_copy in range(3):
            self.read(("action", bank_copy, word), ref.ECC_ACTION, word | bank_copy << 8,
                      fixes=False)
        for array in range(2):
            self.read(("salu", array, index % SALU_DEPTH), ref.ECC_SALU0 + array,
                      index % SALU_DEPTH)
        self.read(("cnt", index % COUNTERS), ref.ECC_COUNTER, index % COUNTERS)
        self.read(("mtr", index % METERS), ref.ECC_METER, index % METERS)

    def expect(self, meta, phv, stage):
        if meta["kind"] == SLOT_PKT:
            return self.packet(meta, phv)
        if meta["kind"] == SLOT_SCRUB:
            self.scrub(CTRL.unpack(meta.get("ctrl", 0))["index"])
        return self.control(meta, phv, stage)


class Env:
    def __init__(self, dut):
        self.bench = StageBench(dut, STAGE)
        self.model = Model()
        self.dut = dut

    async def start(self):
        await self.bench.start(WATCHDOG)

    async def xbar(self, select):
        self.model.shadow.select = list(select)
        for index, data in ref.xbar_entries(select):
            await self.bench.configure(CFG_XBAR, index, data)

    async def hash_cfg(self, seed0, seed1, mask):
        s = self.model.shadow
        s.seed0, s.seed1, s.mask = seed0, seed1, mask
        await self.bench.configure(CFG_HASH, 0, ref.hash_cfg(seed0, seed1, mask), chunks=2)

    async def policy(self, **fields):
        self.model.shadow.policy = ref.policy(**fields)
        await self.bench.configure(CFG_POLICY, 0, self.model.shadow.policy)

    async def word(self, index, word):
        self.model.shadow.words[index] = word
        await self.bench.configure(CFG_ACTION, index, word, chunks=24)

    async def programs(self):
        for array in range(2):
            for prog, entry in PROGRAMS.items():
                await self.bench.configure(CFG_SALU, 4 * array + prog, entry, chunks=3)

    async def commit(self, bank):
        self.model.commit(bank)
        return await self.bench.commit(bank)

    async def seeds(self, seed_a, seed_b):
        rsp = await self.bench.table(TBL_SEED, key=seed_a | seed_b << 32)
        assert rsp["status"] == ST_OK
        self.model.seed_a, self.model.seed_b = seed_a, seed_b

    async def insert(self, key, action, data):
        rsp = await self.bench.table(TBL_INSERT, key=key, action=action, data=data)
        assert rsp["status"] == ST_OK, rsp
        self.model.exact[key] = (action, data)

    def locate_keys(self):
        """Find the way and slot of every installed key, which moves may have changed."""
        self.model.exact_place = {}
        for key in self.model.exact:
            key_bytes = list(key.to_bytes(16, "little"))
            slots = ref.exact_slots(key_bytes, self.model.seed_a, self.model.seed_b, EXACT_DEPTH)
            for way, slot in enumerate(slots):
                word = int(ram_word(self.dut, ("exact", way, slot)).value)
                if ref.field(word, 168, 1) and ref.field(word, 40, 128) == key:
                    self.model.exact_place[key] = (way, slot)

    def plant(self, where, err, rng):
        """Flip one stored bit for a corrected error, or bits 0 and 1 for an uncorrectable one."""
        assert where not in self.model.errors, where
        word = ram_word(self.dut, where)
        value = int(word.value)
        for bit in ([0, 1] if err == "dbe" else [rng.randrange(64)]):
            value ^= 1 << bit
        word.value = value
        self.model.errors[where] = err

    async def run(self, slots, gap=0):
        """Send slots, compute the model in the same order and compare every output."""
        cycles = await self.bench.send(slots, gap)
        expected = [self.model.expect(meta, phv, self.bench.stage) for meta, phv in slots]
        got = await self.bench.collect(cycles)
        errors = []
        for n, ((want_meta, want_phv), (got_meta, got_phv)) in enumerate(zip(expected, got)):
            want = dict(split_slot(slot_value(want_meta, 0))[0])
            if want != got_meta:
                diff = {k: (want[k], got_meta[k]) for k in want if want[k] != got_meta[k]}
                errors.append(f"slot {n} meta {diff}")
            if want_meta["kind"] != SLOT_NONE and want_phv != got_phv:
                diff = want_phv ^ got_phv
                bits = [b for b in range(ref.PHV_BITS) if (diff >> b) & 1]
                errors.append(f"slot {n} kind {want_meta['kind']} phv bits {bits[:10]}")
        assert not errors, "; ".join(errors[:6])
        return got


def ram_word(dut, where):
    """Stored word of an ECC-protected RAM, through the simulation backdoor."""
    ram, *at = where
    if ram == "exact":
        return dut.u_exact[f"g_way[{at[0]}]"].u_ram.mem_q[at[1]]
    if ram == "action":
        return dut.u_action.u_mem[f"g_copy[{at[0]}]"].u_copy.u_ram.mem_q[at[1]]
    if ram == "salu":
        return dut[f"g_salu[{at[0]}]"].u_salu.u_ram.mem_q[at[1]]
    if ram == "cnt":
        return dut.u_cntmtr.u_cnt.u_ram.mem_q[at[0]]
    return dut.u_cntmtr.u_mtr.u_ram.mem_q[at[0]]


def random_phv(rng):
    return rng.getrandbits(ref.PHV_BITS)


def marker_word(index):
    """W60 gets the action index and W61 the action data."""
    return ref.action_word(ops=[
        (0, ref.op(ref.ALU_SET, W(60), 0, 32, ref.SRC_IMMEDIATE, index)),
        (1, ref.op(ref.ALU_SET, W(61), 0, 32, ref.SRC_ACTION_DATA, 0)),
    ])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def every_kind_same_latency(dut):
    """Every slot kind leaves after 16 cycles, and only packets are changed."""
    rng = random.Random(21)
    env = Env(dut)
    await env.start()
    await env.word(0, ref.action_word(ops=[(3, ref.op(ref.ALU_SET, W(0), 0, 32, ref.SRC_IMMEDIATE,
                                                      0xDEADBEEF))], hdr_set=1 << 3))
    # entries for other stages must be ignored
    other = (STAGE + 1) % 16
    await env.bench.configure(CFG_ACTION, 0, ref.action_word(hdr_clear=2**64 - 1), 24, other)
    await env.bench.configure(CFG_POLICY, 0, ref.policy(default_action=1), 1, other)
    await env.bench.configure(CFG_XBAR, 0, 0x1FF, 1, other)
    await env.commit(0)
    slots = []
    for _ in range(300):
        kind = rng.choice([SLOT_NONE, SLOT_PKT, SLOT_PKT, SLOT_DROP, SLOT_PUNT, SLOT_SCRUB, SLOT_CTRL])
        phv = random_phv(rng)
        if kind == SLOT_PKT:
            slots.append(env.bench.packet(phv, hdr_valid=rng.getrandbits(64)))
        elif kind in (SLOT_CTRL, SLOT_SCRUB):
            meta, _ = env.bench.ctrl(rng.choice([CTRL_REG_READ, CTRL_CNT_READ]),
                                     index=rng.randrange(256), stage=(STAGE + 1) % 16 if kind == SLOT_CTRL else 0,
                                     kind=kind)
            slots.append((meta, phv))
        else:
            slots.append((dict(kind=kind, hdr_valid=rng.getrandbits(64), port=rng.randrange(4),
                               ts_ingress=rng.getrandbits(32)), phv))
    cycles = await env.bench.send(slots)
    await env.bench.idle(OUT_OFFSET + 1)
    outputs = env.bench.outputs
    for cycle, (meta, phv) in zip(cycles, slots):
        out_meta, out_phv = split_slot(outputs[cycle + OUT_OFFSET])
        assert out_meta["kind"] == meta["kind"], (cycle, meta["kind"], out_meta["kind"])
        if meta["kind"] in (SLOT_DROP, SLOT_PUNT, SLOT_SCRUB, SLOT_CTRL):
            assert out_phv == phv, f"kind {meta['kind']} changed"
        if meta["kind"] == SLOT_PKT:
            assert ref.cnt_read(out_phv, W(0)) == 0xDEADBEEF
            assert out_meta["hdr_valid"] == meta["hdr_valid"] | 1 << 3
    # nothing leaves early: the cycles before the first slot stay empty
    first = cycles[0]
    for c in range(first - 20, first + OUT_OFFSET):
        if c in outputs:
            assert split_slot(outputs[c])[0]["kind"] == SLOT_NONE
    assert env.bench.ecc_events == []


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def key_and_hashes_match_zlib(dut):
    """Random key selection, byte mask and seeds, checked against zlib through the PHV."""
    rng = random.Random(22)
    env = Env(dut)
    await env.start()
    select = [rng.randrange(512) for _ in range(64)]
    await env.xbar(select)
    await env.hash_cfg(rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(64))
    await env.word(0, ref.action_word(ops=[
        (0, ref.op(ref.ALU_SET, W(62), 0, 32, ref.SRC_HASH0, 0)),
        (1, ref.op(ref.ALU_SET, W(63), 0, 32, ref.SRC_HASH1, 0)),
        (2, ref.op(ref.ALU_SET, H(63), 3, 9, ref.SRC_HASH0, 0, shift=7)),
    ]))
    await env.commit(0)
    keys = []
    monitor = cocotb.start_soon(watch_keys(dut, keys))
    slots = [env.bench.packet(random_phv(rng)) for _ in range(120)]
    await env.run(slots)
    monitor.cancel()
    # the unit passes on the 24 bytes that the lookups use
    assert keys == [int.from_bytes(bytes(k[:24]), "little") for k in env.model.keys]


async def watch_keys(dut, keys):
    from cocotb.triggers import FallingEdge
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.u_xbar_hash.valid_o.value):
            keys.append(int(dut.u_xbar_hash.key_o.value))


@cocotb.test(timeout_time=TIMEOUT_US * 2, timeout_unit="us")
async def exact_and_tcam_resolution(dut):
    """Hits, misses and both, under every policy setting."""
    rng = random.Random(23)
    env = Env(dut)
    await env.start()
    await env.seeds(rng.getrandbits(32), rng.getrandbits(32))
    select = list(range(192, 192 + 24)) + [0] * 40
    await env.xbar(select)
    for index in range(1, 40):
        await env.word(index, marker_word(index))
    exact_keys = [rng.getrandbits(128) for _ in range(12)]
    for n, key in enumerate(exact_keys):
        await env.insert(key, 1 + n, rng.getrandbits(32))
    tcam_slots = []
    for e in range(TCAM_ENTRIES):
        value = rng.getrandbits(64)
        mask = rng.choice([2**64 - 1, 0xFFFF_FFFF_0000_0000, 0xFF00_0000_0000_0000])
        entry = ref.tcam_entry(value, mask, 20 + e, rng.getrandbits(32), valid=int(e != 3))
        tcam_slots.append(env.bench.ctrl(CTRL_TCAM_WRITE, index=e, operand=entry))
    await env.run(tcam_slots)

    def packet_for(exact_key, tcam_key):
        phv = random_phv(rng)
        for k in range(16):
            phv = ref.cnt_write_bits(phv, W(k // 4), 24 - 8 * (k % 4), 8, (exact_key >> (8 * k)) & 0xFF)
        for k in range(8):
            byte = (tcam_key >> (56 - 8 * k)) & 0xFF
            phv = ref.cnt_write_bits(phv, W(4 + k // 4), 24 - 8 * (k % 4), 8, byte)
        return phv

    tcam_values = [ref.field(e, 0, 64) for e in env.model.tcam.values()]
    settings = [dict(), dict(tcam_first=1), dict(exact_off=1), dict(tcam_off=1),
                dict(exact_off=1, tcam_off=1)]
    for fields in settings:
        await env.policy(default_action=39, default_data=rng.getrandbits(32), error_action=38,
                         **fields)
        await env.commit(0)
        slots = []
        for _ in range(60):
            exact_key = rng.choice(exact_keys) if rng.random() < 0.5 else rng.getrandbits(128)
            tcam_key = rng.choice(tcam_values) if rng.random() < 0.5 else rng.getrandbits(64)
            slots.append(env.bench.packet(packet_for(exact_key, tcam_key)))
        await env.run(slots)
    for source in [(True, True, False), (True, False, False), (False, True, False),
                   (False, False, False)]:
        assert env.model.sources.get(source, 0) >= 20, env.model.sources


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def tcam_priority_and_write_order(dut):
    """Overlapping ternary entries, rewritten between back-to-back packets."""
    rng = random.Random(24)
    env = Env(dut)
    await env.start()
    await env.xbar([0] * 16 + list(range(192, 200)) + [0] * 40)
    for index in range(1, 64):
        await env.word(index, marker_word(index))
    await env.policy(default_action=63)
    await env.commit(0)

    def packet(key64):
        phv = random_phv(rng)
        for k in range(8):
            phv = ref.cnt_write_bits(phv, W(k // 4), 24 - 8 * (k % 4), 8, (key64 >> (56 - 8 * k)) & 0xFF)
        return env.bench.packet(phv)

    base = 0x0A00_0000_0000_0000
    masks = [0xFFFF_FFFF_FFFF_FFFF, 0xFFFF_FFFF_0000_0000, 0xFFFF_0000_0000_0000,
             0xFF00_0000_0000_0000, 0]
    slots = []
    for _ in range(200):
        if rng.random() < 0.3:
            index = rng.randrange(TCAM_ENTRIES)
            mask = rng.choice(masks)
            value = base | rng.getrandbits(16) << 32 if rng.random() < 0.5 else base
            entry = ref.tcam_entry(value, mask, 1 + rng.randrange(60), rng.getrandbits(32),
                                   valid=int(rng.random() < 0.85))
            slots.append(env.bench.ctrl(CTRL_TCAM_WRITE, index=index, operand=entry))
        else:
            key = base | rng.getrandbits(16) << 32 | rng.getrandbits(8) if rng.random() < 0.8 \
                else rng.getrandbits(64)
            slots.append(packet(key))
    await env.run(slots)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def all_operations_in_one_word(dut):
    """A word with 32 operations of every kind, header masks and stateful results."""
    rng = random.Random(25)
    env = Env(dut)
    await env.start()
    await env.hash_cfg(rng.getrandbits(32), rng.getrandbits(32), 2**64 - 1)
    await env.programs()
    await env.policy(default_action=5, default_data=0x12345678)
    ops = []
    for slot in range(32):
        opcode = 1 + slot % 11
        cls = rng.randrange(3)
        dst = ref.cnt(cls, rng.randrange(4))
        width = rng.randrange(1, 33)
        lsb = rng.randrange(32)
        kind = slot % 5
        src = ref.cnt(rng.randrange(3), rng.randrange(64)) if kind == ref.SRC_CONTAINER \
            else rng.getrandbits(32)
        if opcode in (ref.ALU_SHL, ref.ALU_SHR) and kind == ref.SRC_IMMEDIATE:
            src = rng.randrange(34)
        ops.append((slot, ref.op(opcode, dst, lsb, width, kind, src, rng.randrange(32))))
    salu0 = ref.salu_ctl(0, ref.index_sel(ref.IDX_CONTAINER, B(9), 0), opnd0=H(9), out_dst=W(40))
    salu1 = ref.salu_ctl(1, ref.index_sel(ref.IDX_HASH0, 0, 3), opnd1=ref.NONE_CNT, out_dst=W(40))
    ops.append((31, ref.op(ref.ALU_SET, W(40), 0, 32, ref.SRC_IMMEDIATE, 0x5555)))
    ops = dict(ops)
    word = ref.action_word(ops=list(ops.items()), hdr_set=rng.getrandbits(64),
                           hdr_clear=rng.getrandbits(64), salu=(salu0, salu1))
    await env.word(5, word)
    await env.commit(0)
    slots = []
    for n in range(80):
        phv = random_phv(rng)
        phv = ref.cnt_write(phv, B(9), rng.randrange(4))
        slots.append(env.bench.packet(phv, hdr_valid=rng.getrandbits(64),
                                      frame_len=rng.randrange(60, 1500)))
    await env.run(slots)
    reads = [env.bench.ctrl(CTRL_REG_READ, index=i, array=a) for i in range(4) for a in range(2)]
    await env.run(reads)


@cocotb.test(timeout_time=TIMEOUT_US * 2, timeout_unit="us")
async def epoch_banks_interleaved(dut):
    """Two epochs with different key selection, hashes, policy and words, slot by slot."""
    rng = random.Random(26)
    env = Env(dut)
    await env.start()
    await env.programs()
    for bank in range(2):
        await env.xbar([rng.randrange(448) for _ in range(64)])
        await env.hash_cfg(rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(64))
        await env.policy(default_action=10 + bank, default_data=rng.getrandbits(32))
        for index in (10, 11):
            await env.word(index, ref.action_word(ops=[
                (0, ref.op(ref.ALU_SET, W(50), 0, 32, ref.SRC_HASH0, 0)),
                (1, ref.op(ref.ALU_SET, W(51), 0, 32, ref.SRC_HASH1, 0)),
                (2, ref.op(ref.ALU_SET, W(52), 0, 32, ref.SRC_IMMEDIATE, 100 * bank + index)),
                (3, ref.op(ref.ALU_XOR, W(53), 0, 32, ref.SRC_ACTION_DATA, 0)),
            ], salu=(ref.salu_ctl(bank, ref.index_sel(ref.IDX_HASH0), opnd0=W(7), opnd1=W(8),
                                  out_dst=W(54)), 0)))
        busy = await env.commit(bank)
        assert busy >= 256, busy
    slots = [env.bench.packet(random_phv(rng), epoch=rng.randrange(2)) for _ in range(200)]
    await env.run(slots)
    # a commit of bank 1 while bank 0 packets flow
    await env.word(11, marker_word(11))
    env.model.commit(1)
    await env.bench.cycle(commit=0b110)
    flowing = [env.bench.packet(random_phv(rng), epoch=0) for _ in range(300)]
    await env.run(flowing)
    slots = [env.bench.packet(random_phv(rng), epoch=rng.randrange(2)) for _ in range(100)]
    await env.run(slots)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def control_slots(dut):
    """Register, counter, meter and TCAM operations ordered between packets."""
    rng = random.Random(27)
    env = Env(dut)
    await env.start()
    await env.programs()
    word = ref.action_word(
        salu=(ref.salu_ctl(0, ref.index_sel(ref.IDX_ACTION_DATA), opnd0=W(20), out_dst=W(30)),
              ref.salu_ctl(1, ref.index_sel(ref.IDX_ACTION_DATA, 0, 8), opnd1=W(21),
                           out_dst=W(31))))
    await env.word(0, word)
    await env.policy(default_action=0, default_data=0x0305)
    await env.commit(0)
    slots = []
    for _ in range(250):
        r = rng.random()
        index = rng.choice([5, 3, 6, 0x0305 % SALU_DEPTH])
        if r < 0.45:
            slots.append(env.bench.packet(random_phv(rng), frame_len=rng.randrange(60, 9000)))
        elif r < 0.6:
            slots.append(env.bench.ctrl(CTRL_REG_WRITE, index=index, array=rng.randrange(2),
                                        operand=rng.getrandbits(64)))
        elif r < 0.75:
            slots.append(env.bench.ctrl(CTRL_REG_READ, index=index, array=rng.randrange(2)))
        elif r < 0.9:
            slots.append(env.bench.ctrl(CTRL_NOP, index=1))
        elif r < 0.95:
            slots.append(env.bench.ctrl(CTRL_REG_WRITE, index=index, stage=(STAGE + 5) % 16,
                                        operand=rng.getrandbits(64)))
        else:
            slots.append(env.bench.ctrl(CTRL_TCAM_WRITE, index=rng.randrange(TCAM_ENTRIES),
                                        operand=ref.tcam_entry(0, 0, 0, 0, valid=0)))
    await env.run(slots)


SEG_DATA = 256
SEG_CODE = 266


def code_bit(data_bit):
    return SEG_CODE * (data_bit // SEG_DATA) + data_bit % SEG_DATA


def ram(dut, copy):
    return dut.u_action.u_mem[f"g_copy[{copy}]"].u_copy.u_ram.mem_q


def flip(mem, index, data_bits):
    value = int(mem[index].value)
    for b in data_bits:
        value ^= 1 << code_bit(b)
    mem[index].value = value


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def action_ram_errors(dut):
    """Corrected words, the error word on an uncorrectable one, scrub reads and write-backs."""
    rng = random.Random(29)
    env = Env(dut)
    await env.start()
    await env.word(7, marker_word(7) | ref.action_word(
        ops=[(9, ref.op(ref.ALU_XOR, W(44), 0, 32, ref.SRC_IMMEDIATE, 0x0F0F))]))
    await env.word(9, marker_word(9))
    await env.policy(default_action=7, default_data=0xABCD, error_action=9, error_data=0x99)
    await env.commit(0)
    bank0 = ram(dut, 1)
    clean = int(bank0[7].value)

    # single-bit error: corrected, one event per read
    flip(bank0, 7, [25 + 4])
    env.bench.ecc_events.clear()
    await env.run([env.bench.packet(random_phv(rng)) for _ in range(10)])
    await env.bench.idle(8)
    assert env.bench.ecc_totals() == (10, 0), env.bench.ecc_events

    # double-bit error in one segment: the bank's error word with the resolved data
    flip(bank0, 7, [60 + 30])
    env.model.word_override[(0, 7)] = env.model.banks[0].words[9]
    env.bench.ecc_events.clear()
    await env.run([env.bench.packet(random_phv(rng)) for _ in range(10)])
    await env.bench.idle(8)
    assert env.bench.ecc_totals() == (0, 10), env.bench.ecc_events
    assert env.bench.dbe_locations() == [(ref.ECC_ACTION, 0x107)] * 10
    bank0[7].value = clean
    env.model.word_override.clear()

    # scrub: the shadow and bank 1 both have a single-bit error at word 7, and
    # one scrub slot corrects both
    shadow, bank1 = ram(dut, 0), ram(dut, 2)
    shadow_clean, bank1_clean = int(shadow[7].value), int(bank1[7].value)
    flip(shadow, 7, [1000])
    flip(bank1, 7, [2000])
    env.bench.ecc_events.clear()
    await env.run([env.bench.ctrl(CTRL_NOP, index=7, kind=SLOT_SCRUB)])
    await env.bench.idle(8)
    assert env.bench.ecc_totals() == (2, 0), env.bench.ecc_events
    assert int(shadow[7].value) == shadow_clean
    assert int(bank1[7].value) == bank1_clean
    env.bench.ecc_events.clear()
    await env.run([env.bench.ctrl(CTRL_NOP, index=7, kind=SLOT_SCRUB)])
    await env.bench.idle(8)
    assert env.bench.ecc_events == []
    await env.run([env.bench.packet(random_phv(rng)) for _ in range(5)])


@cocotb.test(timeout_time=TIMEOUT_US * 2, timeout_unit="us")
async def scrub_writeback_yields_to_firmware(dut):
    """A shadow word rewritten around its scrub read keeps the firmware data."""
    rng = random.Random(30)
    env = Env(dut)
    await env.start()
    await env.policy(default_action=3)
    shadow = ram(dut, 0)
    for delay in range(4, 11):
        await env.word(3, marker_word(3))
        await env.bench.idle(2)
        flip(shadow, 3, [rng.randrange(2304)])
        env.bench.ecc_events.clear()
        new_word = marker_word(100 + delay)
        beats = env.bench.cfg_beats(8, 3, new_word, 24)
        for beat in beats[:-1]:
            await env.bench.cycle(cfg=beat)
        # scrub slot in cycle n, last chunk in cycle n + delay, shadow write one cycle later
        meta, phv = env.bench.ctrl(CTRL_NOP, index=3, kind=SLOT_SCRUB)
        await env.bench.cycle(slot=slot_value(meta, phv))
        for _ in range(delay - 1):
            await env.bench.cycle()
        await env.bench.cycle(cfg=beats[-1])
        env.model.shadow.words[3] = new_word
        await env.bench.idle(20)
        # the scrub read sees the corrupted word unless the new one was written before it
        seen = env.bench.ecc_totals()
        assert seen == ((1, 0) if delay >= 6 else (0, 0)), (delay, seen)
        await env.commit(1)
        await env.run([env.bench.packet(random_phv(rng), epoch=1)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def exact_error_gives_error_action(dut):
    """An uncorrectable exact entry without a TCAM hit takes the error action."""
    rng = random.Random(31)
    env = Env(dut)
    await env.start()
    seed_a, seed_b = rng.getrandbits(32), rng.getrandbits(32)
    await env.seeds(seed_a, seed_b)
    await env.xbar(list(range(192, 192 + 24)) + [0] * 40)
    for index in (1, 2, 5, 6):
        await env.word(index, marker_word(index))
    await env.policy(default_action=5, default_data=0x55, error_action=6, error_data=0x66)
    await env.commit(0)
    key = rng.getrandbits(128)
    await env.insert(key, 1, 0x11)
    key_bytes = key.to_bytes(16, "little")
    slot = ref.exact_pair(list(key_bytes), seed_a, seed_b)[0] & (EXACT_DEPTH - 1)
    mem = dut.u_exact["g_way[0]"].u_ram.mem_q
    assert ref.field(int(mem[slot].value), 168, 1) == 1, "key not in way 0"
    mem[slot].value = int(mem[slot].value) ^ (1 << 50) ^ (1 << 90)
    env.model.exact_dbe.add(key)

    def packet(tcam_key):
        phv = random_phv(rng)
        for k in range(16):
            phv = ref.cnt_write_bits(phv, W(k // 4), 24 - 8 * (k % 4), 8, key_bytes[k])
        for k in range(8):
            phv = ref.cnt_write_bits(phv, W(4 + k // 4), 24 - 8 * (k % 4), 8,
                                     (tcam_key >> (56 - 8 * k)) & 0xFF)
        return env.bench.packet(phv)

    tcam_key = rng.getrandbits(64)
    env.bench.ecc_events.clear()
    await env.run([packet(rng.getrandbits(64)) for _ in range(4)])
    await env.run([env.bench.ctrl(CTRL_TCAM_WRITE, index=2,
                                  operand=ref.tcam_entry(tcam_key, 2**64 - 1, 2, 0x22))])
    await env.run([packet(tcam_key), packet(rng.getrandbits(64)), packet(tcam_key)])
    await env.bench.idle(10)
    assert env.model.sources.get((False, False, True)) == 5
    assert env.model.sources.get((False, True, True)) == 2
    assert any(unit == ref.ECC_EXACT for unit, _ in env.bench.dbe_locations())


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def scrub_skips_copies_under_load(dut):
    """During a commit load the shadow and the target bank are not scrubbed."""
    rng = random.Random(32)
    env = Env(dut)
    await env.start()
    await env.word(4, marker_word(4))
    await env.policy(default_action=4)
    await env.commit(0)
    await env.commit(1)
    for copy in range(3):
        flip(ram(dut, copy), 4, [rng.randrange(2304)])
    env.bench.ecc_events.clear()
    env.model.commit(1)
    await env.bench.cycle(commit=0b110)
    scrubs = [env.bench.ctrl(CTRL_NOP, index=4, kind=SLOT_SCRUB)]
    scrubs += [env.bench.packet(random_phv(rng), epoch=0) for _ in range(20)]
    await env.run(scrubs)
    await env.bench.idle(10)
    # the scrub read and the two packets that read before its write-back land
    assert env.bench.ecc_totals() == (3, 0), env.bench.ecc_events
    while int(dut.commit_busy_o.value):
        await env.bench.cycle()
    # the load wrote bank 1 corrected, so the shadow alone is left damaged
    env.bench.ecc_events.clear()
    await env.run([env.bench.ctrl(CTRL_NOP, index=4, kind=SLOT_SCRUB)])
    await env.bench.idle(10)
    assert env.bench.ecc_totals() == (1, 0), env.bench.ecc_events
    env.bench.ecc_events.clear()
    await env.run([env.bench.ctrl(CTRL_NOP, index=4, kind=SLOT_SCRUB)])
    await env.bench.idle(10)
    assert env.bench.ecc_totals() == (0, 0), env.bench.ecc_events


def random_cnt(rng):
    return ref.cnt(rng.choice([0, 1, 2, 2, 3]), rng.randrange(64))


def random_word(rng):
    ops = []
    for slot in range(32):
        if rng.random() < 0.6:
            kind = rng.randrange(6)
            src = random_cnt(rng) if kind == ref.SRC_CONTAINER else rng.getrandbits(32)
            ops.append((slot, ref.op(rng.randrange(13), random_cnt(rng), rng.randrange(32),
                                     rng.randrange(1, 33), kind, src, rng.randrange(32))))
    salu = []
    for _ in range(2):
        if rng.random() < 0.6:
            sel = ref.index_sel(rng.randrange(4), random_cnt(rng), rng.randrange(32))
            out = random_cnt(rng) if rng.random() < 0.8 else None
            salu.append(ref.salu_ctl(rng.randrange(2), sel, random_cnt(rng), random_cnt(rng), out))
        else:
            salu.append(0)
    return ref.action_word(ops=ops, hdr_set=rng.getrandbits(64), hdr_clear=rng.getrandbits(64),
                           salu=tuple(salu))


@cocotb.test(timeout_time=TIMEOUT_US * 3, timeout_unit="us")
async def random_mix(dut):
    """Random configurations in both banks and a random mix of every slot kind."""
    rng = random.Random(33)
    env = Env(dut)
    await env.start()
    await env.programs()
    await env.seeds(rng.getrandbits(32), rng.getrandbits(32))
    for bank in range(2):
        await env.xbar([192 + rng.randrange(256) for _ in range(24)] +
                       [rng.randrange(512) for _ in range(40)])
        await env.hash_cfg(rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(64))
        await env.policy(default_action=rng.randrange(8), default_data=rng.getrandbits(32),
                         tcam_first=rng.randrange(2))
        for index in range(8):
            await env.word(index, random_word(rng))
        await env.commit(bank)
    keys = []
    for _ in range(10):
        key = rng.getrandbits(128)
        keys.append(key)
        await env.insert(key, rng.randrange(8), rng.getrandbits(32))
    slots = []
    for _ in range(600):
        r = rng.random()
        if r < 0.55:
            phv = random_phv(rng)
            epoch = rng.randrange(2)
            if rng.random() < 0.4:
                key = rng.choice(keys).to_bytes(16, "little")
                select = env.model.banks[epoch].select
                for k in range(16):
                    phv = ref.cnt_write_bits(phv, W((select[k] - 192) // 4),
                                             24 - 8 * ((select[k] - 192) % 4), 8, key[k])
            slots.append(env.bench.packet(phv, epoch=epoch, hdr_valid=rng.getrandbits(64),
                                          frame_len=rng.randrange(60, 9000)))
        elif r < 0.65:
            slots.append((dict(kind=rng.choice([SLOT_DROP, SLOT_PUNT, SLOT_NONE]),
                               epoch=rng.randrange(2)), random_phv(rng)))
        elif r < 0.75:
            mask = 0
            for _ in range(rng.randrange(4)):
                mask |= 1 << rng.randrange(64)
            entry = ref.tcam_entry(rng.getrandbits(64), mask, rng.randrange(8), rng.getrandbits(32),
                                   rng.randrange(2))
            slots.append(env.bench.ctrl(CTRL_TCAM_WRITE, index=rng.randrange(TCAM_ENTRIES),
                                        operand=entry))
        elif r < 0.9:
            op = rng.choice([CTRL_REG_READ, CTRL_REG_WRITE])
            slots.append(env.bench.ctrl(op, index=rng.randrange(SALU_DEPTH), array=rng.randrange(2),
                                        operand=rng.getrandbits(64)))
        else:
            slots.append(env.bench.ctrl(CTRL_NOP, index=rng.randrange(2**16), kind=SLOT_SCRUB))
    await env.run(slots)
    assert env.bench.ecc_events == []
    hits = env.model.sources
    assert hits.get((True, False, False), 0) + hits.get((True, True, False), 0) >= 20, hits
    assert hits.get((False, True, False), 0) + hits.get((True, True, False), 0) >= 20, hits


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def counters_and_meter_color(dut):
    """Counters indexed from action data, meter color written last, counter and meter reads."""
    rng = random.Random(28)
    env = Env(dut)
    await env.start()
    await env.programs()
    word = ref.action_word(
        ops=[(31, ref.op(ref.ALU_SET, B(40), 0, 8, ref.SRC_IMMEDIATE, 0x77)),
             (30, ref.op(ref.ALU_SET, W(40), 0, 32, ref.SRC_IMMEDIATE, 0x5555))],
        salu=(ref.salu_ctl(0, ref.index_sel(ref.IDX_HASH0, 0, 5), opnd0=W(20), out_dst=B(40)),
              ref.salu_ctl(0, ref.index_sel(ref.IDX_HASH1, 0, 7), opnd0=W(21), out_dst=W(40))),
        cntmtr=ref.cntmtr_ctl(cnt_index=ref.index_sel(ref.IDX_ACTION_DATA, 0, 4),
                              mtr_index=ref.index_sel(ref.IDX_CONTAINER, B(12)),
                              color_src=B(13), color_dst=B(40)))
    await env.word(0, word)
    await env.policy(default_action=0, default_data=0x0305 << 4)
    await env.commit(0)
    slots = []
    for _ in range(200):
        r = rng.random()
        if r < 0.7:
            slots.append(env.bench.packet(random_phv(rng), frame_len=rng.randrange(60, 9000)))
        elif r < 0.85:
            slots.append(env.bench.ctrl(CTRL_CNT_READ, index=rng.choice([0x305, 7]),
                                        clear=rng.randrange(2)))
        else:
            slots.append(env.bench.ctrl(CTRL_REG_READ, index=rng.randrange(8),
                                        array=rng.randrange(2)))
    slots.append(env.bench.ctrl(CTRL_METER_CFG, index=9, operand=0))
    slots.append(env.bench.ctrl(CTRL_METER_READ, index=9))
    await env.run(slots)


def stateful_word(index):
    """Marker, both stateful arrays, a counter and a meter, all indexed from the PHV."""
    return marker_word(index) | ref.action_word(
        salu=(ref.salu_ctl(0, ref.index_sel(ref.IDX_CONTAINER, B(9)), opnd0=W(20), out_dst=W(30)),
              ref.salu_ctl(1, ref.index_sel(ref.IDX_CONTAINER, B(10)), opnd1=W(21),
                           out_dst=W(31))),
        cntmtr=ref.cntmtr_ctl(cnt_index=ref.index_sel(ref.IDX_CONTAINER, H(11)),
                              mtr_index=ref.index_sel(ref.IDX_CONTAINER, H(12)),
                              color_src=B(13), color_dst=B(40)))


@cocotb.test(timeout_time=TIMEOUT_US * 2, timeout_unit="us")
async def ecc_events_of_every_source_counted(dut):
    """Errors planted in every RAM are all counted, also when sources report in one cycle."""
    rng = random.Random(34)
    env = Env(dut)
    await env.start()
    await env.programs()
    await env.seeds(rng.getrandbits(32), rng.getrandbits(32))
    await env.xbar(list(range(192, 192 + 24)) + [0] * 40)
    for index in range(1, 9):
        await env.word(index, stateful_word(index))
    await env.word(9, marker_word(9))
    await env.policy(default_action=1, default_data=rng.getrandbits(32), error_action=9,
                     error_data=0x99)
    await env.commit(0)
    keys = [rng.getrandbits(128) for _ in range(10)]
    for key in keys:
        await env.insert(key, rng.randrange(2, 9), rng.getrandbits(32))
    env.locate_keys()
    model = env.model

    def candidates(key):
        slots = ref.exact_slots(list(key.to_bytes(16, "little")), model.seed_a, model.seed_b,
                                EXACT_DEPTH)
        return {("exact", way, slot) for way, slot in enumerate(slots)}

    # exact errors in the slots of four keys, chosen so that no lookup reads two of them
    placed = [k for k in keys if k in model.exact_place]
    planted_exact = []
    for key in rng.sample(placed, len(placed)):
        where = ("exact", *model.exact_place[key])
        if all(len(candidates(k) & set(planted_exact + [where])) <= 1 for k in keys):
            planted_exact.append(where)
        if len(planted_exact) == 4:
            break
    for n, where in enumerate(planted_exact):
        env.plant(where, "dbe" if n % 2 else "sbe", rng)

    # action words of bank 0 read by packets
    env.plant(("action", 1, 3), "sbe", rng)
    env.plant(("action", 1, 5), "dbe", rng)

    # every packet has its own index in both arrays, the counters and the meters
    base = 16
    packets = 140
    for p in range(packets):
        for where in [("salu", 0, base + p), ("salu", 1, base + p), ("cnt", base + p),
                      ("mtr", base + p)]:
            r = rng.random()
            if r < 0.15:
                env.plant(where, "sbe", rng)
            elif r < 0.25:
                env.plant(where, "dbe", rng)

    def packet(p, installed=0.7):
        key = rng.choice(keys) if rng.random() < installed else None
        while key is None or (key not in keys and candidates(key) & set(model.errors)):
            key = rng.getrandbits(128)
        phv = random_phv(rng)
        key_bytes = key.to_bytes(16, "little")
        for k in range(16):
            phv = ref.cnt_write_bits(phv, W(k // 4), 24 - 8 * (k % 4), 8, key_bytes[k])
        for cid in (B(9), B(10), H(11), H(12)):
            phv = ref.cnt_write(phv, cid, base + p)
        return env.bench.packet(phv, frame_len=rng.randrange(60, 9000))

    env.bench.ecc_events.clear()
    slots = []
    for p in range(packets):
        slots.append(packet(p))
        if rng.random() < 0.2:
            slots.append((dict(kind=rng.choice([SLOT_NONE, SLOT_DROP])), random_phv(rng)))
    await env.run(slots)

    # reads of planted and clean indices after the traffic
    reads = []
    for p in rng.sample(range(packets), 40):
        reads.append(env.bench.ctrl(CTRL_REG_READ, index=base + p, array=rng.randrange(2)))
        reads.append(env.bench.ctrl(CTRL_CNT_READ, index=base + p))
    await env.run(reads)
    await env.bench.idle(20)
    assert env.bench.ecc_totals() == tuple(model.ecc), (env.bench.ecc_totals(), model.ecc)
    assert min(model.ecc) >= 20, model.ecc
    assert max(e["sbe"] + e["dbe"] for e in env.bench.ecc_events) >= 3, "no cycle with 3 events"
    seen = list(model.dbe_seen)
    for location in env.bench.dbe_locations():
        assert location in seen, location
        seen.remove(location)

    # one packet whose arrays and counter report uncorrectable errors in the cycle of a
    # corrected meter error: the counter, the highest of them, is recorded
    index = 201
    for where in [("salu", 0, index), ("salu", 1, index), ("cnt", index)]:
        env.plant(where, "dbe", rng)
    env.plant(("mtr", index), "sbe", rng)
    base = index
    env.bench.ecc_events.clear()
    await env.run([packet(0, installed=0)])
    await env.bench.idle(20)
    assert [(e["sbe"], e["dbe"], e["dbe_unit"], e["dbe_index"]) for e in env.bench.ecc_events] \
        == [(1, 3, ref.ECC_COUNTER, index)], env.bench.ecc_events

    # a scrub slot reads every RAM at one index: the three action copies report together, and
    # so do both arrays, the counters and the meters
    index = next(i for i in range(210, 256)
                 if not any(("exact", way, i % EXACT_DEPTH) in model.errors for way in range(4)))
    plan = {("exact", 2, index % EXACT_DEPTH): "dbe", ("action", 0, index): "sbe",
            ("action", 1, index): "dbe", ("action", 2, index): "dbe", ("salu", 0, index): "sbe",
            ("salu", 1, index): "dbe", ("cnt", index): "sbe", ("mtr", index): "dbe"}
    for where, err in plan.items():
        env.plant(where, err, rng)
    before = tuple(model.ecc)
    env.bench.ecc_events.clear()
    await env.run([env.bench.ctrl(CTRL_NOP, index=index, kind=SLOT_SCRUB)])
    await env.bench.idle(40)
    assert env.bench.ecc_totals() == (model.ecc[0] - before[0], model.ecc[1] - before[1]) == (3, 5)
    locations = env.bench.dbe_locations()
    assert (ref.ECC_ACTION, index | 2 << 8) in locations, locations
    assert (ref.ECC_METER, index) in locations, locations
    assert (ref.ECC_ACTION, index | 1 << 8) not in locations, locations
    assert (ref.ECC_SALU1, index) not in locations, locations
    assert set(locations) <= {(ref.ECC_ACTION, index | 2 << 8), (ref.ECC_METER, index),
                              (ref.ECC_EXACT, index % EXACT_DEPTH | 2 << 12)}, locations
