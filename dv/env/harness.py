import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

CLOCK_NS = 2


PARAM_DEFAULTS = {"NUM_STAGES": 8, "EXACT_DEPTH": 1024, "TCAM_ENTRIES": 128, "SALU_DEPTH": 4096}


def build_params(dut):
    """Parameters of the build, passed by the pytest entry as plusargs."""
    params = {}
    for name, default in PARAM_DEFAULTS.items():
        if name in cocotb.plusargs:
            params[name] = int(cocotb.plusargs[name])
        else:
            try:
                params[name] = int(getattr(dut, name).value)
            except AttributeError:
                params[name] = default
    return params


class WatchdogExpired(AssertionError):
    pass


class Harness:
    """Clock, reset, cycle count and watchdog of one lgs_tb instance."""

    def __init__(self, dut, watchdog_cycles):
        self.dut = dut
        self.limit = watchdog_cycles
        self.reset_count = 0
        self.ready_cycle = None
        self.params = build_params(dut)
        dut.rst_n.value = 0
        self._idle_inputs()
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        self.origin = get_sim_time("ns")
        cocotb.start_soon(self._watchdog())

    def _idle_inputs(self):
        dut = self.dut
        for p in range(4):
            getattr(dut, f"s{p}_axis_tvalid").value = 0
            getattr(dut, f"s{p}_axis_tlast").value = 0
            getattr(dut, f"s{p}_axis_tkeep").value = 0
            getattr(dut, f"s{p}_axis_tuser").value = 0
            getattr(dut, f"s{p}_axis_tdata").value = 0
            getattr(dut, f"m{p}_axis_tready").value = 0
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            getattr(dut, f"s_axil_{name}").value = 0
        for name in ("awaddr", "awprot", "wdata", "wstrb", "araddr", "arprot"):
            getattr(dut, f"s_axil_{name}").value = 0

    @property
    def cycle(self):
        """Rising edges since this harness started."""
        return int((get_sim_time("ns") - self.origin) // CLOCK_NS)

    async def _watchdog(self):
        while self.cycle < self.limit:
            await Timer((self.limit - self.cycle) * CLOCK_NS, unit="ns")
        raise WatchdogExpired(f"watchdog: {self.limit} cycles")

    def extend(self, cycles):
        self.limit = max(self.limit, self.cycle + cycles)

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def assert_reset(self):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.reset_count += 1
        self.ready_cycle = None

    async def release_reset(self, cycles=4):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def reset(self, cycles=4):
        """Hold rst_n low for some cycles, release it on a falling edge."""
        await self.assert_reset()
        await self.release_reset(cycles)

    def ready_now(self):
        return all(int(getattr(self.dut, f"s{p}_axis_tready").value) for p in range(4))

    async def wait_ready(self, limit=80000):
        """Wait for the end of the table sweep, seen as ingress tready on every port."""
        start = self.cycle
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.rst_n.value) and self.ready_now():
                self.ready_cycle = self.cycle
                return self.cycle - start
            assert self.cycle - start < limit, "table sweep did not finish"

    async def start(self, cycles=4):
        await self.reset(cycles)
        return await self.wait_ready()
