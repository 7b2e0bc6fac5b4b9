from dataclasses import dataclass, field

NUM_ENTRIES = 128
NUM_STATES = 256
WINDOW = 256
BUDGET = 32
CHUNK_BITS = 96

PERR_NONE, PERR_TRUNC, PERR_LEN_MIN, PERR_LEN_MATCH, PERR_STACK, PERR_BUDGET, PERR_MISS = range(7)
POLICY_DROP, POLICY_CONTINUE, POLICY_CPU = 0, 1, 2
SLOT_NONE, SLOT_PKT, SLOT_DROP, SLOT_PUNT, SLOT_CTRL, SLOT_SCRUB = range(6)
CSUM_NONE, CSUM_IPV4, CSUM_IPV6, CSUM_TCP, CSUM_UDP = range(5)
IP_NONE, IP_V4, IP_V6 = 0, 1, 2
L4_NONE, L4_TCP, L4_UDP = 0, 1, 2
CLS_B, CLS_H, CLS_W = 0, 1, 2

# intrinsic containers
B_INGRESS_PORT, B_PARSE_ERROR, B_EGRESS_PORT = 0, 1, 2
B_EGRESS_QUEUE, B_EGRESS_FLAGS, B_MIRROR_SESSION = 3, 4, 5
H_FRAME_LEN, H_TIME_LO, H_TIME_HI = 0, 1, 2


def cnt(cls, idx):
    return (cls << 6) | idx


@dataclass
class FieldExtract:
    off: int
    size: int  # bytes: 1, 2 or 4
    dst: int  # container id, class in 7:6

    def encode(self):
        code = {1: 0, 2: 1, 4: 2}[self.size]
        return (1 << 18) | (self.off << 10) | (code << 8) | self.dst


@dataclass
class Entry:
    state: int = 0
    state_mask: int = 0xFF
    la: int = 0
    la_mask: int = 0
    accept: bool = False
    next_state: int = 0
    next_off0: int = 0
    next_off1: int = 0
    shift: int = 0
    shift_len: bool = False
    len_pos: int = 0
    len_width: int = 1
    len_scale: int = 0
    len_min: int = 0
    lc: bool = False
    lc_off: int = 0
    lc_add: int = 0
    run_off: int = 0
    run_len: int = 0
    run_dst: int = 0
    stack: bool = False
    stack_id: int = 0
    stack_stride: int = 0
    stack_max: int = 0
    csum: int = CSUM_NONE
    marks: list = field(default_factory=list)
    fx: list = field(default_factory=list)
    valid: bool = True

    def encode(self):
        v = 0

        def put(lsb, width, value):
            nonlocal v
            assert 0 <= value < (1 << width), (lsb, width, value)
            v |= value << lsb

        put(0, 1, int(self.valid))
        put(1, 8, self.state)
        put(9, 8, self.state_mask)
        put(17, 32, self.la)
        put(49, 32, self.la_mask)
        put(81, 1, int(self.accept))
        put(82, 8, self.next_state)
        put(90, 8, self.next_off0)
        put(98, 8, self.next_off1)
        put(106, 1, int(self.shift_len))
        put(107, 8, self.shift)
        put(115, 5, self.len_pos)
        put(120, 4, self.len_width - 1)
        put(124, 2, self.len_scale)
        put(126, 8, self.len_min)
        put(134, 1, int(self.lc))
        put(135, 8, self.lc_off)
        put(143, 8, self.lc_add)
        put(151, 8, self.run_off)
        put(159, 7, self.run_len)
        put(166, 8, self.run_dst)
        put(174, 1, int(self.stack))
        put(175, 2, self.stack_id)
        put(177, 8, self.stack_stride)
        put(185, 4, self.stack_max)
        put(189, 3, self.csum)
        assert len(self.marks) <= 2 and len(self.fx) <= 4
        for i, hid in enumerate(self.marks):
            put(192 + 7 * i, 7, 0x40 | hid)
        for i, f in enumerate(self.fx):
            put(206 + 19 * i, 19, f.encode())
        return v

    def chunks(self):
        v = self.encode()
        return [(v >> (CHUNK_BITS * c)) & ((1 << CHUNK_BITS) - 1) for c in range(3)]


@dataclass
class Config:
    entries: list  # 128 Entry or None
    policy: list  # 256 ints
    init_state: int = 0
    init_off0: int = 0
    init_off1: int = 0
    share: tuple = (16, 16, 16, 16)

    def global_word(self):
        v = self.init_state | (self.init_off0 << 8) | (self.init_off1 << 16)
        for p, s in enumerate(self.share):
            v |= s << (24 + 6 * p)
        return v


def ones_sum(words):
    t = 0
    for w in words:
        t += w
        while t > 0xFFFF:
            t = (t & 0xFFFF) + (t >> 16)
    return t


def be16(data, pos):
    return (data[pos] << 8) | data[pos + 1]


