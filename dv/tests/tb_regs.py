import cocotb
import env  # noqa: F401, before the model imports
from cocotb.triggers import FallingEdge, ReadOnly

from env import regs
from env.axil import Axil, RawAxil
from env.harness import Harness
from env.monitor import SLOT_SCRUB, SlotMonitor

ALL_ONES = 0xFFFFFFFF
READY_OUTPUTS = ("s_axil_awready", "s_axil_wready", "s_axil_arready")
RESPONSE_OUTPUTS = ("s_axil_bvalid", "s_axil_rvalid")
SCRUB_WRAP = 1 << 14
SCRUB_WINDOW = 640
SCRUB_SETTLE = 64
SCRUB_RATE_TAG = "scrub rate:"


def readies(dut):
    values = {name: int(getattr(dut, name).value) for name in READY_OUTPUTS + RESPONSE_OUTPUTS}
    for p in range(4):
        values[f"s{p}_axis_tready"] = int(getattr(dut, f"s{p}_axis_tready").value)
    return values


async def reset_with_pending_access(dut, harness, tag):
    """Reset, then hold a read of ID and a write of IRQ_ENABLE pending through the sweep.

    Every cycle until the handshakes is checked for ready or response outputs. Returns the
    cycles of the first tready, the read and the write handshakes, and the read data.
    """
    await harness.reset(cycles=6)
    seen = {}
    first_tready = ar_cycle = aw_cycle = w_cycle = None
    rdata = rresp = bresp = None
    dut.s_axil_araddr.value = regs.ID
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    dut.s_axil_awaddr.value = regs.IRQ_ENABLE
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = tag
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    start = harness.cycle
    while rdata is None or bresp is None:
        await ReadOnly()
        now = readies(dut)
        if first_tready is None and any(now[f"s{p}_axis_tready"] for p in range(4)):
            first_tready = harness.cycle
            assert all(now[f"s{p}_axis_tready"] for p in range(4)), f"tready not on every port: {now}"
        if first_tready is None:
            for name in READY_OUTPUTS + RESPONSE_OUTPUTS:
                if now[name]:
                    seen.setdefault(name, harness.cycle)
        ar_now = ar_cycle is None and now["s_axil_arready"]
        aw_now = aw_cycle is None and now["s_axil_awready"]
        w_now = w_cycle is None and now["s_axil_wready"]
        if ar_now:
            ar_cycle = harness.cycle
        if aw_now:
            aw_cycle = harness.cycle
        if w_now:
            w_cycle = harness.cycle
        r_done = rdata is None and now["s_axil_rvalid"]
        b_done = bresp is None and now["s_axil_bvalid"]
        if r_done:
            rdata, rresp = int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)
        if b_done:
            bresp = int(dut.s_axil_bresp.value)
        await FallingEdge(dut.clk)
        if ar_now:
            dut.s_axil_arvalid.value = 0
        if aw_now:
            dut.s_axil_awvalid.value = 0
        if w_now:
            dut.s_axil_wvalid.value = 0
        if r_done:
            dut.s_axil_rready.value = 0
        if b_done:
            dut.s_axil_bready.value = 0
        assert harness.cycle - start < 80000, "no handshake after reset"
    assert not seen, f"outputs asserted during reset or sweep: {seen}"
    return first_tready, ar_cycle, aw_cycle, w_cycle, rdata, rresp, bresp


@cocotb.test()
async def reset_sweep_and_first_access(dut):
    """Nothing is accepted in reset or in the sweep; a pending access goes in the first cycle."""
    harness = Harness(dut, watchdog_cycles=200000)
    axil_raw = RawAxil(dut, harness)
    for round_number, tag in enumerate((0x2, 0x1)):
        result = await reset_with_pending_access(dut, harness, tag)
        first_tready, ar_cycle, aw_cycle, w_cycle, rdata, rresp, bresp = result
        dut._log.info("reset %d: tready at %d, AR at %d, AW at %d, W at %d", round_number,
                      first_tready, ar_cycle, aw_cycle, w_cycle)
        assert rdata == regs.ID_VALUE and rresp == regs.RESP_OKAY, f"ID read {rdata:#x} resp {rresp}"
        assert bresp == regs.RESP_OKAY, f"IRQ_ENABLE write resp {bresp}"
        assert ar_cycle - first_tready <= 1, "read not accepted in the first cycle after the sweep"
        assert aw_cycle - first_tready <= 1 and w_cycle - first_tready <= 1, \
            "write not accepted in the first cycle after the sweep"
        data, resp, _ = await axil_raw.read(regs.IRQ_ENABLE)
        assert (data, resp) == (tag, regs.RESP_OKAY), f"IRQ_ENABLE reads {data:#x}"
        data, resp, _ = await axil_raw.read(regs.STATUS)
        assert data == regs.STATUS_READY, f"STATUS after reset {data:#x}"


