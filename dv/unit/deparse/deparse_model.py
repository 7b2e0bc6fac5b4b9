"""Deparser reference model, written from the deparser entry formats and rules."""

IMAGE_BYTES = 256
IP_NONE, IP_V4, IP_V6 = 0, 1, 2
L4_NONE, L4_TCP, L4_UDP = 0, 1, 2


def ones_sum(values):
    total = sum(values)
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def image_at(image, pos):
    return image[pos] if pos < IMAGE_BYTES else 0


def field_sum(image, start, length, skip=()):
    words = []
    for i in range(0, length, 2):
        hi = 0 if start + i in skip else image_at(image, start + i)
        lo = 0 if start + i + 1 in skip or i + 1 >= length else image_at(image, start + i + 1)
        words.append((hi << 8) | lo)
    return ones_sum(words)


def apply_checksums(image, csum):
    """Returns the image with the IPv4 and L4 checksums written, as the deparser does."""
    out = bytearray(image)
    ip_kind, ip_off = csum["ip_kind"], csum["ip_off"]
    l4_kind, l4_off = csum["l4_kind"], csum["l4_off"]
    writes = []
    if ip_kind == IP_V4:
        ihl = image[ip_off] & 0xF
        total = field_sum(image, ip_off, 4 * ihl, skip=(ip_off + 10, ip_off + 11))
        writes.append((ip_off + 10, (~total) & 0xFFFF))
    if l4_kind != L4_NONE:
        hc_pos = l4_off + (16 if l4_kind == L4_TCP else 6)
        hc = (image_at(image, hc_pos) << 8) | image_at(image, hc_pos + 1)
        covered = [field_sum(image, l4_off, 4)]
        if ip_kind == IP_V4:
            covered.append(field_sum(image, ip_off + 12, 8))
        elif ip_kind == IP_V6:
            covered.append(field_sum(image, ip_off + 8, 32))
        m_new = ones_sum(covered)
        if not (l4_kind == L4_UDP and hc == 0):
            new = (~ones_sum([(~hc) & 0xFFFF, (~csum["l4_sum"]) & 0xFFFF, m_new])) & 0xFFFF
            if l4_kind == L4_UDP and new == 0:
                new = 0xFFFF
            writes.append((hc_pos, new))
    for pos, value in writes:
        for i, byte in enumerate((value >> 8, value & 0xFF)):
            if pos + i < IMAGE_BYTES:
                out[pos + i] = byte
    return bytes(out)


def covered_sum(frame, ip_kind, ip_off, l4_off):
    """The sum the parser records, over the covered fields of the incoming frame."""
    covered = [field_sum(frame, l4_off, 4)]
    if ip_kind == IP_V4:
        covered.append(field_sum(frame, ip_off + 12, 8))
    elif ip_kind == IP_V6:
        covered.append(field_sum(frame, ip_off + 8, 32))
    return ones_sum(covered)


def rebuild(image, hdr_ids, hdr_valid, csum, frame, payload_off):
    fixed = apply_checksums(image, csum)
    header = bytes(fixed[k] for k in range(IMAGE_BYTES) if (hdr_valid >> hdr_ids[k]) & 1)
    return header + frame[payload_off:]
