"""Parse errors: the basic graph with a probe header of type-length words, and per-flow state.

Every frame carries the Ethernet addresses of one of a few flows. In each stage an exact hit on
the address pair counts the frame in both stateful arrays, a counter and a meter at the flow's
index, and stage 0 also decrements the IPv4 TTL.
"""

from dataclasses import dataclass

from scapy.layers.l2 import Ether

from lgsmodel import phv as P
from lgsmodel import stage as S

from . import basic_graph as G

DESCRIPTION = __doc__
STAGES = 1

# probe header: words of type, length in words and two value bytes
ETHERTYPE = 0x88B7
PROBE = 50
TYPE_SKIP = 0x01
TYPE_GRAB = 0x02
TYPE_PEEK = 0x03
TYPE_END = 0xEE
TYPE_UNKNOWN = 0x55
GRAB_DST = 216
GRAB_BYTES = 8
GRAB_ID = 19
WINDOW = 256
BUDGET = 32

STATES = G.STATES + [PROBE]

FLOWS = 8
ACT_NOP = 0
ACT_FLOW = 1
B_COLOR = 12
H_COUNT = 21
TTL_WORD = G.word("ipv4", 8)
METER = (1 << 14, 2000, 1 << 15, 4000)


def macs(flow):
    """(source, destination) of a flow."""
    return "02:00:00:00:02:%02x" % flow, "02:00:00:00:01:%02x" % flow


def flow_key(flow):
    """Exact key of a flow: destination and source address, then four zero bytes."""
    src, dst = macs(flow)
    return bytes.fromhex(dst.replace(":", "")) + bytes.fromhex(src.replace(":", "")) + bytes(4)


def probe_entries():
    """Probe state entries in priority order; any other word type misses."""
    probe = dict(value_state=PROBE, mask_la=0xFF00_0000, next_state=PROBE, next_off0=0, next_off1=4)
    grab = dict(probe, value_la=TYPE_GRAB << 24, run_len=GRAB_BYTES, run_dst=GRAB_DST, marks=[GRAB_ID],
                shift=4)
    # a peek whose next word has type zero ends the probe, so it reads the next word
    peek_end = dict(value_state=PROBE, value_la=TYPE_PEEK << 24, mask_la=0xFF00_FF00, shift=4, accept=1)
    peek = dict(probe, value_la=TYPE_PEEK << 24, shift=4)
    skip = dict(probe, value_la=TYPE_SKIP << 24, shift_len=1, len_pos=16, len_width_m1=7, len_scale=2,
                shift=0, len_min=1)
    end = dict(value_state=PROBE, value_la=TYPE_END << 24, mask_la=0xFF00_0000, shift=4, accept=1)
    return [grab, peek_end, peek, skip, end]


def header_ids():
    ids = G.header_ids()
    for k in range(GRAB_DST, GRAB_DST + GRAB_BYTES):
        ids[k] = GRAB_ID
    return ids


def parse_program(fw, policies, cpu_port, cpu_queue):
    """The probe ahead of the basic graph; policies maps every state to its error policy."""
    eth = dict(run_len=14, run_dst=G.IMAGE["eth"][0], marks=[G.hid("eth")], shift=14)
    fw.parser_entry(0, value_state=G.ETH, value_la=ETHERTYPE << 16, mask_la=0xFFFF_0000, next_state=PROBE,
                    next_off0=0, next_off1=4, **eth)
    used = 1 + G.program(fw, first_entry=1)
    for i, fields in enumerate(probe_entries()):
        fw.parser_entry(used + i, **fields)
    for state in STATES:
        fw.parser_policy(state, policies[state])
    fw.deparse_hdr_ids(header_ids())
    fw.deparse_global(cpu_port=cpu_port, cpu_queue=cpu_queue)


def flow_select():
    return [G.byte("eth", i) for i in range(12)]


def stage_program(fw, stages):
    """Per-flow state in every stage, indexed by the action data of the flow's exact entry."""
    add_one = S.salu_update(lo_op=2, lo_src=2, hi_op=0, out=2)
    add_len = S.salu_update(lo_op=2, lo_src=0, hi_op=2, hi_src=3, out=3)
    index = S.index_sel(S.IDX_ACTION_DATA)
    for stage in range(stages):
        fw.xbar_select(stage, flow_select())
        fw.stage_policy(stage, default_action=ACT_NOP)
        ops = [S.op(S.ALU_SUB, P.W(TTL_WORD), lsb=24, width=8, src_kind=S.SRC_IMMEDIATE, src=1)] if stage == 0 else []
        fw.salu_program(stage, 0, 0, S.salu_program((add_one,) * 4, k0=1))
        fw.salu_program(stage, 1, 0, S.salu_program((add_len,) * 4, k1=1))
        fw.action_word(stage, ACT_FLOW, S.action_word(
            ops,
            salu0=S.salu_ctl(0, index, out_dst=P.H(H_COUNT)),
            salu1=S.salu_ctl(0, index, opnd0=P.H(P.H_FRAME_LEN)),
            cntmtr=S.cntmtr_ctl(cnt_index=index, mtr_index=index, color_dst=P.B(B_COLOR))))


def table_program(fw, stages):
    """Exact entries and meters of every flow; they are not banked, so no commit is needed."""
    for stage in range(stages):
        for flow in range(FLOWS):
            fw.exact_insert(stage, flow_key(flow), ACT_FLOW, flow)
            fw.meter_cfg(stage, flow, *METER)


def program(fw, policies, stages, cpu_port=0x2A, cpu_queue=5):
    parse_program(fw, policies, cpu_port, cpu_queue)
    stage_program(fw, stages)
    table_program(fw, stages)


