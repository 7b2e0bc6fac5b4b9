import random

from lgsmodel import encoder as enc
from lgsmodel.controller import Controller


class Recorder:
    num_stages = 8
    tcam_entries = 128
    salu_depth = 4096

    def __init__(self):
        self.calls = []
        self.busy = False
        self.epoch = 0

    def commit_in_progress(self):
        return self.busy

    def cfg_write(self, target, stage, index, entry):
        self.calls.append(("cfg", target, stage, index, entry))

    def commit(self):
        self.epoch += 1
        self.calls.append(("commit",))
        return self.epoch

    def exact_insert(self, stage, key, action, data):
        self.calls.append(("insert", stage, key, action, data))
        return enc.ST_OK, 3

    def exact_delete(self, stage, key):
        self.calls.append(("delete", stage, key))
        return enc.ST_MISSING

    def exact_seed(self, stage, a, b):
        self.calls.append(("seed", stage, a, b))
        return enc.ST_OK

    def ctrl_slot(self, opcode, stage, array, index, clear, operand):
        self.calls.append(("slot", opcode, stage, array, index, clear, operand))
        return enc.ST_OK, 0x1122334455667788


def words(descs):
    return [d.words() for d in descs]


def test_hand_encodings():
    assert words(enc.commit(tag=0x5A)) == [[0x00005A03, 0, 0, 0]]
    assert words(enc.reg_read(4, 1, 17, tag=0x11)) == [[0x00041107, 0x00010011, 0, 0]]
    assert words(enc.counter_read(6, 3, clear=True)) == [[0x00060009, 0x00100003, 0, 0]]
    assert words(enc.reg_write(1, 0, 5, 0x0123456789ABCDEF)) == [[0x00010008, 5, 0x89ABCDEF, 0x01234567]]
    assert words(enc.exact_seed(3, 0xAAAA5555, 0x12345678)) == [[0x0003000B, 0, 0xAAAA5555, 0x12345678]]

    key = bytes(range(16))
    d = words(enc.exact_insert(2, key, 7, 0x2A))
    assert d[0] == [0x00000001, 0x03020100, 0x07060504, 0x0B0A0908]
    assert d[1] == [0x00100001, 0x0F0E0D0C, 0, 0]
    assert d[2] == [0x00220004, 0, 7, 0x2A]

    d = words(enc.cfg_write(enc.CFG_ACTION_WORD, 7, 1 << (96 * 23 + 95), stage=2))
    assert len(d) == 25
    assert d[23] == [0x01700001, 0, 0, 0x80000000]
    assert d[24] == [0x01820002, 0x08000007, 0, 0]

    d = words(enc.tcam_write(3, 12, 0x1111, 0xFFFF, 4, data=0x99))
    assert d[0] == [0x00000001, 0x1111, 0, 0xFFFF]
    assert d[1] == [0x00100001, 0, 0x00009904, 0x00000100]
    assert d[2] == [0x00230006, 12, 0, 0]

    d = words(enc.meter_cfg(5, 9, 10, 20, 30, 40, color_aware=True))
    assert d[0] == [0x00000001, 10, 20, 30]
    assert d[1] == [0x00100001, 40, 1, 0]
    assert d[2] == [0x0025000A, 9, 0, 0]

    assert enc.Response(enc.ST_OK, moves=3, opcode=4, tag=0x10).status_word() == 0x80100430


def test_round_trip():
    rng = random.Random(8)
    for _ in range(500):
        w = [rng.getrandbits(32) for _ in range(4)]
        assert enc.decode(w).words() == w
    for _ in range(200):
        r = enc.Response(rng.randrange(13), rng.randrange(9), rng.randrange(256), rng.randrange(256),
                         rng.getrandbits(128))
        assert enc.decode_response(r.status_word(), r.data_words()) == r


def test_controller_passes_arguments():
    rec = Recorder()
    ctl = Controller(rec)
    entry = random.Random(9).getrandbits(288)
    rsp = ctl.run(enc.cfg_write(enc.CFG_PARSE_ENTRY, 5, entry))
    assert [r.status for r in rsp] == [enc.ST_OK] * 4
    assert rec.calls == [("cfg", enc.CFG_PARSE_ENTRY, 0, 5, entry)]

    rsp = ctl.run(enc.exact_insert(2, bytes(range(16)), 7, 0x2A, tag=3))
    assert rsp[-1] == enc.Response(enc.ST_OK, moves=3, opcode=enc.OP_EXACT_INSERT, tag=3)
    assert rec.calls[-1] == ("insert", 2, int.from_bytes(bytes(range(16)), "little"), 7, 0x2A)

    rsp = ctl.run(enc.reg_write(1, 1, 9, 0xDEAD_0000_BEEF))
    assert rsp[0].data == 0x1122334455667788
    assert rec.calls[-1] == ("slot", enc.OP_REG_WRITE, 1, 1, 9, 0, 0xDEAD_0000_BEEF)


