from parse_model import (CLS_B, CLS_H, CLS_W, CSUM_IPV4, CSUM_IPV6, CSUM_TCP, CSUM_UDP, Config, Entry,
                         FieldExtract, POLICY_DROP, cnt)

ETH, VLAN, MPLS, MPLS_NEXT, IPV4, IPV4_PROTO, IPV6, TCP, UDP = 1, 2, 3, 4, 5, 6, 7, 8, 9
VXLAN, INNER_ETH, INNER_IPV4, INNER_TCP, INNER_UDP, IPIP = 10, 11, 12, 13, 14, 15
LOOP = 40
WINDOW = 50
CHAIN = 60

ETYPE_LOOP = 0x88B5
VXLAN_PORT = 4789

# header ids
HDR_ETH, HDR_VLAN, HDR_MPLS, HDR_IPV4, HDR_IPV6 = 0, 1, 3, 7, 8
HDR_TCP, HDR_UDP, HDR_VXLAN, HDR_INNER_ETH, HDR_INNER_IPV4 = 9, 10, 11, 12, 13
HDR_INNER_TCP, HDR_INNER_UDP, HDR_LOOP = 14, 15, 20

# image layout
IMG_ETH, IMG_VLAN, IMG_MPLS, IMG_IP, IMG_L4 = 0, 16, 24, 40, 100
IMG_VXLAN, IMG_INNER_ETH, IMG_INNER_IP, IMG_INNER_L4 = 108, 116, 132, 192

# field containers
H_ETYPE, H_VLAN_TCI, H_MPLS_LABEL, H_L4_DPORT, H_VNI = 8, 10, 16, 12, 13
B_IP_PROTO, B_TTL, B_TCP_FLAGS = 8, 9, 10

ETH_NEXT = [(0x8100, VLAN, 2, 0), (0x88A8, VLAN, 2, 0), (0x8847, MPLS, 0, 2),
            (0x0800, IPV4, 0, 8), (0x86DD, IPV6, 6, 0)]


