import random
from fractions import Fraction

from lgsmodel import phv as P
from lgsmodel import stage as S

LO, HI, OPND0, OPND1, CONST = 0, 1, 2, 3, 4
KEEP, SET, ADD, SUB, MIN, MAX, OR, AND = range(8)
NEVER, ALWAYS, EQ, NE, LTU, GEU, LTS, GES = range(8)


def program(**fields):
    updates = fields.pop("updates", (0, 0, 0, 0))
    cfg = S.salu_program(updates=updates, **fields)
    p = S.SALU_PROGRAM.unpack(cfg)
    for u in range(4):
        p["upd%d" % u] = S.SALU_UPDATE.unpack(p["upd%d" % u])
    return p


def test_zero_program_keeps_and_outputs_lo():
    assert S.salu_execute(program(), 0x1111_2222_3333_4444, [5, 6]) == (0x1111_2222_3333_4444, 0x3333_4444)


def test_counter_with_threshold():
    # lo += opnd0; hi counts packets whose lo reached the constant; output is c1c0
    p = program(cconst0=100, func0=GEU, asel0=LO, bsel0=CONST, k1=1,
                updates=[S.salu_update(lo_op=ADD, lo_src=0, out=6),
                         S.salu_update(lo_op=ADD, lo_src=0, hi_op=ADD, hi_src=3, out=6),
                         0, 0])
    value = 0
    outs = []
    for length in [60, 30, 20, 40]:
        value, out = S.salu_execute(p, value, [length, 0])
        outs.append(out)
    assert outs == [0, 0, 0, 1]
    assert value == (1 << 32) | 150


def test_signed_and_unsigned_compare():
    p_s = program(func0=LTS, asel0=OPND0, bsel0=OPND1, updates=[S.salu_update(out=7), S.salu_update(out=6), 0, 0])
    p_u = program(func0=LTU, asel0=OPND0, bsel0=OPND1, updates=[S.salu_update(out=7), S.salu_update(out=6), 0, 0])
    assert S.salu_execute(p_s, 0, [0xFFFF_FFFF, 1])[1] == 1
    assert S.salu_execute(p_u, 0, [0xFFFF_FFFF, 1])[1] == 0
    p_c1 = program(func1=ALWAYS, updates=[0, 0, S.salu_update(lo_op=SET, lo_src=2, out=4), 0], k0=77)
    assert S.salu_execute(p_c1, 5, [0, 0]) == (77, 77)


def test_halves_do_not_carry():
    p = program(updates=[S.salu_update(lo_op=ADD, lo_src=2, hi_op=SUB, hi_src=3, out=3), 0, 0, 0], k0=1, k1=1)
    assert S.salu_execute(p, 0x0000_0000_FFFF_FFFF, [0, 0]) == (0xFFFF_FFFF_0000_0000, 0xFFFF_FFFF)


def test_every_update_op():
    old_lo, s = 0x8000_0010, 0x7FFF_FFF8
    want = [old_lo, s, (old_lo + s) % 2**32, (old_lo - s) % 2**32, s, old_lo, old_lo | s, old_lo & s]
    for opcode in range(8):
        p = program(updates=[S.salu_update(lo_op=opcode, lo_src=0, out=2), 0, 0, 0])
        assert S.salu_execute(p, old_lo, [s, 0]) == (want[opcode], want[opcode])


def _stage_with_counter_word():
    # array 0 program 1 adds opnd0 (W3) to the register indexed by H4, output to H5
    prog = S.salu_program(updates=[S.salu_update(lo_op=ADD, lo_src=0, out=2), 0, 0, 0])
    word = S.action_word(salu0=S.salu_ctl(1, S.index_sel(S.IDX_CONTAINER, P.H(4)), opnd0=P.W(3),
                                          out_dst=P.H(5)))
    cfg = S.StageConfig({("action", 0): word, ("salu", 1): prog})
    return S.Stage(0, 256, 16, 256), cfg


def test_sequential_read_modify_write_in_packet_order():
    st, cfg = _stage_with_counter_word()
    rng = random.Random(12)
    golden = {}
    for n in range(500):
        phv = P.Phv()
        index = rng.choice([3, 3, 3, 7, 300])
        value = rng.getrandbits(32)
        phv.set(P.H(4), index)
        phv.set(P.W(3), value)
        if n % 50 == 0:
            status, old = st.control(S.CTRL_REG_WRITE, 0, 3, 0, n, 0)
            assert old == golden.get(3, 0)
            golden[3] = n
        out = st.process(cfg, phv, P.Meta())
        golden[index % 256] = (golden.get(index % 256, 0) + value) % 2**32
        assert out.get(P.H(5)) == golden[index % 256] & 0xFFFF
    for index, value in golden.items():
        assert st.control(S.CTRL_REG_READ, 0, index, 0, 0, 0) == (0, value)


