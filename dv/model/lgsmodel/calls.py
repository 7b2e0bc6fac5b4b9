from . import encoder as enc
from .deparser import GLOBAL as DEPARSE_GLOBAL
from .deparser import HDR_ID_BITS
from .parser import GLOBAL as PARSE_GLOBAL
from .parser import parse_entry
from .stage import HASH_CFG, POLICY, XBAR_BYTE_BITS


class Calls:
    """Firmware calls encoded as descriptor lists."""

    def __init__(self, tag=0):
        self.tag = tag

    def cfg_write(self, target, index, entry, stage=0):
        return enc.cfg_write(target, index, entry, stage, self.tag)

    def parser_entry(self, index, entry=None, **fields):
        if entry is None:
            entry = parse_entry(**fields)
        return self.cfg_write(enc.CFG_PARSE_ENTRY, index, entry)

    def parser_clear(self, index):
        return self.cfg_write(enc.CFG_PARSE_ENTRY, index, 0)

    def parser_policy(self, state, policy):
        return self.cfg_write(enc.CFG_PARSE_POLICY, state, policy & 3)

    def parser_global(self, init_state, init_off0=0, init_off1=0, shares=(16, 16, 16, 16)):
        entry = PARSE_GLOBAL.pack(init_state=init_state, init_off0=init_off0, init_off1=init_off1,
                                  **{"share%d" % p: s for p, s in enumerate(shares)})
        return self.cfg_write(enc.CFG_PARSE_GLOBAL, 0, entry)

    def deparse_hdr_ids(self, ids):
        if len(ids) != 256:
            raise ValueError("one header id per image byte")
        out = []
        for j in range(16):
            entry = 0
            for i in range(16):
                entry |= ids[16 * j + i] << (HDR_ID_BITS * i)
            out += self.cfg_write(enc.CFG_DEPARSE_HDR_ID, j, entry)
        return out

    def deparse_global(self, cpu_port=0, cpu_queue=0):
        return self.cfg_write(enc.CFG_DEPARSE_GLOBAL, 0, DEPARSE_GLOBAL.pack(cpu_port=cpu_port,
                                                                            cpu_queue=cpu_queue))

    def xbar_select(self, stage, phv_bytes):
        phv_bytes = list(phv_bytes) + [448] * (64 - len(phv_bytes))
        out = []
        for j in range(8):
            entry = 0
            for i in range(8):
                entry |= phv_bytes[8 * j + i] << (XBAR_BYTE_BITS * i)
            out += self.cfg_write(enc.CFG_XBAR_SELECT, j, entry, stage)
        return out

    def hash_cfg(self, stage, seed0=0, seed1=0, mask=0):
        return self.cfg_write(enc.CFG_HASH_CFG, 0, HASH_CFG.pack(seed0=seed0, seed1=seed1, mask=mask), stage)

    def stage_policy(self, stage, **fields):
        return self.cfg_write(enc.CFG_STAGE_POLICY, 0, POLICY.pack(**fields), stage)

    def action_word(self, stage, index, word):
        return self.cfg_write(enc.CFG_ACTION_WORD, index, word, stage)

    def salu_program(self, stage, array, program, entry):
        return self.cfg_write(enc.CFG_SALU_PROGRAM, 4 * array + program, entry, stage)

    def commit(self):
        return enc.commit(self.tag)

    def exact_seed(self, stage, seed_a, seed_b):
        return enc.exact_seed(stage, seed_a, seed_b, self.tag)

    def exact_insert(self, stage, key, action, data=0):
        return enc.exact_insert(stage, key, action, data, self.tag)

    def exact_delete(self, stage, key):
        return enc.exact_delete(stage, key, self.tag)

    def tcam_write(self, stage, index, value, mask, action, data=0, valid=True):
        return enc.tcam_write(stage, index, value, mask, action, data, valid, self.tag)

    def reg_read(self, stage, array, index):
        return enc.reg_read(stage, array, index, self.tag)

    def reg_write(self, stage, array, index, value):
        return enc.reg_write(stage, array, index, value, self.tag)

    def meter_cfg(self, stage, index, cir, cbs, pir, pbs, color_aware=False):
        return enc.meter_cfg(stage, index, cir, cbs, pir, pbs, color_aware, self.tag)

    def meter_read(self, stage, index):
        return enc.meter_read(stage, index, self.tag)

    def counter_read(self, stage, index, clear=False):
        return enc.counter_read(stage, index, clear, self.tag)


class Recorder(Calls):
    """Collects the descriptors of a whole program as (call name, descriptors) pairs."""

    def __init__(self, tag=0):
        super().__init__(tag)
        self.log = []
        self._depth = 0

    def __getattribute__(self, name):
        attr = super().__getattribute__(name)
        if name.startswith("_") or name in ("log", "tag", "descriptors") or not callable(attr):
            return attr

        def record(*args, **kwargs):
            self._depth += 1
            try:
                descs = attr(*args, **kwargs)
            finally:
                self._depth -= 1
            if self._depth == 0:
                self.log.append((name, descs))
            return descs
        return record

    def descriptors(self):
        return [d for _, descs in self.log for d in descs]


class Firmware:
    """Calls applied at once to a sink that takes a descriptor list."""

    def __init__(self, sink, tag=0):
        self._calls = Calls(tag)
        self._sink = sink

    def __getattr__(self, name):
        method = getattr(self._calls, name)

        def run(*args, **kwargs):
            return self._sink(method(*args, **kwargs))
        return run
