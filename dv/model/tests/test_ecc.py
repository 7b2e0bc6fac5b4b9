from scapy.layers.inet import IP, TCP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

from lgsmodel import Model, ecc
from lgsmodel import encoder as enc
from lgsmodel import phv as P
from lgsmodel import stage as S
from lgsmodel.model import LOAD_AFTER, LOAD_BEFORE, LOAD_CYCLES, LOAD_INSIDE, load_place
from tests.cases import basic_graph as G

FRAME = bytes(Ether(**G.MAC) / IP(src="10.0.0.1", dst="10.0.0.2") / TCP(sport=5, dport=6) / Raw(b"e" * 20))
INDEX = 7
ACTION = 3


def counting_model():
    """Every packet counts, and adds one to register INDEX of array 0, in both stages."""
    m = Model(num_stages=2)
    G.program(m.fw)
    add_one = S.salu_update(lo_op=2, lo_src=2, out=2)
    for stage in range(2):
        m.fw.salu_program(stage, 0, 0, S.salu_program((add_one,) * 4, k0=1))
        m.fw.stage_policy(stage, default_action=ACTION, default_data=INDEX, error_action=9)
        m.fw.action_word(stage, ACTION, S.action_word(
            [S.op(S.ALU_SET, P.B(20), src=0x33)],
            salu0=S.salu_ctl(0, S.index_sel(S.IDX_ACTION_DATA)),
            cntmtr=S.cntmtr_ctl(cnt_index=S.index_sel(S.IDX_ACTION_DATA))))
        m.fw.action_word(stage, 9, S.action_word([S.op(S.ALU_SET, P.B(20), src=0x99)]))
    m.fw.commit()
    return m


def counts(m):
    return m.ecc.sbe, m.ecc.dbe


def test_every_event_of_a_slot_is_counted():
    m = counting_model()
    m.stages[0].plant(ecc.SALU0, INDEX, ecc.SBE)
    m.stages[0].plant(ecc.COUNTER, INDEX, ecc.SBE)
    m.stages[1].plant(ecc.COUNTER, INDEX, ecc.DBE)
    m.packet(0, FRAME)
    assert counts(m) == (2, 1)
    assert m.ecc.dbe_loc == 1 << 31 | 1 << 24 | 4 << 16 | INDEX

    # the read-modify-write rewrote the corrected words, the uncorrectable one stays
    m.packet(1, FRAME)
    assert counts(m) == (2, 2)
    assert m.reg(0, 0, INDEX) == 2 and m.counter(0, INDEX) == (2, 2 * len(FRAME))
    assert m.counter(1, INDEX) == (0, 0)


def test_exact_lookup_reports_every_damaged_candidate_until_scrubbed():
    m = counting_model()
    # no key selection is configured, so every key byte is PHV byte 0, the ingress port
    key = bytes(16)
    slots = m.stages[0].exact.slots(key)
    m.stages[0].plant(ecc.EXACT, ecc.exact_index(2, slots[2]), ecc.SBE)
    m.stages[0].plant(ecc.EXACT, ecc.exact_index(3, slots[3]), ecc.SBE)
    for _ in range(3):
        m.packet(0, FRAME)
    assert counts(m) == (6, 0)
    assert [e.index >> 12 for e in m.ecc.events] == [2, 3] * 3

    # the location names the uncorrectable candidate of the highest way
    m.stages[0].plant(ecc.EXACT, ecc.exact_index(1, slots[1]), ecc.DBE)
    m.stages[0].plant(ecc.EXACT, ecc.exact_index(3, slots[3]), ecc.DBE)
    m.packet(0, FRAME)
    assert counts(m) == (7, 2)
    assert m.ecc.dbe_loc == 1 << 31 | ecc.exact_index(3, slots[3])

    before = counts(m)
    m.scrub_slot(slots[2])
    assert counts(m)[0] == before[0] + 1
    assert (ecc.EXACT, ecc.exact_index(2, slots[2])) not in m.stages[0].faults.kind
    assert (ecc.EXACT, ecc.exact_index(3, slots[3])) in m.stages[0].faults.kind