def standard_entries():
    """Ethernet, VLAN, QinQ, MPLS, IPv4, IPv6, TCP, UDP and VXLAN."""
    es = []
    eth = dict(run_len=14, run_dst=IMG_ETH, marks=[HDR_ETH],
               fx=[FieldExtract(12, 2, cnt(CLS_H, H_ETYPE))], shift=14)
    for etype, nxt, o0, o1 in ETH_NEXT:
        es.append(Entry(ETH, la=etype << 16, la_mask=0xFFFF0000, next_state=nxt,
                        next_off0=o0, next_off1=o1, **eth))
    es.append(Entry(ETH, la=ETYPE_LOOP << 16, la_mask=0xFFFF0000, next_state=LOOP, **eth))
    es.append(Entry(ETH, accept=True, **eth))

    vlan = dict(run_len=4, run_dst=IMG_VLAN, stack=True, stack_id=0, stack_stride=4,
                stack_max=2, marks=[HDR_VLAN], fx=[FieldExtract(0, 2, cnt(CLS_H, H_VLAN_TCI))],
                shift=4)
    for etype, nxt, o0, o1 in ETH_NEXT:
        es.append(Entry(VLAN, la=etype << 16, la_mask=0xFFFF0000, next_state=nxt,
                        next_off0=o0, next_off1=o1, **vlan))
    es.append(Entry(VLAN, accept=True, **vlan))

    mpls = dict(run_len=4, run_dst=IMG_MPLS, stack=True, stack_id=1, stack_stride=4,
                stack_max=4, marks=[HDR_MPLS], fx=[FieldExtract(0, 4, cnt(CLS_H, H_MPLS_LABEL))],
                shift=4)
    es.append(Entry(MPLS, la=0, la_mask=0x100, next_state=MPLS, next_off0=0, next_off1=2,
                    **mpls))
    es.append(Entry(MPLS, la=0x100, la_mask=0x100, next_state=MPLS_NEXT, **mpls))
    es.append(Entry(MPLS_NEXT, la=0x4 << 28, la_mask=0xF << 28, next_state=IPV4,
                    next_off0=0, next_off1=8))
    es.append(Entry(MPLS_NEXT, la=0x6 << 28, la_mask=0xF << 28, next_state=IPV6,
                    next_off0=6, next_off1=0))
    es.append(Entry(MPLS_NEXT, accept=True))

    ipv4 = dict(run_dst=IMG_IP, marks=[HDR_IPV4], csum=CSUM_IPV4, lc=True, lc_off=2,
                lc_add=0, fx=[FieldExtract(8, 1, cnt(CLS_B, B_TTL)),
                              FieldExtract(9, 1, cnt(CLS_B, B_IP_PROTO))],
                next_state=IPV4_PROTO, next_off0=8, next_off1=0)
    for ihl in range(5, 16):
        es.append(Entry(IPV4, la=(0x40 | ihl) << 24, la_mask=0xFF000000, run_len=4 * ihl,
                        **ipv4))
    es.append(Entry(IPV4, la=0x4 << 28, la_mask=0xF << 28, run_len=20, **ipv4))

    ihl_shift = dict(shift_len=True, len_pos=8, len_width=4, len_scale=2, len_min=5)
    es.append(Entry(IPV4_PROTO, la=6 << 16, la_mask=0x00FF0000, next_state=TCP,
                    next_off0=12, **ihl_shift))
    es.append(Entry(IPV4_PROTO, la=17 << 16, la_mask=0x00FF0000, next_state=UDP,
                    next_off0=2, **ihl_shift))
    es.append(Entry(IPV4_PROTO, la=4 << 16, la_mask=0x00FF0000, next_state=IPIP,
                    next_off0=0, next_off1=8, **ihl_shift))
    es.append(Entry(IPV4_PROTO, accept=True, **ihl_shift))

    ipv6 = dict(run_len=40, run_dst=IMG_IP, marks=[HDR_IPV6], csum=CSUM_IPV6, lc=True,
                lc_off=4, lc_add=40, fx=[FieldExtract(7, 1, cnt(CLS_B, B_TTL)),
                                          FieldExtract(6, 1, cnt(CLS_B, B_IP_PROTO))],
                shift=40)
    es.append(Entry(IPV6, la=6 << 24, la_mask=0xFF000000, next_state=TCP, next_off0=12,
                    **ipv6))
    es.append(Entry(IPV6, la=17 << 24, la_mask=0xFF000000, next_state=UDP, next_off0=2,
                    **ipv6))
    es.append(Entry(IPV6, accept=True, **ipv6))

    es.append(Entry(TCP, accept=True, run_len=20, run_dst=IMG_L4, marks=[HDR_TCP],
                    csum=CSUM_TCP, fx=[FieldExtract(13, 1, cnt(CLS_B, B_TCP_FLAGS)),
                                       FieldExtract(2, 2, cnt(CLS_H, H_L4_DPORT))],
                    shift_len=True, len_pos=28, len_width=4, len_scale=2, len_min=5))

    udp = dict(run_len=8, run_dst=IMG_L4, marks=[HDR_UDP], csum=CSUM_UDP,
               fx=[FieldExtract(2, 2, cnt(CLS_H, H_L4_DPORT))], shift=8)
    es.append(Entry(UDP, la=VXLAN_PORT << 16, la_mask=0xFFFF0000, next_state=VXLAN, **udp))
    es.append(Entry(UDP, accept=True, **udp))

    es.append(Entry(VXLAN, run_len=8, run_dst=IMG_VXLAN, marks=[HDR_VXLAN],
                    fx=[FieldExtract(4, 4, cnt(CLS_H, H_VNI))], shift=8,
                    next_state=INNER_ETH, next_off0=12))

    ieth = dict(run_len=14, run_dst=IMG_INNER_ETH, marks=[HDR_INNER_ETH], shift=14)
    es.append(Entry(INNER_ETH, la=0x0800 << 16, la_mask=0xFFFF0000, next_state=INNER_IPV4,
                    next_off0=0, next_off1=8, **ieth))
    es.append(Entry(INNER_ETH, accept=True, **ieth))

    iip = dict(run_len=20, run_dst=IMG_INNER_IP, marks=[HDR_INNER_IPV4], csum=CSUM_IPV4,
               lc=True, lc_off=2, shift_len=True, len_pos=24, len_width=4, len_scale=2,
               len_min=5)
    es.append(Entry(INNER_IPV4, la=(0x45 << 24) | 6, la_mask=0xFF0000FF, next_state=INNER_TCP,
                    next_off0=12, **iip))
    es.append(Entry(INNER_IPV4, la=(0x45 << 24) | 17, la_mask=0xFF0000FF,
                    next_state=INNER_UDP, next_off0=2, **iip))
    es.append(Entry(INNER_IPV4, la=0x45 << 24, la_mask=0xFF000000, accept=True, **iip))
    es.append(Entry(IPIP, la=(0x45 << 24) | 6, la_mask=0xFF0000FF, next_state=INNER_TCP,
                    next_off0=12, **iip))
    es.append(Entry(IPIP, la=(0x45 << 24) | 17, la_mask=0xFF0000FF, next_state=INNER_UDP,
                    next_off0=2, **iip))
    es.append(Entry(INNER_TCP, accept=True, run_len=20, run_dst=IMG_INNER_L4,
                    marks=[HDR_INNER_TCP], csum=CSUM_TCP, shift_len=True, len_pos=28,
                    len_width=4, len_scale=2, len_min=5))
    es.append(Entry(INNER_UDP, accept=True, run_len=8, run_dst=IMG_INNER_L4,
                    marks=[HDR_INNER_UDP], csum=CSUM_UDP, shift=8))

    # one byte per step until 0xff
    es.append(Entry(LOOP, la=0xFF << 24, la_mask=0xFF000000, accept=True, shift=1,
                    marks=[HDR_LOOP]))
    es.append(Entry(LOOP, la=0, la_mask=0xFF000000, next_state=LOOP, shift=1,
                    run_len=1, run_dst=200))
    return es