@cocotb.test()
async def register_reset_values(dut):
    """Every register reads its reset value with OKAY after the sweep."""
    harness = Harness(dut, watchdog_cycles=200000)
    axil = Axil(dut)
    await harness.start()
    errors = []
    for name, offset, access, reset in regs.register_table(harness.params):
        data, resp = await axil.read(offset)
        expected = 0 if reset is None else reset
        if (data, resp) != (expected, regs.RESP_OKAY):
            errors.append(f"{name} @0x{offset:04x}: read {data:#010x} resp {resp}, "
                          f"expected {expected:#010x} OKAY")
    assert int(dut.irq.value) == 0, "irq after reset"
    assert not errors, "\n".join(errors)


@cocotb.test()
async def register_access_types(dut):
    """RO, WO, RW, W1C, WC behaviour, unmapped offsets and ignored address bits."""
    harness = Harness(dut, watchdog_cycles=300000)
    axil = Axil(dut)
    await harness.start()
    table = regs.register_table(harness.params)
    errors = []

    def check(what, got, expected):
        if got != expected:
            errors.append(f"{what}: got {got}, expected {expected}")

    # read-only and clear-on-write registers keep their value
    for name, offset, access, reset in table:
        if access in ("RO", "WC", "W1C"):
            for pattern in (ALL_ONES, 0x5A5A5A5A, 0):
                check(f"{name} write resp", await axil.write(offset, pattern), regs.RESP_OKAY)
                check(f"{name} after write {pattern:#x}", await axil.read(offset),
                      (reset, regs.RESP_OKAY))

    # write-only registers read zero
    for name, offset, access, reset in table:
        if access == "WO":
            check(f"{name} read", await axil.read(offset), (0, regs.RESP_OKAY))

    # STATUS: READY read-only, CMD_OVF clear-only
    check("STATUS write", await axil.write(regs.STATUS, ALL_ONES), regs.RESP_OKAY)
    check("STATUS after write", await axil.read(regs.STATUS), (regs.STATUS_READY, regs.RESP_OKAY))

    # read-write registers
    check("IRQ_ENABLE all ones", await axil.write(regs.IRQ_ENABLE, ALL_ONES), regs.RESP_OKAY)
    check("IRQ_ENABLE readback", await axil.read(regs.IRQ_ENABLE),
          (regs.IRQ_ECC_DBE | regs.IRQ_CMD_OVF, regs.RESP_OKAY))
    assert int(dut.irq.value) == 0, "irq with every source enabled and no status"
    await axil.write(regs.IRQ_ENABLE, 0)
    check("IRQ_ENABLE cleared", await axil.read(regs.IRQ_ENABLE), (0, regs.RESP_OKAY))

    # descriptor assembly through CMD_DATA, CMD_LEVEL and CMD_CTRL
    for words in (1, 2, 3):
        await axil.write(regs.CMD_DATA, 0)
        level, _ = await axil.read(regs.CMD_LEVEL)
        check(f"CMD_WORDS after {words} writes", (level >> 8) & 0x3, words)
    await axil.write(regs.CMD_CTRL, regs.CMD_CTRL_DISCARD)
    check("CMD_LEVEL after discard", await axil.read(regs.CMD_LEVEL), (0, regs.RESP_OKAY))
    check("RSP_POP on empty", await axil.write(regs.RSP_POP, 0), regs.RESP_OKAY)
    check("RSP_STATUS empty", await axil.read(regs.RSP_STATUS), (0, regs.RESP_OKAY))

    # unmapped offsets
    for offset in regs.unmapped_offsets(harness.params):
        check(f"unmapped read 0x{offset:04x}", await axil.read(offset), (0, regs.RESP_DECERR))
        check(f"unmapped write 0x{offset:04x}", await axil.write(offset, ALL_ONES), regs.RESP_DECERR)

    # every register still at reset after the writes above
    for name, offset, access, reset in table:
        if reset is not None:
            check(f"{name} at the end", await axil.read(offset), (reset, regs.RESP_OKAY))

    # the scrubber runs once SCRUB_INTERVAL is written, and stops again at zero
    for value in (0x1234, 0x3FF, 16):
        await axil.write(regs.SCRUB_INTERVAL, value)
        check(f"SCRUB_INTERVAL {value:#x}", await axil.read(regs.SCRUB_INTERVAL), (value, regs.RESP_OKAY))
    await harness.cycles(40 * 16)
    await axil.write(regs.SCRUB_INTERVAL, 0)
    index, _ = await axil.read(regs.SCRUB_INDEX)
    if not 38 <= index <= 42:
        errors.append(f"SCRUB_INDEX {index} after about 40 intervals of 16 cycles")
    await harness.cycles(100)
    check("SCRUB_INDEX after the scrubber stops", await axil.read(regs.SCRUB_INDEX), (index, regs.RESP_OKAY))
    assert int(dut.irq.value) == 0, "irq raised"
    assert not errors, "\n".join(errors)


