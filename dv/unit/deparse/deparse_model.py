"""Deparser reference model, written from the deparser entry formats and rules."""

IMAGE_BYTES = 256
IP_NONE, IP_V4, IP_V6 = 0, 1, 2
L4_NONE, L4_TCP, L4_UDP = 0, 1, 2


def ones_sum(values):
    total = sum(values)
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def image_at(image, pos, sent=None):
    """Image byte pos, which counts as zero past the image and, given the sent bytes, when it
    is not sent."""
    if pos >= IMAGE_BYTES or (sent is not None and not sent[pos]):
        return 0
    return image[pos]


def sent_bytes(hdr_ids, hdr_valid):
    return [bool((hdr_valid >> hdr_ids[k]) & 1) for k in range(IMAGE_BYTES)]


def field_sum(image, start, length, skip=(), sent=None):
    words = []
    for i in range(0, length, 2):
        hi = 0 if start + i in skip else image_at(image, start + i, sent)
        lo = 0 if start + i + 1 in skip or i + 1 >= length else \
            image_at(image, start + i + 1, sent)
        words.append((hi << 8) | lo)
    return ones_sum(words)


def region_sum(image, start, skip=None, sent=None):
    """One's-complement sum of the words from image byte start to the end of the image, with
    bytes skip and skip+1 and, given the sent bytes, every byte that is not sent counted as
    zero."""
    words = []
    for pos in range(start, IMAGE_BYTES, 2):
        hi = 0 if skip is not None and pos in (skip, skip + 1) else image_at(image, pos, sent)
        lo = 0 if skip is not None and pos + 1 in (skip, skip + 1) else \
            image_at(image, pos + 1, sent)
        words.append((hi << 8) | lo)
    return ones_sum(words)


def csum_field(level):
    return level["l4_off"] + (16 if level["l4_kind"] == L4_TCP else 6)


def address_sum(image, level):
    if level["ip_kind"] == IP_V4:
        return field_sum(image, level["ip_off"] + 12, 8)
    if level["ip_kind"] == IP_V6:
        return field_sum(image, level["ip_off"] + 8, 32)
    return 0


def level_sum(image, level, sent=None):
    """The sum over the addresses and the sent bytes of the region of one level, as the parser
    records it. The addresses count whether or not they are sent."""
    if level["l4_kind"] == L4_NONE:
        return 0
    return ones_sum([address_sum(image, level),
                     region_sum(image, level["l4_off"], csum_field(level), sent)])


def write_word(image, pos, value):
    for i, byte in enumerate((value >> 8, value & 0xFF)):
        if pos + i < IMAGE_BYTES:
            image[pos + i] = byte


def apply_checksums(image, csum, sent=None):
    """Returns the image with the checksums of both levels written, as the deparser does.

    csum holds the outer level first. Both IPv4 header checksums come from the incoming
    image, the inner L4 checksum sees them, and the outer one sees all three. Given the sent
    bytes, the IPv4 header and region sums count only those."""
    out = bytearray(image)
    headers = []
    for level in csum:
        if level["ip_kind"] == IP_V4:
            ip_off = level["ip_off"]
            ihl = image[ip_off] & 0xF
            total = field_sum(image, ip_off, 4 * ihl, skip=(ip_off + 10, ip_off + 11),
                              sent=sent)
            headers.append((ip_off + 10, (~total) & 0xFFFF))
    for pos, value in headers:
        write_word(out, pos, value)
    for level in reversed(csum):
        if level["l4_kind"] == L4_NONE:
            continue
        hc_pos = csum_field(level)
        hc = (image_at(out, hc_pos) << 8) | image_at(out, hc_pos + 1)
        if level["l4_kind"] == L4_UDP and hc == 0:
            continue
        new = (~ones_sum([(~hc) & 0xFFFF, (~level["l4_sum"]) & 0xFFFF,
                          level_sum(out, level, sent)])) & 0xFFFF
        if level["l4_kind"] == L4_UDP and new == 0:
            new = 0xFFFF
        write_word(out, hc_pos, new)
    return bytes(out)


def no_level():
    return {"ip_kind": IP_NONE, "ip_off": 0, "l4_kind": L4_NONE, "l4_off": 0, "l4_sum": 0}


def rebuild(image, hdr_ids, hdr_valid, csum, frame, payload_off):
    fixed = apply_checksums(image, csum, sent_bytes(hdr_ids, hdr_valid))
    header = bytes(fixed[k] for k in range(IMAGE_BYTES) if (hdr_valid >> hdr_ids[k]) & 1)
    return header + frame[payload_off:]
