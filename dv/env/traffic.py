import random

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.layers.vxlan import VXLAN
from scapy.contrib.mpls import MPLS
from scapy.packet import Raw, raw

MIN_FRAME = 60

KINDS = ("ipv4_tcp", "ipv4_udp", "ipv4_options", "vlan_ipv4", "qinq_ipv4", "mpls_ipv4",
         "mpls2_ipv6", "ipv6_tcp", "ipv6_udp", "vxlan", "eth_other", "ipv4_other")


def pad(frame, length=MIN_FRAME):
    return frame + bytes(max(0, length - len(frame)))


class FrameMaker:
    """Well-formed frames of the header stacks under test, with scapy checksums."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.serial = 0

    def _mac(self):
        return "02:00:%02x:%02x:%02x:%02x" % tuple(self.rng.randrange(256) for _ in range(4))

    def _ip4(self):
        return "10.%d.%d.%d" % (self.rng.randrange(256), self.rng.randrange(256), self.rng.randrange(1, 255))

    def _ip6(self):
        return "2001:db8::%x:%x" % (self.rng.randrange(65536), self.rng.randrange(1, 65536))

    def _payload(self, low=0, high=64):
        return Raw(self.rng.randbytes(self.rng.randrange(low, high + 1)))

    def l4(self, proto, flow=None):
        sport, dport = flow if flow else (self.rng.randrange(1024, 65536), self.rng.randrange(1, 1024))
        if proto == "tcp":
            flags = self.rng.choice(["S", "A", "PA", "SA", "F"])
            return TCP(sport=sport, dport=dport, flags=flags, seq=self.rng.randrange(2**32))
        return UDP(sport=sport, dport=dport)

    def ipv4(self, proto="tcp", src=None, dst=None, flow=None, options=False):
        self.serial += 1
        layer = IP(src=src or self._ip4(), dst=dst or self._ip4(), ttl=self.rng.randrange(2, 255),
                   id=self.serial & 0xFFFF, tos=self.rng.randrange(256) & 0xFC)
        if options:
            layer.options = [b"\x01" * (4 * self.rng.randrange(1, 4))]
        if proto in ("tcp", "udp"):
            return layer / self.l4(proto, flow)
        layer.proto = 47
        return layer

    def make(self, kind, payload=None, **fields):
        eth = Ether(src=self._mac(), dst=self._mac())
        body = self._payload() if payload is None else Raw(payload)
        if kind == "ipv4_tcp":
            pkt = eth / self.ipv4("tcp", **fields) / body
        elif kind == "ipv4_udp":
            pkt = eth / self.ipv4("udp", **fields) / body
        elif kind == "ipv4_options":
            pkt = eth / self.ipv4(self.rng.choice(["tcp", "udp"]), options=True, **fields) / body
        elif kind == "ipv4_other":
            pkt = eth / self.ipv4("gre", **fields) / body
        elif kind == "vlan_ipv4":
            pkt = eth / Dot1Q(vlan=self.rng.randrange(1, 4095)) / self.ipv4("tcp", **fields) / body
        elif kind == "qinq_ipv4":
            pkt = (eth / Dot1AD(vlan=self.rng.randrange(1, 4095)) / Dot1Q(vlan=self.rng.randrange(1, 4095))
                   / self.ipv4("udp", **fields) / body)
        elif kind == "mpls_ipv4":
            pkt = eth / MPLS(label=self.rng.randrange(16, 2**20), s=1, ttl=64) / self.ipv4("tcp", **fields) / body
        elif kind == "mpls2_ipv6":
            pkt = (eth / MPLS(label=self.rng.randrange(16, 2**20), s=0) / MPLS(label=self.rng.randrange(16, 2**20), s=1)
                   / IPv6(src=self._ip6(), dst=self._ip6()) / self.l4("udp") / body)
        elif kind == "ipv6_tcp":
            pkt = eth / IPv6(src=self._ip6(), dst=self._ip6(), hlim=64) / self.l4("tcp") / body
        elif kind == "ipv6_udp":
            pkt = eth / IPv6(src=self._ip6(), dst=self._ip6()) / self.l4("udp") / body
        elif kind == "vxlan":
            inner = (Ether(src=self._mac(), dst=self._mac()) / self.ipv4(self.rng.choice(["tcp", "udp"]))
                     / self._payload(0, 32))
            pkt = (eth / IP(src=self._ip4(), dst=self._ip4()) / UDP(sport=self.rng.randrange(49152, 65536),
                                                                    dport=4789)
                   / VXLAN(vni=self.rng.randrange(2**24)) / inner)
        elif kind == "eth_other":
            pkt = Ether(src=self._mac(), dst=self._mac(), type=0x88B5) / body
        else:
            raise ValueError(kind)
        return pad(raw(pkt))

    def mix(self, count, kinds=KINDS):
        return [self.make(self.rng.choice(kinds)) for _ in range(count)]

    def sized(self, length, proto="tcp", **fields):
        """An Ethernet/IPv4/TCP or UDP frame of exactly `length` bytes (at least 60)."""
        header = 14 + 20 + (20 if proto == "tcp" else 8)
        eth = Ether(src=self._mac(), dst=self._mac())
        frame = raw(eth / self.ipv4(proto, **fields) / Raw(self.rng.randbytes(max(0, length - header))))
        return pad(frame)


class BadHeaderMaker(FrameMaker):
    """Frames whose header stacks break a parse rule, with the Ethernet addresses given.

    Checksums are those scapy computes for the bytes as built, so a frame that keeps its
    headers on egress can be checked with scapy.
    """

    def _eth(self, macs, **fields):
        src, dst = macs
        return Ether(src=src, dst=dst, **fields)

    def ihl_low(self, macs, vlan=False):
        """IPv4 with an IHL of 0 to 4."""
        pkt = self._eth(macs)
        if vlan:
            pkt = pkt / Dot1Q(vlan=self.rng.randrange(1, 4095))
        ip = IP(src=self._ip4(), dst=self._ip4(), ihl=self.rng.randrange(5), proto=6)
        return pad(raw(pkt / ip / self.l4("tcp") / self._payload(0, 32)))

    def length_mismatch(self, macs):
        """IPv4 whose total length runs past the end of the frame."""
        body = self.l4("udp") / self._payload(0, 64)
        frame = pad(raw(self._eth(macs) / IP(src=self._ip4(), dst=self._ip4()) / body))
        claimed = len(frame) - 14 + self.rng.randrange(1, 200)
        ip = IP(src=self._ip4(), dst=self._ip4(), len=claimed, proto=17)
        return pad(raw(self._eth(macs) / ip / body), len(frame))

    def vlan_deep(self, macs, tags=3):
        pkt = self._eth(macs)
        for _ in range(tags):
            pkt = pkt / Dot1Q(vlan=self.rng.randrange(1, 4095))
        return pad(raw(pkt / self.ipv4("tcp") / self._payload(0, 32)))

    def mpls_deep(self, macs, labels=5):
        pkt = self._eth(macs)
        for i in range(labels):
            pkt = pkt / MPLS(label=self.rng.randrange(16, 2**20), s=int(i == labels - 1), ttl=64)
        return pad(raw(pkt / self.ipv4("udp") / self._payload(0, 32)))

    def not_ipv4(self, macs):
        """The IPv4 ethertype in front of an IPv6 header."""
        ip = IPv6(src=self._ip6(), dst=self._ip6())
        return pad(raw(self._eth(macs, type=0x0800) / ip / self.l4("udp") / self._payload(0, 32)))

    def tcp_cut(self, macs, option_words=3):
        """IPv4 with options and a TCP header that the 60-byte frame cuts short."""
        options = [b"\x01" * (4 * option_words)]
        header = 20 + 4 * option_words
        segment = raw(self.l4("tcp"))[:MIN_FRAME - 14 - header]
        ip = IP(src=self._ip4(), dst=self._ip4(), ttl=self.rng.randrange(2, 255), proto=6,
                options=options, len=header + len(segment))
        return raw(self._eth(macs) / ip / Raw(segment))

    def vxlan_inner_ihl_low(self, macs):
        """A VXLAN frame whose inner IPv4 has an IHL below 5, under a checksummed outer UDP."""
        inner = (Ether(src=self._mac(), dst=self._mac())
                 / IP(src=self._ip4(), dst=self._ip4(), ihl=self.rng.randrange(5), proto=6)
                 / self.l4("tcp") / self._payload(0, 32))
        outer = IP(src=self._ip4(), dst=self._ip4(), ttl=self.rng.randrange(2, 255))
        udp = UDP(sport=self.rng.randrange(49152, 65536), dport=4789)
        return pad(raw(self._eth(macs) / outer / udp / VXLAN(vni=self.rng.randrange(2**24)) / inner))

    def flow_frame(self, macs, kind=None):
        """A good frame of one of KINDS with the given Ethernet addresses."""
        frame = bytearray(self.make(kind or self.rng.choice(KINDS)))
        src, dst = macs
        frame[0:6] = bytes.fromhex(dst.replace(":", ""))
        frame[6:12] = bytes.fromhex(src.replace(":", ""))
        return bytes(frame)
