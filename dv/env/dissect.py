import struct

from scapy.layers.inet import IP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Ether
from scapy.packet import NoPayload, Padding, Raw, raw
from scapy.utils import checksum

TCP_PROTO = 6
UDP_PROTO = 17


def _l4_check(name, proto, pseudo, segment, errors):
    if proto == UDP_PROTO:
        if len(segment) < 8:
            errors.append(f"{name}: UDP header truncated")
            return
        if struct.unpack("!H", segment[6:8])[0] == 0:
            return
    elif proto == TCP_PROTO:
        if len(segment) < 20:
            errors.append(f"{name}: TCP header truncated")
            return
    else:
        return
    if checksum(pseudo + segment) != 0:
        kind = "UDP" if proto == UDP_PROTO else "TCP"
        errors.append(f"{name}: {kind} checksum wrong")


def check_frame(data):
    """Dissect an egress frame with scapy and check its IPv4, TCP and UDP checksums.

    Every IPv4 header checksum and every TCP or UDP checksum is checked, outer ones of a
    tunnel included, because the deparser updates both levels. Returns (packet, errors).
    """
    errors = []
    l4_checks = []
    try:
        packet = Ether(data)
    except Exception as exc:
        return None, [f"scapy cannot dissect the frame: {exc}"]
    depth = 0
    layer = packet
    while not isinstance(layer, (NoPayload, Raw, Padding)):
        if isinstance(layer, IP):
            depth += 1
            name = f"IPv4 #{depth}"
            image = raw(layer)
            header_len = layer.ihl * 4
            if header_len < 20 or len(image) < header_len:
                errors.append(f"{name}: header truncated")
                break
            if checksum(image[:header_len]) != 0:
                errors.append(f"{name}: header checksum 0x{layer.chksum:04x} wrong")
            if layer.frag == 0 and not layer.flags.MF:
                segment = image[header_len:layer.len]
                pseudo = (image[12:20] + struct.pack("!BBH", 0, layer.proto, len(segment)))
                l4_checks.append((name, layer.proto, pseudo, segment))
        elif isinstance(layer, IPv6):
            depth += 1
            name = f"IPv6 #{depth}"
            image = raw(layer)
            segment = image[40:40 + layer.plen]
            pseudo = image[8:40] + struct.pack("!I3xB", len(segment), layer.nh)
            l4_checks.append((name, layer.nh, pseudo, segment))
        layer = layer.payload
    for check in l4_checks:
        _l4_check(*check, errors)
    return packet, errors