def test_damaged_action_word_runs_the_error_word():
    m = counting_model()
    copy = 1 + (m.epoch & 1)
    m.stages[1].plant(ecc.ACTION, ecc.action_index(copy, ACTION), ecc.DBE)
    pkt = m.packet(0, FRAME)
    assert pkt.phv.get(P.B(20)) == 0x99
    assert counts(m) == (0, 1)
    assert m.ecc.dbe_loc == 1 << 31 | 1 << 24 | 1 << 16 | copy << 8 | ACTION
    # the error word starts no stateful unit
    assert m.reg(1, 0, INDEX) == 0 and m.reg(0, 0, INDEX) == 1


def test_scrub_corrects_every_action_copy():
    m = counting_model()
    for copy in (0, 2):
        m.stages[0].plant(ecc.ACTION, ecc.action_index(copy, 5), ecc.SBE)
    m.stages[0].plant(ecc.ACTION, ecc.action_index(1, 5), ecc.DBE)
    m.scrub_slot(5)
    assert counts(m) == (2, 1)
    m.scrub_slot(256 + 5)
    assert counts(m) == (2, 2)
    assert list(m.stages[0].faults.kind) == [(ecc.ACTION, ecc.action_index(1, 5))]


def test_control_reads_report_and_writes_repair():
    m = counting_model()
    m.stages[0].plant(ecc.SALU1, 40, ecc.SBE)
    m.stages[0].plant(ecc.COUNTER, 8, ecc.SBE)
    m.stages[0].plant(ecc.METER, 4, ecc.DBE)

    # every read writes a corrected word back
    m.fw.reg_read(0, 1, 40)
    m.fw.reg_read(0, 1, 40)
    assert counts(m) == (1, 0)
    m.fw.counter_read(0, 8)
    m.fw.counter_read(0, 8)
    assert counts(m) == (2, 0)
    m.stages[0].plant(ecc.SALU1, 40, ecc.SBE)
    m.fw.reg_write(0, 1, 40, 5)
    m.fw.reg_read(0, 1, 40)
    assert counts(m) == (3, 0)
    m.fw.meter_read(0, 4)
    assert counts(m) == (3, 1)

    # the configuration reports the damaged word it replaces
    assert m.fw.meter_cfg(0, 4, 1, 100, 2, 200).status == enc.ST_ECC_ERROR
    assert counts(m) == (3, 2)
    assert m.ecc.dbe_loc == 1 << 31 | 5 << 16 | 4
    assert m.fw.meter_read(0, 4).status == enc.ST_OK
    assert m.fw.meter_cfg(0, 4, 1, 100, 2, 200).status == enc.ST_OK
    assert counts(m) == (3, 2)


def test_commit_corrects_shadow_errors_and_keeps_uncorrectable_ones():
    m = counting_model()
    bank = 1 + ((m.epoch + 1) & 1)
    m.stages[0].plant(ecc.ACTION, ecc.action_index(0, ACTION), ecc.SBE)
    m.stages[0].plant(ecc.ACTION, ecc.action_index(0, 10), ecc.DBE)
    m.stages[0].plant(ecc.ACTION, ecc.action_index(bank, 9), ecc.SBE)
    m.fw.commit()
    kinds = m.stages[0].faults.kind
    assert (ecc.ACTION, ecc.action_index(bank, ACTION)) not in kinds
    assert kinds.get((ecc.ACTION, ecc.action_index(bank, 10))) == ecc.DBE
    assert (ecc.ACTION, ecc.action_index(bank, 9)) not in kinds
    assert kinds.get((ecc.ACTION, ecc.action_index(0, ACTION))) == ecc.SBE
    m.packet(0, FRAME)
    assert counts(m) == (0, 0)


def test_load_place_edges():
    pulse = 1000
    offsets = (-1, 0, 1, LOAD_CYCLES, LOAD_CYCLES + 1)
    assert [load_place(pulse + offset, pulse) for offset in offsets] == \
        [LOAD_BEFORE, LOAD_BEFORE, LOAD_INSIDE, LOAD_INSIDE, LOAD_AFTER]