def region_sum(img, start, skip, sent=None):
    """Sum of image bytes from start to 255 in words from start, skip and skip + 1 as zero,
    and given the sent bytes, every byte that is not sent as zero."""
    data = bytearray(img[start:256])
    for pos in (skip, skip + 1):
        if start <= pos < 256:
            data[pos - start] = 0
    if sent is not None:
        for pos in range(start, 256):
            if not sent[pos]:
                data[pos - start] = 0
    if len(data) % 2:
        data.append(0)
    return ones_sum(be16(data, i) for i in range(0, len(data), 2))


@dataclass
class CsumLevel:
    ip_kind: int = IP_NONE
    ip_off: int = 0
    l4_kind: int = L4_NONE
    l4_off: int = 0
    l4_sum: int = 0


@dataclass
class Result:
    kind: int
    perr: int
    policy: int
    payload_off: int
    hdr_valid: int
    img: bytearray
    h: list
    b: list
    csum: list
    steps: int


def sent_bytes(hdr_ids, hdr_valid):
    """Image bytes that the deparser would send, from its header id of every byte."""
    return [bool((hdr_valid >> hdr_ids[k]) & 1) for k in range(256)]


def parse(cfg: Config, frame: bytes, port: int, ts: int, hdr_ids=None):
    """Parse one frame as the parser documentation specifies. hdr_ids is the deparser's
    header id of every image byte in the bank of the frame's epoch, all zero by default."""
    length = len(frame)
    limit = min(length, WINDOW)
    state, cursor = cfg.init_state, 0
    off0, off1 = cfg.init_off0, cfg.init_off1
    depth = [0, 0, 0, 0]
    steps = 0
    img = bytearray(256)
    h = [0] * 64
    b = [0] * 64
    hdr = 0
    levels = [CsumLevel(), CsumLevel()]
    addr_sum = [0, 0]
    level = 0
    perr = PERR_NONE
    err_state = None

    def byte(x):
        return frame[x] if x < limit else 0

    while True:
        step_state = state
        p0, p1 = cursor + off0, cursor + off1
        piece0 = (byte(p0) << 8) | byte(p0 + 1)
        piece1 = (byte(p1) << 8) | byte(p1 + 1)
        t0, t1 = p0 + 2 > limit, p1 + 2 > limit
        key = (state << 32) | (piece0 << 16) | piece1
        win = None
        for e in cfg.entries:
            if e is None or not e.valid:
                continue
            value = (e.state << 32) | e.la
            mask = (e.state_mask << 32) | e.la_mask
            if (key ^ value) & mask == 0:
                win = e
                break
        if win is None:
            perr, err_state = PERR_MISS, state
            break
        e = win
        la = (piece0 << 16) | piece1
        fmask = ((1 << e.len_width) - 1) << e.len_pos
        fld = (la & fmask & 0xFFFFFFFF) >> e.len_pos
        shift = ((fld << e.len_scale) + e.shift) if e.shift_len else e.shift
        used = e.la_mask | ((fmask & 0xFFFFFFFF) if e.shift_len else 0)
        n = min(e.run_len, 64)
        d = depth[e.stack_id] if e.stack else 0
        trunc = (t0 and used >> 16) or (t1 and used & 0xFFFF)
        if n and cursor + e.run_off + n > limit:
            trunc = True
        for f in e.fx:
            if cursor + f.off + f.size > limit:
                trunc = True
        if e.lc and cursor + e.lc_off + 2 > limit:
            trunc = True
        span = {CSUM_IPV4: 20, CSUM_IPV6: 40, CSUM_TCP: 4, CSUM_UDP: 4}.get(e.csum, 0)
        if span and cursor + span > limit:
            trunc = True
        if cursor + shift > limit:
            trunc = True
        if trunc:
            perr = PERR_TRUNC
        elif e.shift_len and fld < e.len_min:
            perr = PERR_LEN_MIN
        elif e.lc and cursor + e.lc_add + be16(frame, cursor + e.lc_off) > length:
            perr = PERR_LEN_MATCH
        elif e.stack and d >= e.stack_max:
            perr = PERR_STACK
        if perr != PERR_NONE:
            err_state = state
            break

        # actions
        dst = e.run_dst + d * e.stack_stride
        for i in range(n):
            if dst + i < 256:
                img[dst + i] = frame[cursor + e.run_off + i]
        for f in e.fx:
            val = int.from_bytes(frame[cursor + f.off:cursor + f.off + f.size], "big")
            cls, idx = f.dst >> 6, ((f.dst & 63) + d) % 64
            if cls == CLS_B:
                b[idx] = val & 0xFF
            elif cls == CLS_H:
                h[idx] = val & 0xFFFF
            elif cls == CLS_W:
                img[4 * idx:4 * idx + 4] = val.to_bytes(4, "big")
        for hid in e.marks:
            hdr |= 1 << ((hid + d) % 64)
        if e.csum in (CSUM_IPV4, CSUM_IPV6):
            if levels[level].l4_kind != L4_NONE and level == 0:
                level = 1
            lo, hi = (12, 20) if e.csum == CSUM_IPV4 else (8, 40)
            levels[level] = CsumLevel(IP_V4 if e.csum == CSUM_IPV4 else IP_V6, dst & 0xFF)
            addr_sum[level] = ones_sum(be16(frame, cursor + i) for i in range(lo, hi, 2))
        elif e.csum in (CSUM_TCP, CSUM_UDP):
            levels[level].l4_kind = L4_TCP if e.csum == CSUM_TCP else L4_UDP
            levels[level].l4_off = dst & 0xFF
        if e.stack:
            depth[e.stack_id] += 1
        cursor += shift
        state, off0, off1 = e.next_state, e.next_off0, e.next_off1
        steps += 1
        if e.accept:
            break
        if steps == BUDGET:
            perr, err_state = PERR_BUDGET, step_state
            break

    if perr == PERR_NONE:
        policy, kind = POLICY_CONTINUE, SLOT_PKT
    else:
        policy = cfg.policy[err_state]
        kind = {POLICY_DROP: SLOT_DROP, POLICY_CONTINUE: SLOT_PKT,
                POLICY_CPU: SLOT_PUNT}.get(policy, SLOT_DROP)
    b[B_INGRESS_PORT] = port
    b[B_PARSE_ERROR] = perr
    b[B_EGRESS_PORT] = port
    b[B_EGRESS_QUEUE] = b[B_EGRESS_FLAGS] = b[B_MIRROR_SESSION] = 0
    h[H_FRAME_LEN] = length
    h[H_TIME_LO] = ts & 0xFFFF
    h[H_TIME_HI] = (ts >> 16) & 0xFFFF

    # l4 sums over the sent bytes of the finished image, each without its own checksum field
    sent = sent_bytes(hdr_ids or [0] * 256, hdr)
    for k, lv in enumerate(levels):
        if lv.l4_kind != L4_NONE:
            skip = lv.l4_off + (16 if lv.l4_kind == L4_TCP else 6)
            lv.l4_sum = ones_sum([addr_sum[k], region_sum(img, lv.l4_off, skip, sent)])
    return Result(kind, perr, policy, cursor, hdr, img, h, b, levels, steps)