def status_of(ctl, descs):
    return ctl.run(descs)[-1].status


def test_check_order_and_errors():
    rec = Recorder()
    ctl = Controller(rec)
    assert status_of(ctl, [enc.Descriptor(0x0D)]) == enc.ST_BAD_OPCODE
    assert status_of(ctl, [enc.Descriptor(enc.OP_COMMIT, stage=1)]) == enc.ST_RESERVED
    assert status_of(ctl, [enc.Descriptor(enc.OP_COMMIT, reserved0=1)]) == enc.ST_RESERVED
    assert status_of(ctl, [enc.Descriptor(enc.OP_EXACT_INSERT, stage=9, count=2, imm_lo=0x100)]) == enc.ST_RESERVED
    assert status_of(ctl, enc.reg_read(8, 0, 0)) == enc.ST_BAD_STAGE
    assert status_of(ctl, enc.reg_read(8, 2, 99999 & 0xFFFF)) == enc.ST_BAD_STAGE
    assert status_of(ctl, enc.reg_read(0, 2, 5000)) == enc.ST_BAD_ARRAY
    assert status_of(ctl, enc.reg_read(0, 1, 4096)) == enc.ST_BAD_INDEX
    assert status_of(ctl, enc.counter_read(0, 1024)) == enc.ST_BAD_INDEX
    assert status_of(ctl, enc.meter_read(0, 512)) == enc.ST_BAD_INDEX
    assert status_of(ctl, enc.tcam_write(0, 128, 0, 0, 0)) == enc.ST_BAD_INDEX
    assert status_of(ctl, [enc.Descriptor(enc.OP_CFG_WRITE, target=10, count=1)]) == enc.ST_BAD_ARRAY
    assert status_of(ctl, [enc.Descriptor(enc.OP_CFG_WRITE, target=enc.CFG_PARSE_POLICY, stage=1,
                                          count=1)]) == enc.ST_RESERVED
    assert status_of(ctl, enc.cfg_write(enc.CFG_XBAR_SELECT, 8, 0, stage=0)) == enc.ST_BAD_INDEX
    assert status_of(ctl, [enc.Descriptor(enc.OP_ARG, count=24)]) == enc.ST_BAD_INDEX
    assert status_of(ctl, [enc.Descriptor(enc.OP_ARG, stage=2)]) == enc.ST_RESERVED
    assert rec.calls == []

    # the rejected argument poisoned the buffer and the bad commit cleared it
    assert status_of(ctl, enc.commit()) == enc.ST_ARG_ERROR
    rec.busy = True
    assert status_of(ctl, enc.commit()) == enc.ST_BUSY
    rec.busy = False
    assert ctl.execute(enc.commit()[0]).data == 1


def test_argument_buffer_rules():
    rec = Recorder()
    ctl = Controller(rec)
    key = bytes(range(16))

    # poisoned by a rejected argument
    descs = enc.exact_insert(0, key, 1, 2)
    descs.insert(1, enc.Descriptor(enc.OP_ARG, count=30))
    assert [r.status for r in ctl.run(descs)] == [enc.ST_OK, enc.ST_BAD_INDEX, enc.ST_OK, enc.ST_ARG_ERROR]

    # cleared by the failed operation, so a lone second slot is incomplete
    assert status_of(ctl, [enc.exact_insert(0, key, 1, 2)[1], enc.exact_insert(0, key, 1, 2)[2]]) \
        == enc.ST_ARG_ERROR

    # extra slot or wrong count
    descs = enc.exact_delete(0, key)
    assert status_of(ctl, [descs[0], descs[1], enc.arg(2, 5), descs[2]]) == enc.ST_ARG_ERROR
    assert status_of(ctl, enc.args(0, 1) + [enc.Descriptor(enc.OP_COMMIT, count=1)]) == enc.ST_ARG_ERROR
    assert status_of(ctl, enc.cfg_write(enc.CFG_HASH_CFG, 0, 1, stage=0)[1:]) == enc.ST_ARG_ERROR

    # an operation without arguments fails on leftover slots and clears them
    ctl.run(enc.args(0x77, 2))
    assert status_of(ctl, enc.reg_read(0, 0, 0)) == enc.ST_ARG_ERROR
    assert status_of(ctl, [enc.Descriptor(enc.OP_EXACT_DELETE, count=2)]) == enc.ST_ARG_ERROR
    assert status_of(ctl, enc.reg_read(0, 0, 0)) == enc.ST_OK

    assert rec.calls == [("slot", enc.OP_REG_READ, 0, 0, 0, 0, 0)]
    assert status_of(ctl, enc.exact_delete(1, key)) == enc.ST_MISSING
