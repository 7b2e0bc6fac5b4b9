import os

from cocotb import simulator
from cocotb.handle import _make_sim_object
from cocotb.triggers import FallingEdge, ReadWrite
from cocotb.types import LogicArray
from lgsmodel.crc import exact_index_pair, exact_way_indices

EXACT = "exact"
ACTION = "action"
SALU0 = "salu0"
SALU1 = "salu1"
COUNTER = "counter"
METER = "meter"
TABLES = (EXACT, ACTION, SALU0, SALU1, COUNTER, METER)

# ECC_DBE_LOC.UNIT codes
UNIT_CODE = {EXACT: 0, ACTION: 1, SALU0: 2, SALU1: 3, COUNTER: 4, METER: 5}

ACTION_WORDS = 256
COUNTERS = 1024
METERS = 512
EXACT_WAYS = 4
ACTION_COPIES = 3

# exact way entry fields
ENTRY_DATA_BITS = 169
ENTRY_KEY_LSB = 40
ENTRY_VALID_BIT = 168


def dbe_loc(stage, table, index):
    """Expected ECC_DBE_LOC for an uncorrectable word."""
    return 1 << 31 | (stage & 0xF) << 24 | UNIT_CODE[table] << 16 | (index & 0xFFFF)


def exact_index(way, slot):
    return way << 12 | slot


def action_index(copy, word):
    return copy << 8 | word


def decode_entry(word):
    """(valid, key, action, data) of a stored exact way word, check bits ignored."""
    return ((word >> ENTRY_VALID_BIT) & 1, (word >> ENTRY_KEY_LSB) & (2**128 - 1),
            (word >> 32) & 0xFF, word & 0xFFFFFFFF)


class Backdoor:
    """Reads and bit flips in the RAM arrays of the ECC-protected tables of every stage.

    A location is (table, stage, unit, index), where unit is the way of an exact table, the
    copy of the action RAM (0 shadow, 1 bank 0, 2 bank 1) and zero otherwise. Indices are
    taken modulo the depth of the RAM, as the scrubber does.
    """

    def __init__(self, dut, params):
        self.dut = dut
        self.top = dut.u_top
        self.params = params
        self.depth = {EXACT: params["EXACT_DEPTH"], ACTION: ACTION_WORDS,
                      SALU0: params["SALU_DEPTH"], SALU1: params["SALU_DEPTH"],
                      COUNTER: COUNTERS, METER: METERS}
        self._arrays = {}
        self.planted = {}
        self.flipped = {}

    def stage(self, stage):
        """Scope of one stage, which in a hierarchical build is a model of its own."""
        blocks = dict(pair.split("=") for pair in os.environ.get("LGS_HIER_BLOCKS", "").split())
        if "lgs_stage" not in blocks:
            return self.top.g_stage[stage].u_stage
        name = f"{self.top._path}.g_stage[{stage}].u_stage.{blocks['lgs_stage']}"
        handle = simulator.get_root_handle(name)
        if handle is None:
            raise AttributeError(f"no stage model {name}")
        return _make_sim_object(handle)

    def units(self, table):
        return range({EXACT: EXACT_WAYS, ACTION: ACTION_COPIES}.get(table, 1))

    def array(self, table, stage, unit=0):
        key = (table, stage, unit)
        if key not in self._arrays:
            st = self.stage(stage)
            if table == EXACT:
                ram = st.u_exact.g_way[unit].u_ram
            elif table == ACTION:
                ram = st.u_action.u_mem.g_copy[unit].u_copy.u_ram
            elif table in (SALU0, SALU1):
                ram = st.g_salu[int(table[-1])].u_salu.u_ram
            elif table == COUNTER:
                ram = st.u_cntmtr.u_cnt.u_ram
            else:
                ram = st.u_cntmtr.u_mtr.u_ram
            # Verilator shows the array in the wrapper itself, without the generate scope
            try:
                self._arrays[key] = ram.g_flop.mem_q
            except AttributeError:
                self._arrays[key] = ram.mem_q
        return self._arrays[key]

    def locations(self, table, index):
        """Every (table, stage, unit, index) of one table at one scrub index."""
        index %= self.depth[table]
        return [(table, stage, unit, index)
                for stage in range(self.params["NUM_STAGES"]) for unit in self.units(table)]

    def width(self, table, stage=0, unit=0):
        return len(self.array(table, stage, unit)[0].value)

    def read(self, table, stage, unit, index):
        return int(self.array(table, stage, unit)[index % self.depth[table]].value)

    async def write(self, table, stage, unit, index, value):
        """Deposit a word between clock edges, where no RAM write can race it."""
        await FallingEdge(self.dut.clk)
        handle = self.array(table, stage, unit)[index % self.depth[table]]
        handle.value = LogicArray.from_unsigned(value, len(handle.value))
        await ReadWrite()

    async def flip(self, location, bits):
        """Flip the given bits of one stored word; remembers the word before the first flip."""
        table, stage, unit, index = location
        index %= self.depth[table]
        location = (table, stage, unit, index)
        old = self.read(*location)
        self.planted.setdefault(location, old)
        mask = 0
        for bit in bits:
            mask |= 1 << bit
        self.flipped[location] = self.read(*location) ^ mask
        await self.write(*location, self.flipped[location])
        return old

    async def plant_sbe(self, location, bit=0):
        return await self.flip(location, [bit])

    async def plant_dbe(self, location):
        # bits 0 and 1 of every stored word share one SECDED code word
        return await self.flip(location, [0, 1])

    def original(self, location):
        return self.planted[location]

    def damaged(self):
        """Planted locations that still hold their error.

        A meter word is rewritten with a refill by every access, so it counts as repaired once
        it no longer holds the flipped value. Every other word must be back to its old value.
        """
        out = []
        for loc, old in self.planted.items():
            word = self.read(*loc)
            if (word == self.flipped[loc]) if loc[0] == METER else (word != old):
                out.append(loc)
        return out

    def forget(self):
        self.planted.clear()
        self.flipped.clear()

    # exact table

    def exact_slots(self, key, seed_a=0, seed_b=0):
        a, b = exact_index_pair(bytes(key), seed_a, seed_b)
        return exact_way_indices(a, b, self.params["EXACT_DEPTH"])

    def find_key(self, stage, key, seed_a=0, seed_b=0):
        """(way, slot) of an installed key in the way RAMs, or None when it is not in a way."""
        want = int.from_bytes(bytes(key), "little")
        for way, slot in enumerate(self.exact_slots(key, seed_a, seed_b)):
            valid, stored, _, _ = decode_entry(self.read(EXACT, stage, way, slot))
            if valid and stored == want:
                return way, slot
        return None
