from dataclasses import dataclass, field

from . import phv as P
from .csum import ones_add, ones_sum, region_sum, sent_bytes
from .fields import Layout

PARSE_ENTRIES = 128
WINDOW = 256
BUDGET = 32
STACKS = 4

CSUM_NONE = 0
CSUM_IPV4 = 1
CSUM_IPV6 = 2
CSUM_TCP = 3
CSUM_UDP = 4

FX_BITS = 19
FX = Layout(("dst", 0, 8), ("size", 8, 2), ("off", 10, 8), ("en", 18, 1))
FX_BYTES = [1, 2, 4, 4]

ENTRY = Layout(
    ("valid", 0, 1), ("value_state", 1, 8), ("mask_state", 9, 8), ("value_la", 17, 32),
    ("mask_la", 49, 32), ("accept", 81, 1), ("next_state", 82, 8), ("next_off0", 90, 8),
    ("next_off1", 98, 8), ("shift_len", 106, 1), ("shift", 107, 8), ("len_pos", 115, 5),
    ("len_width_m1", 120, 4), ("len_scale", 124, 2), ("len_min", 126, 8), ("lc_en", 134, 1),
    ("lc_off", 135, 8), ("lc_add", 143, 8), ("run_off", 151, 8), ("run_len", 159, 7),
    ("run_dst", 166, 8), ("stack_en", 174, 1), ("stack_id", 175, 2), ("stack_stride", 177, 8),
    ("stack_max", 185, 4), ("csum", 189, 3), ("mark0_id", 192, 6), ("mark0_en", 198, 1),
    ("mark1_id", 199, 6), ("mark1_en", 205, 1), ("fx0", 206, FX_BITS), ("fx1", 225, FX_BITS),
    ("fx2", 244, FX_BITS), ("fx3", 263, FX_BITS),
)

GLOBAL = Layout(("init_state", 0, 8), ("init_off0", 8, 8), ("init_off1", 16, 8),
                ("share0", 24, 6), ("share1", 30, 6), ("share2", 36, 6), ("share3", 42, 6))
GLOBAL_RESET = GLOBAL.pack(share0=32, share1=32, share2=32, share3=32)


def fx(dst, size, off):
    return FX.pack(dst=dst, size=size, off=off, en=1)


def size_code(nbytes):
    return {1: 0, 2: 1, 4: 2}[nbytes]


ALIASES = {"state": "value_state", "match": "value_la", "mask": "mask_la", "next": "next_state",
           "extract": "extracts"}


def parse_entry(**fields):
    """Pack a valid parse entry; extracts are (offset, bytes, container id), marks header ids."""
    for alias, name in ALIASES.items():
        if alias in fields:
            fields[name] = fields.pop(alias)
    extracts = fields.pop("extracts", ())
    marks = fields.pop("marks", ())
    values = dict(valid=1, mask_state=0xFF)
    for i, (off, nbytes, dst) in enumerate(extracts):
        values["fx%d" % i] = fx(dst, size_code(nbytes), off)
    for i, hid in enumerate(marks):
        values["mark%d_id" % i] = hid
        values["mark%d_en" % i] = 1
    values.update(fields)
    return ENTRY.pack(**values)


@dataclass
class ParseResult:
    kind: int
    perr: int
    phv: P.Phv
    meta: P.Meta
    steps: int
    policy: int = None
    trace: list = field(default_factory=list)


class ParserConfig:
    def __init__(self, entries, policies, glob):
        self.entries = []
        for i in range(PARSE_ENTRIES):
            e = ENTRY.unpack(entries.get(i, 0))
            e["fx"] = [FX.unpack(e["fx%d" % k]) for k in range(4)]
            self.entries.append(e)
        self.policies = [policies.get(s, 0) & 3 for s in range(256)]
        self.glob = GLOBAL.unpack(glob)

    def lookup(self, key):
        for i, e in enumerate(self.entries):
            if not e["valid"]:
                continue
            value = (e["value_state"] << 32) | e["value_la"]
            mask = (e["mask_state"] << 32) | e["mask_la"]
            if (key ^ value) & mask == 0:
                return i, e
        return None, None


class _Frame:
    def __init__(self, frame):
        self.limit = min(len(frame), WINDOW)
        self.data = frame[:self.limit]

    def byte(self, x):
        return self.data[x] if 0 <= x < self.limit else 0

    def word(self, x):
        return (self.byte(x) << 8) | self.byte(x + 1)

    def value(self, x, nbytes):
        v = 0
        for k in range(nbytes):
            v = (v << 8) | self.byte(x + k)
        return v

    def span_sum(self, start, nbytes):
        return ones_sum(bytes(self.byte(start + k) for k in range(nbytes)))