# slot layout, least significant field first
CSUM_FIELDS = [("l4_sum", 16), ("l4_off", 8), ("l4_kind", 2), ("ip_off", 8), ("ip_kind", 2)]
META_FIELDS = [
    ("ctrl_status", 4), ("ctrl_index", 16), ("ctrl_clear", 1), ("ctrl_array", 1),
    ("ctrl_op", 4), ("ctrl_stage", 4),
    *[(f"{name}{k}", width) for k in range(2) for name, width in CSUM_FIELDS],
    ("ts_pipe", 32), ("ts_ingress", 32), ("buf_ptr", 9), ("frame_len", 14),
    ("payload_off", 9), ("perr", 3), ("hdr_valid", 64), ("port", 2), ("epoch", 1), ("kind", 3),
]
PHV_BITS = 64 * 8 + 64 * 16 + 64 * 32
KIND_LSB = PHV_BITS + sum(width for name, width in META_FIELDS if name != "kind")


def decode_slot(v):
    s = {}
    pos = PHV_BITS
    for name, width in META_FIELDS:
        s[name] = (v >> pos) & ((1 << width) - 1)
        pos += width
    s["b"] = [(v >> (8 * i)) & 0xFF for i in range(64)]
    s["h"] = [(v >> (512 + 16 * i)) & 0xFFFF for i in range(64)]
    w = [(v >> (1536 + 32 * i)) & 0xFFFFFFFF for i in range(64)]
    s["w"] = w
    s["img"] = b"".join(x.to_bytes(4, "big") for x in w)
    return s


def compare(slot, res: Result, frame_len, port):
    """Differences between a decoded slot and the model's result."""
    diffs = []

    def chk(name, got, exp):
        if got != exp:
            diffs.append(f"{name}: got {got:#x} expected {exp:#x}")

    chk("kind", slot["kind"], res.kind)
    chk("perr", slot["perr"], res.perr)
    chk("port", slot["port"], port)
    chk("frame_len", slot["frame_len"], frame_len)
    chk("payload_off", slot["payload_off"], res.payload_off)
    chk("hdr_valid", slot["hdr_valid"], res.hdr_valid)
    for k, lv in enumerate(res.csum):
        for name, _ in CSUM_FIELDS:
            chk(f"{name}{k}", slot[f"{name}{k}"], getattr(lv, name))
    for i in range(64):
        chk(f"B{i}", slot["b"][i], res.b[i])
        chk(f"H{i}", slot["h"][i], res.h[i])
        chk(f"W{i}", slot["w"][i], int.from_bytes(res.img[4 * i:4 * i + 4], "big"))
    return diffs