def chain_entries(steps):
    """A graph of exactly `steps` steps of 4 bytes each."""
    es = []
    for k in range(steps):
        es.append(Entry(CHAIN + k, run_len=4, run_dst=4 * k, marks=[k], shift=4,
                        next_state=CHAIN + k + 1, accept=(k == steps - 1),
                        fx=[FieldExtract(0, 2, cnt(CLS_H, 20 + k))]))
    return es


def window_entries():
    """Long strides through the 256-byte window, with a stack of three 64-byte slots."""
    return [
        Entry(WINDOW, la=0xABCD << 16, la_mask=0xFFFF0000, accept=True, run_len=64,
              run_dst=192, shift=4, marks=[40], csum=CSUM_UDP,
              fx=[FieldExtract(2, 2, cnt(CLS_H, 40)), FieldExtract(0, 4, cnt(CLS_W, 60))]),
        Entry(WINDOW, la=0x0000, la_mask=0x0000FFFF, next_state=WINDOW, next_off0=0,
              next_off1=62, run_len=64, run_dst=0, stack=True, stack_id=2, stack_stride=64,
              stack_max=3, marks=[30], shift_len=True, len_pos=8, len_width=8, len_scale=0,
              shift=60, len_min=0, fx=[FieldExtract(60, 4, cnt(CLS_H, 30)),
                                       FieldExtract(63, 1, cnt(CLS_B, 30))]),
        Entry(WINDOW, next_state=WINDOW, next_off0=0, next_off1=62, shift=100,
              run_len=0, lc=True, lc_off=10, lc_add=0),
    ]


def random_entries(rng, states=6):
    """Entries with every field drawn at random, for equivalence with the model."""
    es = []
    for _ in range(100):
        mask = rng.getrandbits(32) & rng.getrandbits(32) & rng.getrandbits(32)
        fx = []
        for _ in range(rng.randrange(5)):
            size = rng.choice([1, 2, 4])
            fx.append(FieldExtract(rng.randrange(48), size,
                                   (rng.randrange(4) << 6) | rng.randrange(64)))
        stack = rng.random() < 0.3
        shift_len = rng.random() < 0.3
        es.append(Entry(
            state=rng.randrange(states), state_mask=rng.choice([0xFF, 0xFF, 0xFE, 0x00]),
            la=rng.getrandbits(32) & mask, la_mask=mask, accept=rng.random() < 0.15,
            next_state=rng.randrange(states), next_off0=rng.choice([0, 2, 12, rng.randrange(256)]),
            next_off1=rng.choice([0, 6, 9, rng.randrange(64)]), shift=rng.randrange(40),
            shift_len=shift_len, len_pos=rng.randrange(32), len_width=rng.randrange(1, 17),
            len_scale=rng.randrange(4), len_min=rng.randrange(8),
            lc=rng.random() < 0.2, lc_off=rng.randrange(48), lc_add=rng.randrange(80),
            run_off=rng.randrange(40), run_len=rng.choice([0, 4, 14, 20, 64, 70, rng.randrange(128)]),
            run_dst=rng.randrange(256), stack=stack, stack_id=rng.randrange(4),
            stack_stride=rng.randrange(80), stack_max=rng.randrange(6), csum=rng.randrange(8),
            marks=[rng.randrange(64) for _ in range(rng.randrange(3))], fx=fx))
    return es


def make_config(entries, init_state=ETH, init_off0=12, init_off1=0, policy=POLICY_DROP,
                policies=None, share=(16, 16, 16, 16)):
    table = list(entries) + [None] * (128 - len(entries))
    assert len(table) == 128
    pol = [policy] * 256
    for state, value in (policies or {}).items():
        pol[state] = value
    return Config(table, pol, init_state, init_off0, init_off1, tuple(share))


def standard_config(**kw):
    return make_config(standard_entries(), **kw)


def chain_config(steps, **kw):
    kw.setdefault("init_state", CHAIN)
    kw.setdefault("init_off0", 0)
    return make_config(chain_entries(steps), **kw)
