from lgsmodel.model import Model

from .axil import Axil, WriteMonitor
from .harness import Harness
from .lgs import Lgs
from .mac import MacSource
from .monitor import SlotMonitor
from .scoreboard import Scoreboard
from .tm import TmSink


class Env:
    """Everything around one lgs_tb: drivers, sinks, monitor, model and scoreboard."""

    def __init__(self, dut, watchdog_cycles, seed=1, scapy_check=True):
        self.dut = dut
        self.harness = Harness(dut, watchdog_cycles)
        self.params = self.harness.params
        self.model = Model(num_stages=self.params["NUM_STAGES"],
                           exact_depth=self.params["EXACT_DEPTH"],
                           tcam_entries=self.params["TCAM_ENTRIES"],
                           salu_depth=self.params["SALU_DEPTH"])
        self.axil = Axil(dut)
        self.lgs = Lgs(self.axil, self.params, model=self.model)
        self.sources = [MacSource(dut, p, self.harness) for p in range(4)]
        self.sinks = [TmSink(dut, p, self.harness, seed=seed * 16 + p) for p in range(4)]
        self.monitor = SlotMonitor(dut, self.harness)
        self.writes = WriteMonitor(dut, self.harness)
        self.scoreboard = Scoreboard(self.harness, self.model, self.sources, self.sinks,
                                     self.monitor, writes=self.writes, scapy_check=scapy_check)

    async def start(self):
        return await self.harness.start()

    async def reset(self):
        """Reset the block alone, in whatever state the traffic is."""
        await self.harness.assert_reset()
        self.scoreboard.restart()
        await self.harness.release_reset()
        return await self.harness.wait_ready()

    async def finish(self, discards_allowed=0, read_back=True):
        """Drain the traffic, then check the invariants that every test shares.

        The ECC counters are compared with the model unless errors were planted through the
        backdoor, which the model does not see.
        """
        scoreboard = self.scoreboard
        await scoreboard.drain()
        if scoreboard.allow_buffer_drops:
            await scoreboard.settle_buffer_drops(self.lgs)
        scoreboard.check_accounting()
        if read_back:
            await scoreboard.read_back_state(self.lgs)
        scoreboard.check_ecc = getattr(self, "backdoor", None) is None
        await scoreboard.check_counters(self.lgs)
        scoreboard.check_sinks(discards_allowed)
        scoreboard.assert_clean()
