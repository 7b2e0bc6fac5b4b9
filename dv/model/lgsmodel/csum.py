def ones_add(a, b):
    s = a + b
    return (s & 0xFFFF) + (s >> 16)


def ones_sum(data, start=0):
    data = bytes(data)
    if len(data) % 2:
        data += b"\x00"
    s = start
    for i in range(0, len(data), 2):
        s = ones_add(s, (data[i] << 8) | data[i + 1])
    return s


def region_sum(image, start, skip=None, sent=None):
    """Sum of image bytes from start to the end, with the two bytes at skip counted as zero.

    With sent given (a flag per image byte), a byte whose flag is clear counts as zero too.
    """
    data = bytearray(image[start:])
    if sent is not None:
        for k in range(start, len(image)):
            if not sent[k]:
                data[k - start] = 0
    if skip is not None:
        for k in (skip, skip + 1):
            if start <= k < len(image):
                data[k - start] = 0
    return ones_sum(data)


def sent_bytes(hdr_id, hdr_valid):
    """Per image byte, whether its header is valid, so that the deparser emits it."""
    return [bool(hdr_valid >> header & 1) for header in hdr_id]


def ipv4_header_checksum(header):
    header = bytearray(header)
    header[10:12] = b"\x00\x00"
    return ~ones_sum(header) & 0xFFFF


def rfc1624_update(old_csum, old_sum, new_sum):
    s = ones_add(~old_csum & 0xFFFF, ~old_sum & 0xFFFF)
    s = ones_add(s, new_sum & 0xFFFF)
    return ~s & 0xFFFF


def l4_update(kind, old_csum, old_sum, new_sum):
    if kind == "udp" and old_csum == 0:
        return 0
    new = rfc1624_update(old_csum, old_sum, new_sum)
    if kind == "udp" and new == 0:
        return 0xFFFF
    return new