# probe frames

def word(kind, length=1, value=0):
    return bytes([kind, length]) + value.to_bytes(2, "big")


def probe_head(flow):
    src, dst = macs(flow)
    return bytes(Ether(src=src, dst=dst, type=ETHERTYPE))


def skip(rng, words):
    return word(TYPE_SKIP, words, rng.randrange(65536)) + rng.randbytes(4 * words - 4)


@dataclass
class BadFrame:
    """A frame that ends in a parse error.

    The error comes from state `state` with code `perr`. A frame that continues keeps its
    bytes up to `emit_end` and from `payload_off` on, because the bytes between them were
    skipped and not extracted. `ipv4_at` is the offset of an IPv4 header that was extracted,
    whose TTL stage 0 decrements.
    """
    kind: str
    frame: bytes
    perr: int
    state: int
    emit_end: int
    payload_off: int
    ipv4_at: int = None
    checked_l4: bool = False
    grab: bytes = b""


def trunc_lookahead(rng, flow):
    """A peek word at the very end of the frame, so its lookahead of the next word is cut off."""
    words = rng.randrange(11, 60)
    frame = probe_head(flow) + skip(rng, words) + word(TYPE_PEEK, 1, rng.randrange(65536))
    return BadFrame("trunc_lookahead", frame, P.PERR_TRUNC, PROBE, 14, len(frame) - 4)


def trunc_window(rng, flow):
    """A grab of 8 bytes at byte 250 of a frame longer than the window."""
    body = probe_head(flow) + word(TYPE_GRAB, 1, rng.randrange(65536)) + skip(rng, (250 - 18) // 4)
    frame = body + word(TYPE_GRAB) + rng.randbytes(rng.randrange(WINDOW - 254 + 4, 400))
    assert len(body) == 250 and len(frame) > WINDOW
    return BadFrame("trunc_window", frame, P.PERR_TRUNC, PROBE, 14, 250, grab=frame[14:14 + GRAB_BYTES])


def budget(rng, flow):
    """Skip words on every step after Ethernet, so the 32nd step does not accept."""
    steps = [skip(rng, 1) for _ in range(BUDGET - 1)]
    frame = probe_head(flow) + b"".join(steps) + word(TYPE_END) + rng.randbytes(rng.randrange(0, 40))
    return BadFrame("budget", frame, P.PERR_BUDGET, PROBE, 14, 14 + 4 * (BUDGET - 1))


def probe_miss(rng, flow):
    frame = probe_head(flow) + word(TYPE_UNKNOWN) + rng.randbytes(rng.randrange(42, 100))
    return BadFrame("probe_miss", frame, P.PERR_MISS, PROBE, 14, 14)


def header_kinds(maker):
    """Frames of the basic graph that break a header rule: (kind, builder, code, state, end)."""
    return [
        ("ihl_low", lambda m: maker.ihl_low(m), P.PERR_LEN_MIN, G.IPV4, 14),
        ("vlan_ihl_low", lambda m: maker.ihl_low(m, vlan=True), P.PERR_LEN_MIN, G.IPV4, 18),
        ("length_mismatch", maker.length_mismatch, P.PERR_LEN_MATCH, G.IPV4, 14),
        ("vlan_deep", maker.vlan_deep, P.PERR_STACK, G.VLAN, 22),
        ("mpls_deep", maker.mpls_deep, P.PERR_STACK, G.MPLS, 30),
        ("not_ipv4", maker.not_ipv4, P.PERR_MISS, G.IPV4, 14),
    ]


def bad_frame(kind, maker, flow):
    """One bad frame of `kind` on `flow`."""
    rng = maker.rng
    probes = {"trunc_lookahead": trunc_lookahead, "trunc_window": trunc_window, "budget": budget,
              "probe_miss": probe_miss}
    if kind in probes:
        return probes[kind](rng, flow)
    if kind == "tcp_cut":
        frame = maker.tcp_cut(macs(flow))
        return BadFrame(kind, frame, P.PERR_TRUNC, G.TCP, 46, 46, ipv4_at=14)
    if kind == "vxlan_inner_ihl_low":
        frame = maker.vxlan_inner_ihl_low(macs(flow))
        return BadFrame(kind, frame, P.PERR_LEN_MIN, G.INNER_IPV4, 64, 64, ipv4_at=14, checked_l4=True)
    for name, build, perr, state, end in header_kinds(maker):
        if name == kind:
            return BadFrame(kind, build(macs(flow)), perr, state, end, end)
    raise ValueError(kind)


KINDS = ("trunc_lookahead", "trunc_window", "tcp_cut", "ihl_low", "vlan_ihl_low", "length_mismatch",
         "vlan_deep", "mpls_deep", "budget", "not_ipv4", "probe_miss", "vxlan_inner_ihl_low")


def ipv4_checksum(header):
    total = sum(int.from_bytes(header[k:k + 2], "big") for k in range(0, len(header), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


def continued(bad):
    """Egress bytes of a frame that continues: kept headers, then the payload from payload_off."""
    head = bytearray(bad.frame[:bad.emit_end])
    head += bad.grab
    if bad.ipv4_at is not None:
        at = bad.ipv4_at
        head[at + 8] = (head[at + 8] - 1) & 0xFF
        length = 4 * (head[at] & 0xF)
        head[at + 10:at + 12] = bytes(2)
        head[at + 10:at + 12] = ipv4_checksum(bytes(head[at:at + length])).to_bytes(2, "big")
    return bytes(head) + bad.frame[bad.payload_off:]
