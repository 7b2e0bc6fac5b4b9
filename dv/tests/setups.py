from lgsmodel import encoder as enc
from lgsmodel import phv as P
from lgsmodel import stage as S
from lgsmodel.calls import Recorder

from tests.cases import basic_graph as graph

ZERO_BYTE = 448
COUNTER_INDEX = 3
REGISTER_INDEX = 7


async def load(lgs, program, *args, **kwargs):
    """Run a program written against the firmware calls on the block, call by call."""
    recorder = Recorder()
    result = program(recorder, *args, **kwargs)
    for name, descriptors in recorder.log:
        rsp = await lgs.call(descriptors)
        assert rsp.status == enc.ST_OK, f"{name} answered {rsp.name}"
    return result


def parse_graph(fw, policy=P.POLICY_DROP):
    return graph.program(fw, policy=policy)


def five_tuple_select():
    """Exact key: IPv4 source, destination, ports and protocol. TCAM key: destination and port."""
    key = [graph.byte("ipv4", 12 + i) for i in range(8)]
    key += [graph.byte("tcp", i) for i in range(4)]
    key += [graph.byte("ipv4", 9)] + [ZERO_BYTE] * 3
    key += [graph.byte("ipv4", 16 + i) for i in range(4)] + [graph.byte("tcp", 2), graph.byte("tcp", 3)]
    key += [ZERO_BYTE] * 2
    return key


def exact_key(frame_fields):
    """Exact key bytes of an Ethernet/IPv4/TCP frame, as five_tuple_select builds them."""
    src, dst, sport, dport, proto = frame_fields
    return src + dst + sport.to_bytes(2, "big") + dport.to_bytes(2, "big") + bytes([proto, 0, 0, 0])


# action words
ACT_NOP = 0
ACT_EGRESS = 1
ACT_QUEUE_TTL = 2
ACT_SESSION = 3
ACT_QUEUE9 = 4
ACT_COUNT = 5
ACT_DROP = 6

TTL_WORD = graph.word("ipv4", 8)


def lookup_program(fw, stages):
    """Exact match in stage 0 and TCAM in stage 1, with actions that reach the egress."""
    words = {
        ACT_EGRESS: S.action_word([S.op(S.ALU_SET, P.B(P.B_EGRESS_PORT), src_kind=S.SRC_ACTION_DATA)]),
        ACT_QUEUE_TTL: S.action_word([
            S.op(S.ALU_SET, P.B(P.B_EGRESS_QUEUE), width=4, src_kind=S.SRC_ACTION_DATA),
            S.op(S.ALU_SUB, P.W(TTL_WORD), lsb=24, width=8, src_kind=S.SRC_IMMEDIATE, src=1),
        ]),
        ACT_SESSION: S.action_word([S.op(S.ALU_SET, P.B(P.B_MIRROR_SESSION), src_kind=S.SRC_ACTION_DATA)]),
        ACT_QUEUE9: S.action_word([S.op(S.ALU_SET, P.B(P.B_EGRESS_QUEUE), width=4, src=9)]),
        ACT_DROP: S.action_word([S.op(S.ALU_OR, P.B(P.B_EGRESS_FLAGS), src=P.FLAG_DROP)]),
    }
    for stage in range(min(stages, 2)):
        fw.xbar_select(stage, five_tuple_select())
        fw.stage_policy(stage, default_action=ACT_NOP)
        for index, word in words.items():
            fw.action_word(stage, index, word)


def busy_program(fw, stages):
    """Every stage counts every packet and adds its stage number to H20."""
    for stage in range(stages):
        fw.stage_policy(stage, default_action=ACT_COUNT, default_data=COUNTER_INDEX)
        fw.action_word(stage, ACT_COUNT, S.action_word(
            [S.op(S.ALU_ADD, P.H(20), src=stage + 1)],
            cntmtr=S.cntmtr_ctl(cnt_index=S.index_sel(S.IDX_ACTION_DATA))))


def register_program(fw, stage=0, index=REGISTER_INDEX):
    """Every packet adds one to register `index` of array 0 and its frame length to array 1."""
    add_one = S.salu_update(lo_op=2, lo_src=2, hi_op=0, out=2)
    add_len = S.salu_update(lo_op=2, lo_src=0, hi_op=2, hi_src=3, out=3)
    fw.salu_program(stage, 0, 0, S.salu_program((add_one,) * 4, k0=1))
    fw.salu_program(stage, 1, 0, S.salu_program((add_len,) * 4, k1=1))
    fw.stage_policy(stage, default_action=ACT_COUNT, default_data=index)
    fw.action_word(stage, ACT_COUNT, S.action_word(
        salu0=S.salu_ctl(0, S.index_sel(S.IDX_ACTION_DATA), out_dst=P.H(21)),
        salu1=S.salu_ctl(0, S.index_sel(S.IDX_ACTION_DATA), opnd0=P.H(P.H_FRAME_LEN)),
        cntmtr=S.cntmtr_ctl(cnt_index=S.index_sel(S.IDX_ACTION_DATA))))


def flow_of(frame):
    """(source, destination, sport, dport, proto) of an Ethernet/IPv4/TCP or UDP frame."""
    from scapy.layers.inet import IP
    from scapy.layers.l2 import Ether
    ip = Ether(frame)[IP]
    l4 = ip.payload
    return (bytes(map(int, ip.src.split("."))), bytes(map(int, ip.dst.split("."))),
            int(l4.sport), int(l4.dport), int(ip.proto))


def tcp_key_select():
    """Exact key: IPv4 source and destination, TCP ports and sequence number, 16 free bytes."""
    key = [graph.byte("ipv4", 12 + i) for i in range(8)] + [graph.byte("tcp", i) for i in range(8)]
    return key + [ZERO_BYTE] * 48


def tcp_frame_for_key(key, length=64):
    """An Ethernet/IPv4/TCP frame whose tcp_key_select key is `key`."""
    from scapy.layers.inet import IP, TCP
    from scapy.layers.l2 import Ether

    key = bytes(key)
    ip = IP(src=".".join(map(str, key[0:4])), dst=".".join(map(str, key[4:8])))
    tcp = TCP(sport=int.from_bytes(key[8:10], "big"), dport=int.from_bytes(key[10:12], "big"),
              seq=int.from_bytes(key[12:16], "big"), flags="A")
    frame = bytes(Ether(**graph.MAC) / ip / tcp)
    return frame + bytes(max(0, length - len(frame)))


def cuckoo_program(fw, stages):
    """Exact lookups on tcp_key_select in stage 0; a hit sets the egress port from its data."""
    fw.xbar_select(0, tcp_key_select())
    fw.stage_policy(0, default_action=ACT_NOP)
    fw.action_word(0, ACT_EGRESS, S.action_word(
        [S.op(S.ALU_SET, P.B(P.B_EGRESS_PORT), src_kind=S.SRC_ACTION_DATA)]))
