import logging
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Edge, FallingEdge, First, ReadOnly
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from . import regs


class Axil:
    """32-bit register access through the cocotbext-axi AXI4-Lite master."""

    def __init__(self, dut):
        self.dut = dut
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                    reset_active_level=False)
        for side in (self.master.write_if, self.master.read_if):
            side.log.setLevel(logging.WARNING)
        self.log = []

    async def read(self, address):
        """Return (data, resp)."""
        rsp = await self.master.read(address, 4)
        data = int.from_bytes(rsp.data, "little")
        self.log.append(("R", address, data, int(rsp.resp)))
        return data, int(rsp.resp)

    async def write(self, address, value):
        """Return resp."""
        rsp = await self.master.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        self.log.append(("W", address, value, int(rsp.resp)))
        return int(rsp.resp)

    def init_writes(self, writes):
        """Queue (address, value) writes back to back, in order, without waiting for them."""
        return [(address, value,
                 self.master.init_write(address, (value & 0xFFFFFFFF).to_bytes(4, "little")))
                for address, value in writes]

    async def write_done(self, write):
        """Resp of a write queued by init_writes."""
        address, value, event = write
        await event.wait()
        resp = int(event.data.resp)
        self.log.append(("W", address, value, resp))
        return resp

    async def write_many(self, writes):
        """Issue (address, value) writes back to back, in order; return their resps."""
        return [await self.write_done(write) for write in self.init_writes(writes)]

    async def read_many_ok(self, addresses):
        """Issue reads back to back, in order; return their data, every resp being OKAY."""
        events = [self.master.init_read(address, 4) for address in addresses]
        out = []
        for address, event in zip(addresses, events):
            await event.wait()
            data, resp = int.from_bytes(event.data.data, "little"), int(event.data.resp)
            self.log.append(("R", address, data, resp))
            assert resp == regs.RESP_OKAY, f"read 0x{address:04x}: resp {resp}"
            out.append(data)
        return out

    async def read_ok(self, address):
        data, resp = await self.read(address)
        assert resp == regs.RESP_OKAY, f"read 0x{address:04x}: resp {resp}"
        return data

    async def write_ok(self, address, value):
        resp = await self.write(address, value)
        assert resp == regs.RESP_OKAY, f"write 0x{address:04x}: resp {resp}"


class RawAxil:
    """Pin-level AXI4-Lite accesses for exact timing and unaligned addresses.

    The cocotbext-axi master takes every response it sees on the B and R channels, so the
    two must never be used on one instance.
    """

    def __init__(self, dut, harness):
        self.dut = dut
        self.harness = harness

    def _set(self, name, value):
        getattr(self.dut, f"s_axil_{name}").value = value

    def _get(self, name):
        return int(getattr(self.dut, f"s_axil_{name}").value)

    async def read(self, address, limit=1000):
        """Return (data, resp, cycle of the address handshake)."""
        await FallingEdge(self.dut.clk)
        self._set("araddr", address)
        self._set("arprot", 0)
        self._set("arvalid", 1)
        self._set("rready", 1)
        accepted = None
        start = self.harness.cycle
        while True:
            await ReadOnly()
            if accepted is None and self._get("arready"):
                accepted = self.harness.cycle
            done = self._get("rvalid")
            if done:
                data, resp = self._get("rdata"), self._get("rresp")
            await FallingEdge(self.dut.clk)
            if accepted is not None:
                self._set("arvalid", 0)
            if done:
                self._set("rready", 0)
                return data, resp, accepted
            assert self.harness.cycle - start < limit, "AXI4-Lite read timed out"

    async def write(self, address, value, limit=1000):
        """Return (resp, cycle of the address handshake, cycle of the data handshake)."""
        await FallingEdge(self.dut.clk)
        self._set("awaddr", address)
        self._set("awprot", 0)
        self._set("awvalid", 1)
        self._set("wdata", value & 0xFFFFFFFF)
        self._set("wstrb", 0xF)
        self._set("wvalid", 1)
        self._set("bready", 1)
        aw_cycle = w_cycle = None
        start = self.harness.cycle
        while True:
            await ReadOnly()
            aw_now = aw_cycle is None and self._get("awready")
            w_now = w_cycle is None and self._get("wready")
            if aw_now:
                aw_cycle = self.harness.cycle
            if w_now:
                w_cycle = self.harness.cycle
            bvalid, bresp = self._get("bvalid"), self._get("bresp")
            await FallingEdge(self.dut.clk)
            if aw_cycle is not None:
                self._set("awvalid", 0)
            if w_cycle is not None:
                self._set("wvalid", 0)
            if bvalid:
                self._set("bready", 0)
                return bresp, aw_cycle, w_cycle
            assert self.harness.cycle - start < limit, "AXI4-Lite write timed out"


@dataclass
class Write:
    cycle: int
    address: int
    data: int


class WriteMonitor:
    """Write handshakes at the port, whoever drives them.

    A write is recorded in the cycle in which the later of its AW and W handshakes takes
    place, the two channels being paired in order.
    """

    def __init__(self, dut, harness):
        self.dut = dut
        self.harness = harness
        self.on_write = None
        cocotb.start_soon(self._run())

    def _get(self, name):
        return int(getattr(self.dut, f"s_axil_{name}").value)

    async def _run(self):
        dut = self.dut
        addresses, data = deque(), deque()
        sampled = False
        while True:
            if not sampled:
                await FallingEdge(dut.clk)
                await ReadOnly()
            sampled = False
            if not int(dut.rst_n.value):
                addresses.clear()
                data.clear()
                await Edge(dut.rst_n)
                continue
            cycle = self.harness.cycle
            aw_valid, w_valid = self._get("awvalid"), self._get("wvalid")
            if aw_valid and self._get("awready"):
                addresses.append((cycle, self._get("awaddr")))
            if w_valid and self._get("wready"):
                data.append((cycle, self._get("wdata")))
            while addresses and data:
                (aw_cycle, address), (w_cycle, value) = addresses.popleft(), data.popleft()
                write = Write(max(aw_cycle, w_cycle), address, value)
                if self.on_write is not None:
                    self.on_write(write)

            # idle channels: sleep until a valid rises
            if not aw_valid and not w_valid:
                await First(Edge(dut.s_axil_awvalid), Edge(dut.s_axil_wvalid))

                # a valid driven at a falling edge is sampled in that cycle
                await ReadOnly()
                sampled = not int(dut.clk.value)