def test_scrub_places_follow_the_stage_chain():
    m = Model(num_stages=3)
    pulse = 1000
    assert m.scrub_places(pulse - 7, pulse) == [LOAD_BEFORE, LOAD_INSIDE, LOAD_INSIDE]
    assert m.scrub_places(pulse - 23, pulse) == [LOAD_BEFORE, LOAD_BEFORE, LOAD_INSIDE]
    assert m.scrub_places(pulse + LOAD_CYCLES - 38, pulse) == [LOAD_INSIDE, LOAD_INSIDE, LOAD_AFTER]


def test_scrub_reads_on_the_edges_of_a_timed_load():
    """Reads in the pulse cycle see every copy, reads in the 258 busy cycles only the bank in
    use, and the count is exact."""
    m = counting_model()
    m.timed_loads = True
    for stage in range(2):
        for word in (4, 5, 6, 7):
            for copy in range(3):
                m.stages[stage].plant(ecc.ACTION, ecc.action_index(copy, word), ecc.SBE)
    m.fw.commit()
    pulse = 1000

    # stage 0 in the pulse cycle and in the first busy cycle, stage 1 inside
    m.scrub_slot(4, m.scrub_places(pulse - 7, pulse))
    assert m.ecc.range() == ((4, 4), (0, 0))
    m.scrub_slot(5, m.scrub_places(pulse - 6, pulse))
    assert m.ecc.range() == ((6, 6), (0, 0))

    # stage 1 in the last busy cycle, then in the first cycle after it
    m.scrub_slot(6, m.scrub_places(pulse + LOAD_CYCLES - 23, pulse))
    assert m.ecc.range() == ((8, 8), (0, 0))
    m.scrub_slot(7, m.scrub_places(pulse + LOAD_CYCLES - 22, pulse))
    assert m.ecc.range() == ((11, 11), (0, 0)) and m.load_pending()

    # the shadow word keeps its error, the loaded bank holds it corrected
    m.scrub_slot(6, m.scrub_places(pulse + LOAD_CYCLES - 6, pulse))
    assert m.ecc.range() == ((13, 13), (0, 0)) and not m.load_pending()
    assert sorted(m.stages[1].faults.kind) == [(ecc.ACTION, ecc.action_index(0, word)) for word in (4, 5)]


def test_packet_reads_before_the_scrub_write_back():
    """A packet that reads a word in the two cycles after the scrub read that corrected it
    reports the error again; a later one finds it corrected."""
    m = counting_model()
    copy = 1 + (m.epoch & 1)
    m.stages[0].plant(ecc.ACTION, ecc.action_index(copy, ACTION), ecc.SBE)
    m.scrub_slot(ACTION, cycle=100)
    assert counts(m) == (1, 0)
    m.packet(0, FRAME, ts_pipe=100)
    m.packet(1, FRAME, ts_pipe=101)
    assert counts(m) == (3, 0)
    m.packet(2, FRAME, ts_pipe=102)
    m.packet(3, FRAME, ts_pipe=140)
    assert counts(m) == (3, 0)


def test_scrub_reads_at_the_end_of_a_queued_load():
    """A commit queued behind other descriptors is placed by bounds. A read that may fall after
    the load leaves it open, so the next read may still fall inside."""
    m = counting_model()
    m.timed_loads = True
    bank = 1 + ((m.epoch + 1) & 1)
    for word in (4, 5, 6):
        m.stages[1].plant(ecc.ACTION, ecc.action_index(0, word), ecc.SBE)
    m.stages[1].plant(ecc.ACTION, ecc.action_index(bank, 5), ecc.SBE)
    m.fw.commit()
    inside, edge, after = {LOAD_INSIDE}, {LOAD_INSIDE, LOAD_AFTER}, {LOAD_AFTER}
    m.scrub_slot(4, [inside, inside])
    assert m.ecc.range() == ((0, 0), (0, 0))
    m.scrub_slot(5, [inside, edge])
    assert m.load_pending() and m.ecc.range() == ((0, 1), (0, 0))
    assert (ecc.ACTION, ecc.action_index(bank, 5)) not in m.stages[1].faults.kind
    m.scrub_slot(6, [inside, edge])
    assert m.ecc.range() == ((0, 2), (0, 0))
    m.scrub_slot(4, [after, after])
    assert not m.load_pending() and m.ecc.range() == ((1, 3), (0, 0))