@cocotb.test()
async def address_low_bits_ignored(dut):
    """Address bits [1:0] select nothing; pin-level accesses only, without the master."""
    harness = Harness(dut, watchdog_cycles=100000)
    raw_axil = RawAxil(dut, harness)
    await harness.start()
    errors = []
    for low in (0, 1, 2, 3):
        data, resp, _ = await raw_axil.read(regs.ID + low)
        if (data, resp) != (regs.ID_VALUE, regs.RESP_OKAY):
            errors.append(f"ID at +{low}: {data:#x} resp {resp}")
        resp, _, _ = await raw_axil.write(regs.IRQ_ENABLE + low, regs.IRQ_CMD_OVF)
        data, rresp, _ = await raw_axil.read(regs.IRQ_ENABLE)
        if (resp, data, rresp) != (regs.RESP_OKAY, regs.IRQ_CMD_OVF, regs.RESP_OKAY):
            errors.append(f"IRQ_ENABLE written at +{low}: resp {resp}, reads {data:#x}")
        await raw_axil.write(regs.IRQ_ENABLE, 0)
        data, _, _ = await raw_axil.read(regs.IRQ_ENABLE)
        if data != 0:
            errors.append(f"IRQ_ENABLE not cleared after +{low}")
    assert not errors, "\n".join(errors)


def scrub_bounds(window, interval):
    """Lowest and highest number of scrub slots that a run of `window` cycles may issue.

    No cycle count is stated from a SCRUB_INTERVAL write to the restart of the interval
    count, nor from a read handshake to the sampled index. The run is therefore bounded by
    two writes of the register, whose delays are the same and cancel, and the index is read
    only after the scrubber has stopped. Register reads are not commands and take no control
    slot, and none falls inside the run anyway. With no command waiting, the slots fall
    exactly `interval` cycles apart, the first one at most one interval after the restart,
    which leaves two counts: ceil(window / interval) - 1 and ceil(window / interval).
    """
    most = -(-window // interval)
    return most - 1, most


async def write_handshake(raw_axil, address, value):
    resp, aw_cycle, w_cycle = await raw_axil.write(address, value)
    assert resp == regs.RESP_OKAY, f"write 0x{address:04x}: resp {resp}"
    return max(aw_cycle, w_cycle)


async def read_index(raw_axil):
    data, resp, _ = await raw_axil.read(regs.SCRUB_INDEX)
    assert resp == regs.RESP_OKAY, f"SCRUB_INDEX read: resp {resp}"
    return data


@cocotb.test()
async def scrub_rate(dut):
    """Without traffic or commands, SCRUB_INDEX advances by one slot every SCRUB_INTERVAL
    cycles at intervals 1 to 8, and the scrub slots leave the parser that far apart."""
    harness = Harness(dut, watchdog_cycles=200000)
    raw_axil = RawAxil(dut, harness)
    monitor = SlotMonitor(dut, harness)
    await harness.start()
    rate_errors = []
    for interval in range(1, 9):
        await write_handshake(raw_axil, regs.SCRUB_INTERVAL, 0)
        await harness.cycles(8)
        first_index = await read_index(raw_axil)
        assert first_index < SCRUB_WRAP, f"SCRUB_INDEX {first_index:#x} above bit 13"

        # run window between the handshakes of the two writes
        start = await write_handshake(raw_axil, regs.SCRUB_INTERVAL, interval)
        while harness.cycle < start + SCRUB_WINDOW - 1:
            await FallingEdge(dut.clk)
        stop = await write_handshake(raw_axil, regs.SCRUB_INTERVAL, 0)
        window = stop - start
        await harness.cycles(SCRUB_SETTLE)
        last_index = await read_index(raw_axil)
        await harness.cycles(SCRUB_SETTLE)
        assert await read_index(raw_axil) == last_index, \
            f"interval {interval}: SCRUB_INDEX moves after SCRUB_INTERVAL was written 0"

        issued = (last_index - first_index) % SCRUB_WRAP
        low, high = scrub_bounds(window, interval)
        slots = [slot for slot in monitor.slots if slot.kind == SLOT_SCRUB and slot.cycle > start]
        indices = [slot.index % SCRUB_WRAP for slot in slots]
        expected_indices = [(first_index + n) % SCRUB_WRAP for n in range(issued)]
        gaps = sorted({b.cycle - a.cycle for a, b in zip(slots, slots[1:])})
        dut._log.info("interval %d: %d slots in %d cycles (expected %d to %d), "
                      "%d at the parser output, gaps %s", interval, issued, window, low, high,
                      len(slots), gaps)
        if not low <= issued <= high:
            rate_errors.append(f"interval {interval}: SCRUB_INDEX advanced {issued} in {window} "
                               f"cycles, expected {low} to {high}")
        if indices != expected_indices:
            rate_errors.append(f"interval {interval}: {len(slots)} scrub slots at the parser output "
                               f"from index {indices[0] if indices else None}, against {issued} "
                               f"from {first_index}")
        if gaps and gaps != [interval]:
            rate_errors.append(f"interval {interval}: scrub slots {gaps} cycles apart")
        monitor.slots.clear()

    assert not rate_errors, SCRUB_RATE_TAG + " " + "; ".join(rate_errors)
