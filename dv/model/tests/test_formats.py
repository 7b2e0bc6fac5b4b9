from lgsmodel import Calls, encoder as enc, phv as P
from lgsmodel import stage as S
from lgsmodel.deparser import TxUser
from lgsmodel.parser import parse_entry


def entry_of(descs):
    """Reassemble the entry from the OpArg slots of one cfg write."""
    entry = 0
    for d in descs[:-1]:
        w = d.words()
        entry |= (w[1] | w[2] << 32 | w[3] << 64) << (96 * (w[0] >> 20 & 0x1F))
    return entry


def test_parse_entry_by_hand():
    e = parse_entry(state=1, match=0x8100_0000, mask=0xFFFF_0000, extract=[(0, 4, P.W(4))],
                    shift=4, next=2, marks=[1], accept=1)
    fx0 = 0x84 | 2 << 8 | 0 << 10 | 1 << 18
    want = (1 | 1 << 1 | 0xFF << 9 | 0x8100_0000 << 17 | 0xFFFF_0000 << 49 | 1 << 81 | 2 << 82
            | 4 << 107 | (1 | 1 << 6) << 192 | fx0 << 206)
    assert e == want
    descs = Calls().parser_entry(5, e)
    assert len(descs) == 4
    assert descs[3].words()[:2] == [0x00300002, 5 | enc.CFG_PARSE_ENTRY << 24]
    assert entry_of(descs) == want
    lengths = parse_entry(shift_len=1, len_pos=24, len_width_m1=3, len_scale=2, len_min=5, lc_en=1,
                          lc_off=2, run_off=1, run_len=20, run_dst=40, stack_en=1, stack_id=2,
                          stack_stride=4, stack_max=3, csum=1)
    assert lengths == (1 | 0xFF << 9 | 1 << 106 | 24 << 115 | 3 << 120 | 2 << 124 | 5 << 126 | 1 << 134
                       | 2 << 135 | 1 << 151 | 20 << 159 | 40 << 166 | 1 << 174 | 2 << 175 | 4 << 177
                       | 3 << 185 | 1 << 189)


def test_small_entries_by_hand():
    calls = Calls()
    ids = [(k * 7) % 64 for k in range(256)]
    descs = calls.deparse_hdr_ids(ids)
    entry3 = entry_of(descs[3 * 2:3 * 2 + 2])
    assert entry3 == sum(ids[48 + i] << (6 * i) for i in range(16))
    assert descs[7].words()[1] == 3 | enc.CFG_DEPARSE_HDR_ID << 24

    descs = calls.xbar_select(2, list(range(100, 164)))
    assert entry_of(descs[2:4]) == sum((108 + i) << (9 * i) for i in range(8))
    assert descs[3].words()[0] == 0x00120002

    descs = calls.hash_cfg(1, seed0=0x11111111, seed1=0x22222222, mask=0x8000_0000_0000_0001)
    assert len(descs) == 3 and descs[2].words()[0] == 0x00210002
    assert entry_of(descs) == 0x11111111 | 0x22222222 << 32 | 0x8000_0000_0000_0001 << 64

    descs = calls.stage_policy(0, default_data=0xAABBCCDD, default_action=0x12, error_data=5,
                               error_action=6, tcam_first=1, tcam_off=1)
    assert entry_of(descs) == 0xAABBCCDD | 0x12 << 32 | 5 << 40 | 6 << 72 | 1 << 80 | 1 << 82

    descs = calls.deparse_global(cpu_port=0x81, cpu_queue=3)
    assert entry_of(descs) == 0x381
    descs = calls.parser_global(7, 12, 14, shares=(1, 2, 3, 4))
    assert entry_of(descs) == 7 | 12 << 8 | 14 << 16 | 1 << 24 | 2 << 30 | 3 << 36 | 4 << 42


def test_action_word_by_hand():
    add = S.op(S.ALU_ADD, P.W(5), lsb=8, width=8, src=1)
    assert add == 2 | 0x85 << 4 | 8 << 12 | 7 << 17 | 2 << 22 | 1 << 25
    copy = S.op(S.ALU_SET, P.H(3), src_kind=S.SRC_CONTAINER, src=P.B(7), shift=3)
    assert copy == 1 | 0x43 << 4 | 15 << 17 | 0 << 22 | (0x07 | 3 << 8) << 25
    salu = S.salu_ctl(2, S.index_sel(S.IDX_CONTAINER, P.H(4), shift=1), opnd0=P.W(3), out_dst=P.H(5))
    assert salu == 1 | 2 << 1 | (2 | 0x44 << 2 | 1 << 10) << 3 | 0x83 << 18 | 0xC0 << 26 | 1 << 34 | 0x45 << 35
    cm = S.cntmtr_ctl(cnt_index=S.index_sel(S.IDX_ACTION_DATA), mtr_index=S.index_sel(S.IDX_HASH1, shift=4),
                      color_dst=P.B(11))
    assert cm == 1 | 3 << 1 | 1 << 16 | (1 | 4 << 10) << 17 | 0xC0 << 32 | 1 << 40 | 0x0B << 41
    word = S.action_word([(0, add), (31, copy)], hdr_set=1 << 63, hdr_clear=3, salu1=salu, cntmtr=cm)
    assert word == (add | copy << 1860 | 1 << (1920 + 63) | 3 << 1984 | salu << 2096 | cm << 2144)
    descs = Calls().action_word(4, 255, word)
    assert len(descs) == 25 and descs[24].words()[:2] == [0x01840002, 255 | enc.CFG_ACTION_WORD << 24]
    assert entry_of(descs) == word


def test_salu_program_by_hand():
    upd = S.salu_update(lo_op=2, lo_src=3, hi_op=5, hi_src=1, out=6)
    assert upd == 2 | 3 << 3 | 5 << 5 | 1 << 8 | 6 << 10
    prog = S.salu_program(updates=[0, upd, 0, upd], cconst0=9, cconst1=10, k0=11, k1=12, func0=4, asel0=2,
                          bsel0=4, func1=7, asel1=1, bsel1=3)
    assert prog == (9 | 10 << 32 | 11 << 64 | 12 << 96 | 4 << 128 | 2 << 131 | 4 << 134 | 7 << 137
                    | 1 << 140 | 3 << 143 | upd << 159 | upd << 185)
    descs = Calls().salu_program(3, 1, 2, prog)
    assert descs[3].words()[:2] == [0x00330002, 6 | enc.CFG_SALU_PROGRAM << 24]


def test_operands_and_tuser_by_hand():
    assert enc.tcam_operand(1, 2, 3, 4) == 1 | 2 << 64 | 3 << 128 | 4 << 136 | 1 << 168
    assert enc.meter_operand(1, 2, 3, 4, True) == 1 | 2 << 32 | 3 << 64 | 4 << 96 | 1 << 128
    user = TxUser(egress_port=0xA5, queue=9, drop=1, mirror=1, mirror_session=0x3C, ingress_port=2,
                  ts_ingress=0xDEADBEEF, perr=5)
    assert user.value() == (1 | 0xA5 << 1 | 9 << 9 | 1 << 13 | 1 << 14 | 0x3C << 15 | 2 << 23
                            | 0xDEADBEEF << 25 | 5 << 57)
    assert TxUser.from_value(user.value()) == user
    assert user.value() < 1 << 63
