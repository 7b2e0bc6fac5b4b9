"""TCP and UDP over IPv4 and IPv6 with every header at an odd image byte: field rewrites, a
written L4 checksum, and a 4-byte shim pushed or popped behind the L4 header."""

import struct

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Ether
from scapy.packet import Raw
from scapy.utils import checksum

from lgsmodel import phv as P
from lgsmodel import stage as S
from lgsmodel.csum import ones_add
from lgsmodel.parser import CSUM_IPV4, CSUM_IPV6, CSUM_TCP, CSUM_UDP

DESCRIPTION = __doc__
STAGES = 2
MAC = dict(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")

# parse states
ETH, IPV4, IPV6, TCP_STATE, UDP_STATE, TCP_SHIM, UDP_SHIM = 1, 2, 3, 4, 5, 6, 7

# header image: (first byte, length, header id); words of the L4 headers are formed from an odd
# image byte, and several fields straddle two W containers
IMAGE = {
    "eth": (5, 14, 0),
    "ipv4": (19, 20, 1),
    "ipv6": (41, 40, 2),
    "udp": (81, 8, 3),
    "udp_shim": (89, 4, 4),
    "tcp": (93, 20, 5),
    "tcp_shim": (113, 4, 6),
}
UNUSED_ID = 63

# the low byte of the L4 source port selects the mode
B_MODE = 7
B_PROTO = 8
B_VERSION = 9
PROTO_TCP = 6
PROTO_UDP = 17

MODE_NONE = 0
MODE_REWRITE = 1
MODE_CSUM_WRITE = 2
MODE_PUSH = 3
MODE_POP = 4
MODES = range(5)

# a frame whose L4 destination port is SHIM_PORT carries a shim, which the parser extracts
SHIM_PORT = 0x5EE5
SHIM_BYTES = 4
PUSHED_SHIM = 0xA1B2_C3D4
NEW_IPV4_SRC = 0xC633_640B
NEW_IPV6_SRC_WORD = 0x3FFE_0A0B
NEW_DPORT = 0x1F93
# the L4 checksum that the checksum-write mode writes; its frames are built so that K is their
# correct checksum, and arrive with another value
WRITTEN_CSUM = 0x6B2D


def hid(name):
    return IMAGE[name][2]


def first(name):
    return IMAGE[name][0]


def header_ids():
    ids = [UNUSED_ID] * 256
    for start, length, header in IMAGE.values():
        for k in range(start, start + length):
            ids[k] = header
    return ids


def image_set(at, data):
    """Operations that write bytes data at image byte at, one per W container touched."""
    ops = []
    k = 0
    while k < len(data):
        position = (at + k) % 4
        count = min(4 - position, len(data) - k)
        value = int.from_bytes(data[k:k + count], "big")
        ops.append(S.op(S.ALU_SET, P.W((at + k) // 4), lsb=8 * (4 - position - count), width=8 * count,
                        src=value))
        k += count
    return ops


def image_field(opcode, at, size, value):
    """One operation on a field of size bytes at image byte at, inside one W container."""
    position = at % 4
    assert position + size <= 4, "field straddles two containers"
    return S.op(opcode, P.W(at // 4), lsb=8 * (4 - position - size), width=8 * size, src=value)


def l4_of(proto):
    return "tcp" if proto == PROTO_TCP else "udp"


def checked(ops, hdr_set=0, hdr_clear=0):
    """An action word of ops, none of which names a container that another one names."""
    containers = [P.cnt_split(S.OP.unpack(o)["dst"]) for o in ops]
    assert len(set(containers)) == len(containers), "two operations name one container"
    return S.action_word(ops, hdr_set=hdr_set, hdr_clear=hdr_clear)


def mode_ops(mode, proto, version):
    """Stage 0 operations and (hdr_set, hdr_clear) of one mode for one L4 and IP kind."""
    l4 = first(l4_of(proto))
    ip = first("ipv4" if version == 4 else "ipv6")
    shim = hid(l4_of(proto) + "_shim")
    length_at = ip + 2 if version == 4 else ip + 4
    csum_at = l4 + (16 if proto == PROTO_TCP else 6)
    dport = image_set(l4 + 2, NEW_DPORT.to_bytes(2, "big"))
    if mode == MODE_REWRITE:
        if version == 4:
            ops = image_set(ip + 12, NEW_IPV4_SRC.to_bytes(4, "big")) + [image_field(S.ALU_SUB, ip + 8, 1, 1)]
        else:
            ops = image_set(ip + 20, NEW_IPV6_SRC_WORD.to_bytes(4, "big")) + [image_field(S.ALU_SUB, ip + 7, 1, 1)]
        return ops + dport, 0, 0
    if mode == MODE_CSUM_WRITE:
        return dport, 0, 0
    opcode = S.ALU_ADD if mode == MODE_PUSH else S.ALU_SUB
    ops = [image_field(opcode, length_at, 2, SHIM_BYTES)]
    if proto == PROTO_UDP:
        ops.append(image_field(opcode, l4 + 4, 2, SHIM_BYTES))
    if mode == MODE_PUSH:
        ops += image_set(l4 + (20 if proto == PROTO_TCP else 8), PUSHED_SHIM.to_bytes(4, "big"))
        return ops, 1 << shim, 0
    return ops, 0, 1 << shim


def entries():
    """Parse entries in priority order, as keyword sets of parser.parse_entry."""
    eth = dict(run_len=14, run_dst=first("eth"), marks=[hid("eth")], shift=14)
    out = [
        dict(value_state=ETH, value_la=0x0800 << 16, mask_la=0xFFFF_0000, next_state=IPV4,
             next_off0=0, next_off1=8, **eth),
        dict(value_state=ETH, value_la=0x86DD << 16, mask_la=0xFFFF_0000, next_state=IPV6,
             next_off0=6, next_off1=0, **eth),
        dict(value_state=ETH, accept=1, **eth),
    ]

    # L4 lookahead: destination port in piece 0, source port in piece 1
    ipv4 = dict(run_len=20, run_dst=first("ipv4"), marks=[hid("ipv4")], shift=20, csum=CSUM_IPV4,
                lc_en=1, lc_off=2, lc_add=0, extracts=[(9, 1, P.B(B_PROTO)), (0, 1, P.B(B_VERSION))],
                next_off0=2, next_off1=0)
    ipv6 = dict(run_len=40, run_dst=first("ipv6"), marks=[hid("ipv6")], shift=40, csum=CSUM_IPV6,
                lc_en=1, lc_off=4, lc_add=40, extracts=[(6, 1, P.B(B_PROTO)), (0, 1, P.B(B_VERSION))],
                next_off0=2, next_off1=0)
    for proto, state in ((PROTO_TCP, TCP_STATE), (PROTO_UDP, UDP_STATE)):
        out.append(dict(value_state=IPV4, value_la=0x4500_0000 | proto, mask_la=0xFF00_00FF, next_state=state,
                        **ipv4))
        out.append(dict(value_state=IPV6, value_la=proto << 24, mask_la=0xFF00_0000, next_state=state, **ipv6))
    out.append(dict(value_state=IPV4, value_la=0x4500_0000, mask_la=0xFF00_0000, accept=1, **ipv4))
    out.append(dict(value_state=IPV6, accept=1, **ipv6))

    for proto, state, shim_state, length, role in ((PROTO_TCP, TCP_STATE, TCP_SHIM, 20, CSUM_TCP),
                                                    (PROTO_UDP, UDP_STATE, UDP_SHIM, 8, CSUM_UDP)):
        l4 = dict(run_len=length, run_dst=first(l4_of(proto)), marks=[hid(l4_of(proto))], shift=length,
                  csum=role, extracts=[(1, 1, P.B(B_MODE))])
        out.append(dict(value_state=state, value_la=SHIM_PORT << 16, mask_la=0xFFFF_0000, next_state=shim_state,
                        **l4))
        out.append(dict(value_state=state, accept=1, **l4))
        out.append(dict(value_state=shim_state, accept=1, run_len=SHIM_BYTES, run_dst=first(l4_of(proto) + "_shim"),
                        marks=[hid(l4_of(proto) + "_shim")], shift=SHIM_BYTES))
    return out


def csum_write(proto):
    """Stage 1 operations of the checksum-write mode, after the port rewrite of stage 0.

    The UDP checksum shares a container with the destination port, so it is written a stage later.
    """
    return image_set(first(l4_of(proto)) + (16 if proto == PROTO_TCP else 6), WRITTEN_CSUM.to_bytes(2, "big"))


def rules():
    """(mode, protocol, IP version) -> stage 0 action word index, for every mode that acts."""
    out = {}
    for mode in MODES:
        if mode == MODE_NONE:
            continue
        for proto in (PROTO_TCP, PROTO_UDP):
            for version in (4, 6):
                out[(mode, proto, version)] = 1 + len(out)
    return out


def program(fw):
    for index, fields in enumerate(entries()):
        fw.parser_entry(index, **fields)
    fw.parser_global(ETH, init_off0=12, init_off1=14)
    fw.deparse_hdr_ids(header_ids())
    fw.deparse_global(cpu_port=0)

    key = [448] * 16 + [P.cnt_phv_bytes(P.B(n))[0] for n in (B_MODE, B_PROTO, B_VERSION)]
    fw.xbar_select(0, key)
    fw.stage_policy(0, default_action=0)
    for row, ((mode, proto, version), action) in enumerate(rules().items()):
        ops, hdr_set, hdr_clear = mode_ops(mode, proto, version)
        fw.action_word(0, action, checked(ops, hdr_set, hdr_clear))
        fw.tcam_write(0, row, *rule_key(mode, proto, version), action)

    fw.xbar_select(1, key)
    fw.stage_policy(1, default_action=0)
    for row, proto in enumerate((PROTO_TCP, PROTO_UDP)):
        fw.action_word(1, 1 + row, checked(csum_write(proto)))
        fw.tcam_write(1, row, *rule_key(MODE_CSUM_WRITE, proto, None), 1 + row)
    fw.commit()


def rule_key(mode, proto, version):
    value, mask = mode << 56 | proto << 48, 0xFF << 56 | 0xFF << 48
    if version is not None:
        value, mask = value | version << 44, mask | 0xF << 44
    return value, mask


# independent expectation

def split(frame):
    """(Ethernet and IP header, L4 header, L4 rest up to the IP length, trailing pad) of a frame."""
    pkt = Ether(frame)
    if IP in pkt:
        ip_len = 4 * pkt[IP].ihl
        end = 14 + pkt[IP].len
    else:
        ip_len = 40
        end = 14 + 40 + pkt[IPv6].plen
    l4_len = 20 if TCP in pkt else 8
    head = 14 + ip_len
    return (bytearray(frame[:head]), bytearray(frame[head:head + l4_len]), bytes(frame[head + l4_len:end]),
            bytes(frame[end:]))


def l4_sum(ip_head, proto, length, l4_header, rest):
    """The TCP or UDP checksum of a segment, with its own field zero, over a pseudo-header of length."""
    version = ip_head[14] >> 4
    if version == 4:
        pseudo = bytes(ip_head[26:34]) + struct.pack("!BBH", 0, proto, length)
    else:
        pseudo = bytes(ip_head[22:54]) + struct.pack("!I3xB", length, proto)
    header = bytearray(l4_header)
    at = 16 if proto == PROTO_TCP else 6
    header[at:at + 2] = b"\x00\x00"
    return checksum(pseudo + bytes(header) + rest)


def proto_of(ip_head):
    return ip_head[23] if ip_head[14] >> 4 == 4 else ip_head[20]


def mode_of(frame):
    head, l4_header, _, _ = split(frame)
    return l4_header[1]


def expected(frame):
    """The egress frame that the deparser rules give for a test frame, without the model.

    The IPv4 header checksum is recomputed. The L4 checksum of a frame whose shim is pushed or
    popped keeps the pseudo-header length of the arriving frame, because the incremental update
    does not see that length.
    """
    head, l4_header, rest, pad = split(frame)
    proto = proto_of(head)
    version = head[14] >> 4
    udp = proto == PROTO_UDP
    mode = l4_header[1]
    old_length = len(l4_header) + len(rest)
    csum_at = 16 if proto == PROTO_TCP else 6

    if mode == MODE_REWRITE:
        if version == 4:
            head[26:30] = NEW_IPV4_SRC.to_bytes(4, "big")
            head[22] = (head[22] - 1) & 0xFF
        else:
            head[34:38] = NEW_IPV6_SRC_WORD.to_bytes(4, "big")
            head[21] = (head[21] - 1) & 0xFF
    if mode in (MODE_REWRITE, MODE_CSUM_WRITE):
        l4_header[2:4] = NEW_DPORT.to_bytes(2, "big")
    if mode == MODE_CSUM_WRITE:
        l4_header[csum_at:csum_at + 2] = WRITTEN_CSUM.to_bytes(2, "big")
    if mode in (MODE_PUSH, MODE_POP):
        delta = SHIM_BYTES if mode == MODE_PUSH else -SHIM_BYTES
        rest = PUSHED_SHIM.to_bytes(4, "big") + rest if mode == MODE_PUSH else rest[SHIM_BYTES:]
        at = 16 if version == 4 else 18
        head[at:at + 2] = (int.from_bytes(head[at:at + 2], "big") + delta).to_bytes(2, "big")
        if udp:
            l4_header[4:6] = (int.from_bytes(l4_header[4:6], "big") + delta).to_bytes(2, "big")

    if version == 4:
        head[24:26] = b"\x00\x00"
        head[24:26] = checksum(bytes(head[14:34])).to_bytes(2, "big")
    if not (udp and l4_header[csum_at:csum_at + 2] == b"\x00\x00"):
        value = l4_sum(head, proto, old_length, l4_header, rest)
        if udp and value == 0:
            value = 0xFFFF
        l4_header[csum_at:csum_at + 2] = value.to_bytes(2, "big")
    return bytes(head + l4_header) + rest + pad


# traffic

def fresh_checksum(frame):
    """The L4 checksum that a sender computes for the frame, before the UDP zero rule."""
    head, l4_header, rest, _ = split(frame)
    return l4_sum(head, proto_of(head), len(l4_header) + len(rest), l4_header, rest)


def with_word_added(frame, at, value):
    data = bytearray(frame)
    word = int.from_bytes(data[at:at + 2], "big")
    data[at:at + 2] = ones_add(word, value).to_bytes(2, "big")
    return bytes(data)


def put_csum(frame, value):
    head, l4_header, _, _ = split(frame)
    at = len(head) + (16 if proto_of(head) == PROTO_TCP else 6)
    data = bytearray(frame)
    data[at:at + 2] = value.to_bytes(2, "big")
    return bytes(data)


def frame_of(rng, mode, proto, version, shim, payload_len):
    if version == 4:
        ip = IP(src="10.%d.%d.1" % (rng.randrange(256), rng.randrange(256)), dst="10.0.%d.2" % rng.randrange(256),
                ttl=rng.randrange(2, 256), id=rng.randrange(65536))
    else:
        ip = IPv6(src="2001:db8::%x" % rng.randrange(65536), dst="2001:db8:1::%x" % rng.randrange(65536),
                  hlim=rng.randrange(2, 256))
    ports = dict(sport=rng.randrange(256) << 8 | mode, dport=SHIM_PORT if shim else rng.randrange(1, 0x5EE0))
    if proto == PROTO_TCP:
        l4 = TCP(seq=rng.getrandbits(32), ack=rng.getrandbits(32), flags=rng.choice(["S", "A", "PA"]),
                 window=rng.randrange(65536), **ports)
    else:
        l4 = UDP(**ports)
    body = rng.randbytes(SHIM_BYTES if shim else 0) + rng.randbytes(payload_len)
    return bytes(Ether(**MAC) / ip / l4 / Raw(body))


def steered(frame, shim, target):
    """The frame with its first payload word changed, so that its fresh L4 checksum is target."""
    head, l4_header, _, _ = split(frame)
    at = len(head) + len(l4_header) + (SHIM_BYTES if shim else 0)
    current = fresh_checksum(frame)
    return with_word_added(frame, at, ones_add(current, ~target & 0xFFFF))


def make(rng, mode, proto, version):
    """One test frame of a mode; the field `steer` says what its L4 checksum was built for."""
    shim = mode == MODE_POP or (mode != MODE_PUSH and rng.random() < 0.4)
    frame = frame_of(rng, mode, proto, version, shim, rng.randrange(2, 90))
    kind = "plain"
    if mode == MODE_CSUM_WRITE:
        frame = steered(frame, shim, WRITTEN_CSUM)
        if fresh_checksum(frame) != WRITTEN_CSUM:
            return None
        garbage = 0 if proto == PROTO_UDP and rng.random() < 0.3 else rng.choice([0x0001, 0x1234, 0xFFFE])
        frame = put_csum(frame, garbage)
        kind = "written over zero" if garbage == 0 else "written"
    elif mode == MODE_REWRITE and rng.random() < 0.25:
        # the rewritten frame's checksum computes to zero
        egress = expected(put_csum(frame, 0x0001))
        frame = steered(frame, shim, ones_add(fresh_checksum(frame), ~fresh_checksum(egress) & 0xFFFF))
        frame = put_csum(frame, fresh_checksum(frame) or 0xFFFF)
        if fresh_checksum(expected(frame)) != 0:
            return None
        kind = "computes to zero"
    else:
        frame = put_csum(frame, fresh_checksum(frame) or 0xFFFF)
        if proto == PROTO_UDP and mode != MODE_NONE and rng.random() < 0.2:
            frame = put_csum(frame, 0)
            kind = "zero"
    frame += bytes(max(0, 60 - len(frame)))
    return frame, kind


def traffic(rng, count):
    out = []
    while len(out) < count:
        n = len(out)
        mode = MODES[n % len(MODES)]
        proto = (PROTO_TCP, PROTO_UDP)[n // len(MODES) % 2]
        version = (4, 6)[n // (2 * len(MODES)) % 2]
        made = make(rng, mode, proto, version)
        if made is not None:
            out.append((rng.randrange(4), made[0]))
    return out


def kind_of(frame):
    """What the frame's checksum case is: its mode, L4, IP version and checksum kind."""
    head, l4_header, rest, _ = split(frame)
    proto = proto_of(head)
    mode = l4_header[1]
    csum_at = 16 if proto == PROTO_TCP else 6
    field = int.from_bytes(l4_header[csum_at:csum_at + 2], "big")
    if mode == MODE_CSUM_WRITE:
        csum = "written over zero" if field == 0 else "written"
    elif proto == PROTO_UDP and field == 0:
        csum = "zero"
    elif mode == MODE_REWRITE and fresh_checksum(expected(frame)) == 0:
        csum = "computes to zero"
    else:
        csum = "plain"
    return mode, proto, head[14] >> 4, csum