class Rfc2698:
    """Token buckets in bytes as exact fractions, per the RFC text."""

    def __init__(self, cir, cbs, pir, pbs, aware=False):
        self.cir = Fraction(cir, 65536)
        self.pir = Fraction(pir, 65536)
        self.cbs, self.pbs = cbs, pbs
        self.tc, self.tp = Fraction(cbs), Fraction(pbs)
        self.aware = aware
        self.last = 0

    def packet(self, time, size, color=0):
        self.tc = min(self.tc + (time - self.last) * self.cir, self.cbs)
        self.tp = min(self.tp + (time - self.last) * self.pir, self.pbs)
        self.last = time
        if (self.aware and color >= 2) or self.tp < size:
            return 2
        if (self.aware and color == 1) or self.tc < size:
            self.tp -= size
            return 1
        self.tp -= size
        self.tc -= size
        return 0


def meter(cir, cbs, pir, pbs, aware=False, time=0):
    m = S.Meter()
    m.configure(cir | cbs << 32 | pir << 64 | pbs << 96 | int(aware) << 128, time)
    return m


def test_rfc2698_hand_example():
    m = meter(65536, 100, 131072, 200)
    assert [m.update(0, 60) for _ in range(4)] == [0, 1, 1, 2]
    assert m.read(0) == (40 | 20 << 32)
    assert m.update(30, 60) == 0
    assert m.read(30) == (10 | 20 << 32)
    assert m.read(1000) == (100 | 200 << 32)


def test_rfc2698_color_aware():
    m = meter(65536, 100, 65536, 100, aware=True)
    assert m.update(0, 10, color_in=2) == 2
    assert m.update(0, 10, color_in=1) == 1
    assert m.update(0, 10, color_in=3) == 2
    assert m.update(0, 10, color_in=0) == 0
    assert m.read(0) == (90 | 80 << 32)


def test_rfc2698_against_fractions():
    rng = random.Random(13)
    for _ in range(30):
        cir = rng.randrange(1, 1 << 18)
        pir = cir + rng.randrange(0, 1 << 18)
        cbs, pbs = rng.randrange(64, 3000), rng.randrange(64, 6000)
        aware = rng.random() < 0.3
        m, ref = meter(cir, cbs, pir, pbs, aware), Rfc2698(cir, cbs, pir, pbs, aware)
        time = 0
        for _ in range(300):
            time += rng.choice([0, 1, 4, 50, 400])
            size, color = rng.randrange(60, 1500), rng.randrange(4)
            assert m.update(time, size, color) == ref.packet(time, size, color)
            assert m.tc == ref.tc * 65536 and m.tp == ref.tp * 65536


def test_meter_after_reset_is_red_and_time_wraps():
    assert S.Meter().update(5, 60) == 2
    m = meter(65536, 1000, 65536, 1000, time=2**32 - 10)
    m.update(2**32 - 10, 1000)
    assert m.update(5, 15) == 0


def test_counter_read_and_clear():
    word = S.action_word(cntmtr=S.cntmtr_ctl(cnt_index=S.index_sel(S.IDX_ACTION_DATA, shift=4)))
    st = S.Stage(0, 256, 16, 256)
    cfg = S.StageConfig({("action", 0): word, ("policy", 0): S.POLICY.pack(default_data=0x35)})
    for length in (60, 100, 1500):
        st.process(cfg, P.Phv(), P.Meta(frame_len=length))
    assert st.control(S.CTRL_CNT_READ, 0, 3, 1, 0, 0) == (0, 3 | 1660 << 64)
    st.process(cfg, P.Phv(), P.Meta(frame_len=64))
    assert st.control(S.CTRL_CNT_READ, 0, 3, 0, 0, 0) == (0, 1 | 64 << 64)


def test_double_bit_errors_until_repaired():
    st, cfg = _stage_with_counter_word()
    phv = P.Phv()
    phv.set(P.H(4), 9)
    phv.set(P.W(3), 5)
    st.process(cfg, phv, P.Meta())
    st.inject_dbe("salu0", 9)
    assert st.process(cfg, phv, P.Meta()).get(P.H(5)) == 0
    assert st.control(S.CTRL_REG_READ, 0, 9, 0, 0, 0) == (10, 0)
    assert st.control(S.CTRL_REG_WRITE, 0, 9, 0, 100, 0) == (10, 0)
    assert st.process(cfg, phv, P.Meta()).get(P.H(5)) == 105

    st.inject_dbe("counter", 4)
    assert st.control(S.CTRL_CNT_READ, 0, 4, 0, 0, 0) == (10, 0)
    assert st.control(S.CTRL_CNT_READ, 0, 4, 1, 0, 0) == (10, 0)
    assert st.control(S.CTRL_CNT_READ, 0, 4, 0, 0, 0) == (0, 0)

    st.inject_dbe("meter", 2)
    assert st.control(S.CTRL_METER_READ, 0, 2, 0, 0, 0) == (10, 0)
    assert st.control(S.CTRL_METER_CFG, 0, 2, 0, 1 | 100 << 32 | 1 << 64 | 100 << 96, 0) == (10, 0)
    assert st.control(S.CTRL_METER_READ, 0, 2, 0, 0, 0) == (0, 100 | 100 << 32)