def parse(cfg, frame, port, ts_ingress=0, epoch=0, hdr_id=None):
    """Parse one frame with cfg.

    hdr_id lists the deparser's header id of every image byte for the frame's epoch. The L4
    sums then count only the image bytes that the valid headers of the parse would send.
    Without it every image byte counts, which is enough for callers that want the slot kind.
    """
    frame = bytes(frame)
    win = _Frame(frame)
    limit = win.limit
    phv = P.Phv()
    meta = P.Meta(kind=P.SLOT_PKT, epoch=epoch, port=port, frame_len=len(frame),
                  ts_ingress=ts_ingress)
    g = cfg.glob
    state, cursor, off0, off1 = g["init_state"], 0, g["init_off0"], g["init_off1"]
    depth = [0] * STACKS
    level = P.CSUM_OUTER
    addr_sum = [0, 0]
    perr = P.PERR_NONE
    steps = 0
    trace = []

    while True:
        p0, p1 = cursor + off0, cursor + off1
        piece0, piece1 = win.word(p0), win.word(p1)
        trunc0, trunc1 = p0 + 2 > limit, p1 + 2 > limit
        la = (piece0 << 16) | piece1
        key = (state << 32) | la
        index, e = cfg.lookup(key)
        trace.append((state, cursor, index))
        fail_state = state

        if e is None:
            perr = P.PERR_MISS
            break

        # shift
        if e["shift_len"]:
            width = e["len_width_m1"] + 1
            length_mask = ((1 << width) - 1) << e["len_pos"]
            length_field = (la >> e["len_pos"]) & ((1 << width) - 1)
            shift = (length_field << e["len_scale"]) + e["shift"]
        else:
            length_mask = 0
            length_field = 0
            shift = e["shift"]
        length_mask &= 0xFFFFFFFF

        used = e["mask_la"] | length_mask
        run_n = min(e["run_len"], 64)
        csum_span = {CSUM_IPV4: 20, CSUM_IPV6: 40, CSUM_TCP: 4, CSUM_UDP: 4}.get(e["csum"], 0)
        trunc = ((trunc0 and used & 0xFFFF0000) or (trunc1 and used & 0xFFFF)
                 or (e["run_len"] and cursor + e["run_off"] + run_n > limit)
                 or any(x["en"] and cursor + x["off"] + FX_BYTES[x["size"]] > limit for x in e["fx"])
                 or (e["lc_en"] and cursor + e["lc_off"] + 2 > limit)
                 or (csum_span and cursor + csum_span - 1 > limit - 1)
                 or cursor + shift > limit)
        if trunc:
            perr = P.PERR_TRUNC
            break
        if e["shift_len"] and length_field < e["len_min"]:
            perr = P.PERR_LEN_MIN
            break
        if e["lc_en"] and cursor + e["lc_add"] + win.word(cursor + e["lc_off"]) > len(frame):
            perr = P.PERR_LEN_MATCH
            break
        d = depth[e["stack_id"]] if e["stack_en"] else 0
        if e["stack_en"] and d >= e["stack_max"]:
            perr = P.PERR_STACK
            break

        # run extract
        hdr = e["run_dst"] + d * e["stack_stride"]
        for k in range(run_n):
            if hdr + k < P.IMAGE_BYTES:
                phv.set_image_byte(hdr + k, win.byte(cursor + e["run_off"] + k))

        # field extracts
        for x in e["fx"]:
            if not x["en"]:
                continue
            cls, idx = P.cnt_split(x["dst"])
            if cls == 3:
                continue
            phv.set(P.cnt_id(cls, (idx + d) % 64), win.value(cursor + x["off"], FX_BYTES[x["size"]]))

        # header marks
        for m in (0, 1):
            if e["mark%d_en" % m]:
                meta.hdr_valid |= 1 << ((e["mark%d_id" % m] + d) % 64)

        # checksum role
        role = e["csum"]
        if role in (CSUM_IPV4, CSUM_IPV6):
            if meta.csum[level].l4_kind and level == P.CSUM_OUTER:
                level = P.CSUM_INNER
            record = meta.csum[level]
            record.ip_kind = 1 if role == CSUM_IPV4 else 2
            record.ip_off, record.l4_kind, record.l4_off = hdr & 0xFF, 0, 0
            if role == CSUM_IPV4:
                addr_sum[level] = win.span_sum(cursor + 12, 8)
            else:
                addr_sum[level] = win.span_sum(cursor + 8, 32)
        elif role in (CSUM_TCP, CSUM_UDP):
            meta.csum[level].l4_kind = 1 if role == CSUM_TCP else 2
            meta.csum[level].l4_off = hdr & 0xFF

        if e["stack_en"]:
            depth[e["stack_id"]] += 1

        cursor += shift
        state, off0, off1 = e["next_state"], e["next_off0"], e["next_off1"]
        steps += 1
        if e["accept"]:
            break
        if steps == BUDGET:
            perr = P.PERR_BUDGET
            break

    # l4 sums over the sent bytes of the finished image, each without its own checksum field
    image = phv.image()
    sent = None if hdr_id is None else sent_bytes(hdr_id, meta.hdr_valid)
    for number, record in enumerate(meta.csum):
        if record.l4_kind:
            skip = record.l4_off + (16 if record.l4_kind == 1 else 6)
            record.l4_sum = ones_add(addr_sum[number], region_sum(image, record.l4_off, skip, sent))
        else:
            record.l4_sum = 0
    meta.payload_off = cursor
    meta.perr = perr
    policy = None
    if perr != P.PERR_NONE:
        policy = cfg.policies[fail_state]
        meta.kind = {P.POLICY_CONTINUE: P.SLOT_PKT, P.POLICY_CPU: P.SLOT_PUNT}.get(policy, P.SLOT_DROP)

    # intrinsic metadata
    phv.set(P.B(P.B_INGRESS_PORT), port)
    phv.set(P.B(P.B_PARSE_ERROR), perr)
    phv.set(P.B(P.B_EGRESS_PORT), port)
    phv.set(P.B(P.B_EGRESS_QUEUE), 0)
    phv.set(P.B(P.B_EGRESS_FLAGS), 0)
    phv.set(P.B(P.B_MIRROR_SESSION), 0)
    phv.set(P.H(P.H_FRAME_LEN), len(frame))
    phv.set(P.H(P.H_INGRESS_TIME_LO), ts_ingress & 0xFFFF)
    phv.set(P.H(P.H_INGRESS_TIME_HI), (ts_ingress >> 16) & 0xFFFF)
    return ParseResult(meta.kind, perr, phv, meta, steps, policy, trace)
