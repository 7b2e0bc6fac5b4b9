from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge
from lgsmodel import encoder as enc
from lgsmodel.calls import Calls

from . import regs

RSP_VALID = 1 << 31


class CommandFailed(AssertionError):
    pass


class Lgs:
    """Firmware driver: descriptors through CMD_DATA, responses from the response FIFO.

    With a model attached, the model executes each descriptor just before it is pushed,
    and the response of the block is checked against the model's expectation.
    """

    def __init__(self, axil, params, model=None):
        self.axil = axil
        self.params = params
        self.model = model
        self.calls = Calls()
        self.tag = 0
        self.history = []
        self.overflows = 0

    # registers

    async def read(self, address):
        return await self.axil.read_ok(address)

    async def write(self, address, value):
        await self.axil.write_ok(address, value)

    # descriptors and responses

    async def push(self, descriptor):
        """Write the four words of one descriptor; return the resp of the fourth write."""
        words = descriptor.words() if isinstance(descriptor, enc.Descriptor) else list(descriptor)
        return (await self.push_many([words]))[0]

    async def push_many(self, descriptors):
        """Write the words of several descriptors back to back; return each fourth write's resp."""
        writes = [(regs.CMD_DATA, word) for words in descriptors for word in words]
        resps = await self.axil.write_many(writes)
        out = []
        for first in range(0, len(resps), 4):
            assert resps[first:first + 3] == [regs.RESP_OKAY] * 3, \
                f"descriptor word writes got resps {resps[first:first + 3]}"
            if resps[first + 3] == regs.RESP_SLVERR:
                self.overflows += 1
            out.append(resps[first + 3])
        return out

    async def pop(self, read_data=True, limit=100000):
        """Wait for the head response, read it and pop it.

        The data words are skipped when read_data is false, for responses that carry none.
        """
        for _ in range(limit):
            status = await self.read(regs.RSP_STATUS)
            if status & RSP_VALID:
                break
        else:
            raise CommandFailed("no response")
        data = await self.axil.read_many_ok(regs.RSP_DATA) if read_data else [0] * 4
        await self.write(regs.RSP_POP, 0)
        return enc.decode_response(status, data)

    def _tagged(self, descriptors):
        for d in descriptors:
            if isinstance(d, enc.Descriptor):
                self.tag = (self.tag + 1) & 0xFF
                d.tag = self.tag
        return descriptors

    async def run(self, descriptors, batch=8):
        """Execute descriptors in order, one response each; return the responses.

        Up to `batch` descriptors are pushed before their responses are read, which stays
        below the 16 entries of each FIFO.
        """
        items = self._tagged(list(descriptors))
        responses = []
        for first in range(0, len(items), batch):
            pending = []
            for d in items[first:first + batch]:
                words = d.words() if isinstance(d, enc.Descriptor) else list(d)
                expect = self.model.execute([words])[0] if self.model is not None else None
                pending.append((words, expect))
            resps = await self.push_many([words for words, _ in pending])
            assert resps == [regs.RESP_OKAY] * len(pending), f"descriptor writes got resps {resps}"
            for words, expect in pending:
                rsp = await self.pop(read_data=(words[0] & 0xFF) != enc.OP_ARG)
                responses.append(self._check(words, expect, rsp))
        return responses

    async def stream(self, descriptors, window=16):
        """Execute descriptors with their words and the response reads both at the port's full rate.

        The words go out as soon as fewer than `window` descriptors are unanswered, while
        the responses are read and popped in order, each head with five reads issued back to
        back. Return the responses.
        """
        items = self._tagged(list(descriptors))
        unanswered = deque()
        room = Event()
        responses = []

        async def push_all():
            for d in items:
                while len(unanswered) >= window:
                    room.clear()
                    await room.wait()
                words = d.words() if isinstance(d, enc.Descriptor) else list(d)
                expect = self.model.execute([words])[0] if self.model is not None else None
                writes = self.axil.init_writes([(regs.CMD_DATA, word) for word in words])
                unanswered.append((words, expect, writes))

        pusher = cocotb.start_soon(push_all())
        for _ in items:
            while not unanswered:
                await RisingEdge(self.axil.dut.clk)
            words, expect, writes = unanswered[0]
            while True:
                status, *data = await self.axil.read_many_ok((regs.RSP_STATUS,) + regs.RSP_DATA)
                if status & RSP_VALID:
                    break
            await self.write(regs.RSP_POP, 0)
            resps = [await self.axil.write_done(write) for write in writes]
            assert resps == [regs.RESP_OKAY] * 4, f"descriptor words got resps {resps}"
            unanswered.popleft()
            room.set()
            responses.append(self._check(words, expect, enc.decode_response(status, data)))
        await pusher
        return responses

    def _check(self, words, expect, rsp):
        assert rsp.opcode == words[0] & 0xFF, f"response opcode {rsp.opcode:#x} for {words[0]:#x}"
        assert rsp.tag == (words[0] >> 8) & 0xFF, f"response tag {rsp.tag} for {words[0]:#x}"
        self.history.append((words, rsp))
        if expect is not None:
            if not expect.check(rsp):
                want = expect.response
                raise CommandFailed(
                    f"descriptor {[hex(w) for w in words]}: block answered {rsp.name} moves "
                    f"{rsp.moves} data {rsp.data:#x}, model {want.name} moves {want.moves} "
                    f"data {want.data:#x} allowed {expect.allowed}")
            expect.accept(rsp)
        return rsp

    async def call(self, descriptors):
        """Run one firmware call; its argument loads must succeed. Return the last response."""
        responses = await self.run(descriptors)
        for rsp in responses[:-1]:
            if rsp.status != enc.ST_OK:
                raise CommandFailed(f"argument load answered {rsp.name}")
        return responses[-1]

    @staticmethod
    def _ok(rsp, what):
        if rsp.status != enc.ST_OK:
            raise CommandFailed(f"{what} answered {rsp.name}")
        return rsp

    # firmware calls

    async def cfg_write(self, target, index, entry, stage=0):
        return (await self.call(enc.cfg_write(target, index, entry, stage))).status

    async def parser_entry(self, index, entry):
        """entry is the encoded parse-TCAM entry (lgsmodel.parser.parse_entry)."""
        return await self.cfg_write(enc.CFG_PARSE_ENTRY, index, entry)

    async def exact_insert(self, stage, key, action, data):
        rsp = await self.call(enc.exact_insert(stage, key, action, data))
        return rsp.status, rsp.moves

    async def exact_delete(self, stage, key):
        return (await self.call(enc.exact_delete(stage, key))).status

    async def exact_seed(self, stage, seed_a, seed_b):
        return (await self.call(enc.exact_seed(stage, seed_a, seed_b))).status

    async def tcam_write(self, stage, index, value, mask, action, data=0, valid=True):
        return (await self.call(enc.tcam_write(stage, index, value, mask, action, data, valid))).status

    async def reg_read(self, stage, array, index):
        return self._ok(await self.call(enc.reg_read(stage, array, index)), "reg_read").data & (2**64 - 1)

    async def reg_write(self, stage, array, index, value):
        rsp = self._ok(await self.call(enc.reg_write(stage, array, index, value)), "reg_write")
        return rsp.data & (2**64 - 1)

    async def meter_cfg(self, stage, index, cir, cbs, pir, pbs, color_aware=False):
        return (await self.call(enc.meter_cfg(stage, index, cir, cbs, pir, pbs, color_aware))).status

    async def meter_read(self, stage, index):
        rsp = self._ok(await self.call(enc.meter_read(stage, index)), "meter_read")
        return rsp.data & 0xFFFFFFFF, (rsp.data >> 32) & 0xFFFFFFFF

    async def counter_read(self, stage, index, clear=False):
        rsp = self._ok(await self.call(enc.counter_read(stage, index, clear)), "counter_read")
        return rsp.data & (2**64 - 1), (rsp.data >> 64) & (2**64 - 1)

    async def commit(self):
        rsp = self._ok(await self.call(enc.commit()), "commit")
        return rsp.data & 0xFFFF

    async def wait_commit_done(self, limit=20000):
        for _ in range(limit):
            if not await self.read(regs.STATUS) & regs.STATUS_COMMIT_ACTIVE:
                return
        raise CommandFailed("commit did not drain")

    # counters

    async def drop_counters(self):
        """RX_DROP, PERR and TX_DROP as dictionaries keyed by (port, reason) and code."""
        rx = {(p, r): await self.read(regs.rx_drop(p, r))
              for p in range(regs.NUM_PORTS) for r in range(regs.RX_REASONS)}
        perr = {c: await self.read(regs.perr(c)) for c in range(regs.PERR_CODES)}
        tx = {(p, r): await self.read(regs.tx_drop(p, r))
              for p in range(regs.NUM_PORTS) for r in range(regs.TX_REASONS)}
        return rx, perr, tx
