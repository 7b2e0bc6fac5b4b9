import pytest

from lgsmodel import phv as P
from lgsmodel import stage as S

W5, H3, B7 = P.W(5), P.H(3), P.B(7)


def run(ops, phv=None, data=0, hash0=0, hash1=0):
    phv = phv or P.Phv()
    return S.apply_ops(S.ActionWord(S.action_word(ops)), phv, data, hash0, hash1)


def phv_with(**values):
    phv = P.Phv()
    for name, value in values.items():
        phv.set({"w": P.W, "h": P.H, "b": P.B}[name[0]](int(name[1:])), value)
    return phv


@pytest.mark.parametrize("opcode,a,b,want", [
    (S.ALU_SET, 0x12, 0x34, 0x34),
    (S.ALU_ADD, 0xF0, 0x20, 0x10),
    (S.ALU_SUB, 0x10, 0x20, 0xF0),
    (S.ALU_AND, 0xCC, 0xAA, 0x88),
    (S.ALU_OR, 0xCC, 0xAA, 0xEE),
    (S.ALU_XOR, 0xCC, 0xAA, 0x66),
    (S.ALU_NOT, 0x00, 0x0F, 0xF0),
    (S.ALU_SHL, 0x81, 3, 0x08),
    (S.ALU_SHR, 0x81, 3, 0x10),
    (S.ALU_MIN, 0x81, 0x7F, 0x7F),
    (S.ALU_MAX, 0x81, 0x7F, 0x81),
])
def test_eight_bit_field_ops(opcode, a, b, want):
    # field bits 15:8 of W5, operand B from the immediate
    phv = phv_with(w5=0xAA00_0055 | a << 8)
    out = run([S.op(opcode, W5, lsb=8, width=8, src=b)], phv)
    assert out.get(W5) == 0xAA00_0055 | want << 8


def test_shift_amount_uses_low_six_bits_of_full_operand():
    phv = phv_with(w5=1)
    assert run([S.op(S.ALU_SHL, W5, src=0x40 | 4)], phv).get(W5) == 0x10
    assert run([S.op(S.ALU_SHL, W5, src=32)], phv).get(W5) == 0
    assert run([S.op(S.ALU_SHR, W5, src=33)], phv_with(w5=0xFFFFFFFF)).get(W5) == 0
    # a 4-bit field with B = 0x15: B masked to 5 for set, n = 21 for the shift
    assert run([S.op(S.ALU_SHL, W5, width=4, src=0x15)], phv_with(w5=1)).get(W5) == 0


def test_sources():
    phv = phv_with(h3=0xBEEF, b7=0x5A)
    out = run([
        S.op(S.ALU_SET, P.W(0), src_kind=S.SRC_CONTAINER, src=H3, shift=4),
        S.op(S.ALU_SET, P.W(1), src_kind=S.SRC_ACTION_DATA, shift=8),
        S.op(S.ALU_SET, P.W(2), src_kind=S.SRC_HASH0, shift=16),
        S.op(S.ALU_SET, P.W(3), src_kind=S.SRC_HASH1),
        S.op(S.ALU_SET, P.W(4), src_kind=S.SRC_CONTAINER, src=B7),
        S.op(S.ALU_SET, P.W(6), src_kind=6, src=123),
        S.op(S.ALU_SET, P.W(7), src_kind=S.SRC_CONTAINER, src=0xC5),
    ], phv, data=0x11223344, hash0=0xCAFEF00D, hash1=0x01020304)
    assert [out.get(P.W(i)) for i in range(8)] == [
        0xBEE, 0x112233, 0xCAFE, 0x01020304, 0x5A, 0, 0, 0]


def test_highest_slot_decides_the_whole_container():
    phv = phv_with(w5=0x0000_00FF)
    out = run([
        S.op(S.ALU_SET, W5, lsb=0, width=16, src=0x1234),
        S.op(S.ALU_ADD, W5, lsb=8, width=8, src=1),
        S.op(S.ALU_SET, P.W(6), src_kind=S.SRC_CONTAINER, src=W5),
    ], phv)
    # slot 1 inserts 0x01 into bits 15:8 of the input value, and slot 0 is discarded
    assert out.get(W5) == 0x0000_01FF
    assert out.get(P.W(6)) == 0x0000_00FF

    out = run([(31, S.op(S.ALU_SET, W5, src=1)), (2, S.op(S.ALU_SET, W5, src=2))], P.Phv())
    assert out.get(W5) == 1

    # disjoint fields of one container from two slots: only the higher one lands
    out = run([S.op(S.ALU_SET, H3, lsb=0, width=4, src=0xA), S.op(S.ALU_SET, H3, lsb=8, width=4, src=0xB)],
              phv_with(h3=0x5555))
    assert out.get(H3) == 0x5B55


def test_lower_slots_of_other_containers_stay():
    phv = phv_with(w5=0x1111_1111, b7=0x22)
    out = run([(3, S.op(S.ALU_SET, B7, lsb=4, width=4, src=0xF)),
               (9, S.op(S.ALU_XOR, W5, lsb=16, width=16, src=0xFFFF)),
               (5, S.op(S.ALU_SET, H3, src=0x4444))], phv)
    assert (out.get(W5), out.get(H3), out.get(B7)) == (0xEEEE_1111, 0x4444, 0xF2)


def test_slots_without_a_write_name_no_container():
    # a nop, a reserved opcode or a class 3 destination in a higher slot leaves a lower write alone
    phv = phv_with(w5=7)
    out = run([(0, S.op(S.ALU_SET, W5, lsb=8, width=8, src=0x3C)),
               (4, S.OP.pack(opcode=S.ALU_NOP, dst=W5, width_m1=31, src=1)),
               (6, S.OP.pack(opcode=13, dst=W5, width_m1=31, src=1)),
               (8, S.op(S.ALU_SET, P.cnt_id(3, 5), src=1))], phv)
    assert out.get(W5) == 0x3C07


def test_field_clipped_at_container_width():
    out = run([S.op(S.ALU_SET, H3, lsb=12, width=8, src=0xFF)], P.Phv())
    assert out.get(H3) == 0xF000
    out = run([S.op(S.ALU_SET, P.cnt_id(3, 1), src=0xFF)], P.Phv())
    assert out == P.Phv()


def test_reserved_opcodes_and_zero_word():
    phv = phv_with(w5=7)
    assert run([S.OP.pack(opcode=12, dst=W5, width_m1=31, src=9)], phv).get(W5) == 7
    assert S.apply_ops(S.ActionWord(0), phv, 1, 2, 3) == phv


def test_header_valid_set_wins_over_clear():
    st = S.Stage(0, 256, 16, 256)
    cfg = S.StageConfig({("action", 0): S.action_word(hdr_set=0b0110, hdr_clear=0b0011)})
    meta = P.Meta(hdr_valid=0b1001)
    st.process(cfg, P.Phv(), meta)
    assert meta.hdr_valid == 0b1110
