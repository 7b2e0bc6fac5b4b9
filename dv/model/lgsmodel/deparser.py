from dataclasses import dataclass

from . import phv as P
from .csum import ipv4_header_checksum, l4_update, ones_add, ones_sum, region_sum, sent_bytes
from .fields import Layout, get

HDR_ID_BITS = 6
GLOBAL = Layout(("cpu_port", 0, 8), ("cpu_queue", 8, 4))

TX_DROP_PARSE = 0
TX_DROP_ACTION = 1
NUM_TX_DROP = 2


@dataclass
class TxUser:
    egress_port: int = 0
    queue: int = 0
    drop: int = 0
    mirror: int = 0
    mirror_session: int = 0
    ingress_port: int = 0
    ts_ingress: int = 0
    perr: int = 0

    def value(self, sof=1):
        return (sof | self.egress_port << 1 | self.queue << 9 | self.drop << 13 | self.mirror << 14
                | self.mirror_session << 15 | self.ingress_port << 23
                | (self.ts_ingress & 0xFFFFFFFF) << 25 | self.perr << 57)

    @classmethod
    def from_value(cls, value):
        return cls(egress_port=get(value, 1, 8), queue=get(value, 9, 4), drop=get(value, 13, 1),
                   mirror=get(value, 14, 1), mirror_session=get(value, 15, 8),
                   ingress_port=get(value, 23, 2), ts_ingress=get(value, 25, 32), perr=get(value, 57, 3))


@dataclass
class Egress:
    """A frame sent on lane `lane`, or a frame not sent (data None) with its drop reason."""
    lane: int
    data: bytes = None
    tuser: TxUser = None
    drop: int = None
    perr: int = 0
    kind: int = P.SLOT_PKT

    @property
    def sent(self):
        return self.data is not None


class DeparserConfig:
    def __init__(self, entries):
        self.hdr_id = []
        for j in range(16):
            e = entries.get(j, 0)
            self.hdr_id += [get(e, HDR_ID_BITS * i, HDR_ID_BITS) for i in range(16)]
        self.glob = GLOBAL.unpack(entries.get("global", 0))


def _image_sum(image, off, nbytes):
    return ones_sum(bytes(image[off + k] if off + k < P.IMAGE_BYTES else 0 for k in range(nbytes)))


def _address_sum(image, record):
    if record.ip_kind == 1:
        return _image_sum(image, record.ip_off + 12, 8)
    if record.ip_kind == 2:
        return _image_sum(image, record.ip_off + 8, 32)
    return 0


def _put_word(image, at, value):
    for k, byte in ((0, value >> 8), (1, value & 0xFF)):
        if at + k < P.IMAGE_BYTES:
            image[at + k] = byte


def apply_checksums(image, levels, sent=None):
    """The image with both checksum steps applied; sent flags the image bytes that are emitted."""
    image = bytearray(image)

    # both ipv4 checksums from the incoming image; the inner one is written last
    results = []
    for record in levels:
        if record.ip_kind == 1:
            off = record.ip_off
            ihl = image[off] & 0xF
            header = bytes(image[off + k] if off + k < P.IMAGE_BYTES and (sent is None or sent[off + k])
                           else 0 for k in range(4 * ihl))
            results.append((off + 10, ipv4_header_checksum(header)))
    for at, value in results:
        _put_word(image, at, value)

    # inner first, so that the outer sum covers the new inner checksum
    for record in (levels[P.CSUM_INNER], levels[P.CSUM_OUTER]):
        if record.l4_kind not in (1, 2):
            continue
        at = record.l4_off + (16 if record.l4_kind == 1 else 6)
        hc = ((image[at] if at < P.IMAGE_BYTES else 0) << 8) | (image[at + 1] if at + 1 < P.IMAGE_BYTES else 0)
        new_sum = ones_add(_address_sum(image, record), region_sum(image, record.l4_off, at, sent))
        value = l4_update("tcp" if record.l4_kind == 1 else "udp", hc, record.l4_sum, new_sum)
        _put_word(image, at, value)
    return bytes(image)


def deparse(cfg, kind, phv, meta, frame):
    """Return the Egress of a frame slot."""
    lane = meta.port
    if kind == P.SLOT_DROP:
        return Egress(lane, drop=TX_DROP_PARSE, perr=meta.perr, kind=kind)
    if kind == P.SLOT_PUNT:
        user = TxUser(egress_port=cfg.glob["cpu_port"], queue=cfg.glob["cpu_queue"],
                      ingress_port=meta.port, ts_ingress=meta.ts_ingress, perr=meta.perr)
        return Egress(lane, bytes(frame[:meta.frame_len]), user, perr=meta.perr, kind=kind)

    flags = phv.get(P.B(P.B_EGRESS_FLAGS))
    drop, mirror = flags & 1, (flags >> 1) & 1
    if drop and not mirror:
        return Egress(lane, drop=TX_DROP_ACTION, perr=meta.perr, kind=kind)
    image = apply_checksums(phv.image(), meta.csum, sent_bytes(cfg.hdr_id, meta.hdr_valid))
    header = bytes(image[k] for k in range(P.IMAGE_BYTES) if meta.hdr_valid >> cfg.hdr_id[k] & 1)
    if not header:
        return Egress(lane, drop=TX_DROP_ACTION, perr=meta.perr, kind=kind)
    payload = bytes(frame[meta.payload_off:meta.frame_len])
    user = TxUser(egress_port=phv.get(P.B(P.B_EGRESS_PORT)), queue=phv.get(P.B(P.B_EGRESS_QUEUE)) & 0xF,
                  drop=drop, mirror=mirror, mirror_session=phv.get(P.B(P.B_MIRROR_SESSION)),
                  ingress_port=meta.port, ts_ingress=meta.ts_ingress, perr=meta.perr)
    return Egress(lane, header + payload, user, perr=meta.perr, kind=kind)
