"""Slot, configuration and table-channel driver for the lgs_stage testbench."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import stage_ref as ref

LATENCY = 16
# the sample taken at the end of a cycle call already shows the registers
# clocked in that cycle, so a slot sent in call n is seen at call n+13
OUT_OFFSET = LATENCY - 1

SLOT_NONE, SLOT_PKT, SLOT_DROP, SLOT_PUNT, SLOT_CTRL, SLOT_SCRUB = range(6)
(CTRL_NOP, CTRL_REG_READ, CTRL_REG_WRITE, CTRL_CNT_READ, CTRL_METER_CFG, CTRL_TCAM_WRITE,
 CTRL_METER_READ, CTRL_SCRUB) = range(8)
ST_OK, ST_BAD_OPCODE = 0, 6
TBL_INSERT, TBL_DELETE, TBL_SEED = range(3)
CFG_XBAR, CFG_HASH, CFG_POLICY, CFG_ACTION, CFG_SALU = 5, 6, 7, 8, 9


class Layout:
    """Packed struct with its fields listed from the most significant one down."""

    def __init__(self, *fields):
        self.fields = {}
        lsb = sum(width for _, width in fields)
        self.width = lsb
        for name, width in fields:
            lsb -= width
            self.fields[name] = (lsb, width)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            lsb, width = self.fields[name]
            assert 0 <= value < (1 << width), (name, value)
            word |= value << lsb
        return word

    def unpack(self, word):
        return {name: ref.field(word, lsb, width) for name, (lsb, width) in self.fields.items()}


CTRL = Layout(("stage", 4), ("op", 4), ("array", 1), ("clear", 1), ("index", 16), ("status", 4))
META = Layout(("kind", 3), ("epoch", 1), ("port", 2), ("hdr_valid", 64), ("perr", 3),
              ("payload_off", 9), ("frame_len", 14), ("buf_ptr", 9), ("ts_ingress", 32),
              ("ts_pipe", 32), ("csum", 72), ("ctrl", CTRL.width))
CFG = Layout(("valid", 1), ("stage", 4), ("target", 5), ("index", 16), ("chunk", 5),
             ("last", 1), ("data", 96))
TBL_REQ = Layout(("op", 2), ("key", 128), ("action", 8), ("data", 32))
TBL_RSP = Layout(("valid", 1), ("status", 4), ("moves", 4))
ECC_SUM = Layout(("sbe", 4), ("dbe", 4), ("dbe_valid", 1), ("dbe_unit", 3), ("dbe_index", 16))
ST_ECC_ERROR = 10


def slot_value(meta, phv):
    return META.pack(**meta) << ref.PHV_BITS | phv


def split_slot(value):
    return META.unpack(value >> ref.PHV_BITS), value & ((1 << ref.PHV_BITS) - 1)


class StageBench:
    def __init__(self, dut, stage=0):
        self.dut = dut
        self.stage = stage
        self.cycle_count = 0
        self.outputs = {}
        self.ecc_events = []
        self.busy_seen = 0

    async def start(self, watchdog_cycles):
        dut = self.dut
        dut.stage_i.value = self.stage
        dut.slot_i.value = 0
        dut.cfg_i.value = 0
        dut.commit_i.value = 0
        dut.tbl_req_valid_i.value = 0
        dut.tbl_req_i.value = 0
        dut.rst_ni.value = 0
        self.watchdog_cycles = watchdog_cycles
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(20000):
            await self.cycle()
            if int(dut.init_done_o.value):
                return
        raise AssertionError("init_done_o never rose")

    async def cycle(self, slot=None, cfg=None, commit=0):
        """Drive one clock cycle and record what the stage put out."""
        dut = self.dut
        dut.slot_i.value = slot if slot is not None else 0
        dut.cfg_i.value = cfg if cfg is not None else 0
        dut.commit_i.value = commit
        await FallingEdge(dut.clk_i)
        self.cycle_count += 1
        assert self.cycle_count < self.watchdog_cycles, "cycle watchdog expired"
        self.outputs[self.cycle_count] = int(dut.slot_o.value)
        ecc = ECC_SUM.unpack(int(dut.ecc_sum_o.value))
        if ecc["sbe"] or ecc["dbe"]:
            self.ecc_events.append(dict(ecc, cycle=self.cycle_count))
        return self.cycle_count

    # ecc summaries of the cycles with events

    def ecc_totals(self):
        """Corrected and uncorrectable events counted since the list was cleared."""
        return (sum(e["sbe"] for e in self.ecc_events), sum(e["dbe"] for e in self.ecc_events))

    def dbe_locations(self):
        return [(e["dbe_unit"], e["dbe_index"]) for e in self.ecc_events if e["dbe_valid"]]

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    # configuration bus

    def cfg_beats(self, target, index, data, chunks, stage=None):
        stage = self.stage if stage is None else stage
        beats = []
        for c in range(chunks):
            beats.append(CFG.pack(valid=1, stage=stage, target=target, index=index, chunk=c,
                                  last=int(c == chunks - 1),
                                  data=ref.field(data, 96 * c, 96)))
        return beats

    async def configure(self, target, index, data, chunks=1, stage=None):
        for beat in self.cfg_beats(target, index, data, chunks, stage):
            await self.cycle(cfg=beat)

    async def commit(self, bank):
        await self.cycle(commit=0b100 | bank << 1)
        busy_cycles = 0
        while True:
            await self.cycle()
            if not int(self.dut.commit_busy_o.value):
                break
            busy_cycles += 1
        await self.cycle(commit=0b001)
        self.busy_seen = busy_cycles
        return busy_cycles

    # table channel

    async def table(self, op, key=0, action=0, data=0):
        dut = self.dut
        while not int(dut.tbl_req_ready_o.value):
            await self.cycle()
        dut.tbl_req_valid_i.value = 1
        dut.tbl_req_i.value = TBL_REQ.pack(op=op, key=key, action=action, data=data)
        await self.cycle()
        dut.tbl_req_valid_i.value = 0
        for _ in range(200):
            rsp = TBL_RSP.unpack(int(dut.tbl_rsp_o.value))
            if rsp["valid"]:
                return rsp
            await self.cycle()
        raise AssertionError("no table response")

    # slots

    def packet(self, phv, epoch=0, hdr_valid=0, frame_len=64, ts_pipe=0, **extra):
        meta = dict(kind=SLOT_PKT, epoch=epoch, hdr_valid=hdr_valid, frame_len=frame_len,
                    ts_pipe=ts_pipe)
        meta.update(extra)
        return meta, phv

    def ctrl(self, op, index=0, array=0, clear=0, operand=0, stage=None, kind=SLOT_CTRL):
        ctrl = CTRL.pack(stage=self.stage if stage is None else stage, op=op, array=array,
                         clear=clear, index=index, status=0)
        phv = 0
        for i in range(8):
            phv = ref.cnt_write(phv, ref.cnt(2, i), ref.field(operand, 32 * i, 32))
        return dict(kind=kind, ctrl=ctrl), phv

    async def send(self, slots, gap=0):
        """Send (meta, phv) pairs back to back and return their input cycles."""
        cycles = []
        for meta, phv in slots:
            cycles.append(await self.cycle(slot=slot_value(meta, phv)))
            for _ in range(gap):
                await self.cycle()
        return cycles

    async def collect(self, cycles):
        last = max(cycles) + OUT_OFFSET
        while self.cycle_count < last:
            await self.cycle()
        return [split_slot(self.outputs[c + OUT_OFFSET]) for c in cycles]
