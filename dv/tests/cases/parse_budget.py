"""A probe header that takes one parse step per two-byte word, to run frames up to the budget."""

from scapy.layers.l2 import Ether

from lgsmodel import phv as P

from . import basic_graph as G

DESCRIPTION = __doc__
STAGES = 1

ETHERTYPE = 0x88B6
PROBE = 40
WORD_MORE = 0xAAAA
WORD_LAST = 0xACCE
BUDGET = 32


def program(fw):
    """The probe entry goes ahead of the basic graph, whose Ethernet entries accept any other type."""
    fw.parser_entry(0, value_state=G.ETH, value_la=ETHERTYPE << 16, mask_la=0xFFFF_0000, next_state=PROBE,
                    next_off0=0, next_off1=2, run_len=14, run_dst=G.IMAGE["eth"][0], marks=[G.hid("eth")],
                    shift=14)
    used = 1 + G.program(fw, first_entry=1)
    fw.parser_entry(used, value_state=PROBE, value_la=WORD_MORE << 16, mask_la=0xFFFF_0000, next_state=PROBE,
                    next_off0=0, next_off1=2, shift=2)
    fw.parser_entry(used + 1, value_state=PROBE, value_la=WORD_LAST << 16, mask_la=0xFFFF_0000, accept=1,
                    shift=2)
    fw.parser_policy(PROBE, P.POLICY_CONTINUE)
    fw.commit()


def frame(steps, tail=b"", last=True):
    """A probe frame of `steps` parse steps (Ethernet included), ending on the last word if `last`."""
    words = [WORD_MORE] * (steps - 2) + ([WORD_LAST] if last else [WORD_MORE])
    body = b"".join(w.to_bytes(2, "big") for w in words)
    head = bytes(Ether(**G.MAC, type=ETHERTYPE))
    return head + body + tail


CASES = {
    # accepted on step 32, which is not an error
    "accept_on_32": (frame(BUDGET, tail=bytes(range(20))), P.PERR_NONE),
    # step 32 is a plain probe word, so the budget runs out on it, with the frame ending right there
    "budget_on_last_byte": (frame(BUDGET, last=False), P.PERR_BUDGET),
    # needs a 33rd step to accept
    "needs_33": (frame(BUDGET + 1, tail=bytes(range(12))), P.PERR_BUDGET),
    # one step short of the budget, as a reference
    "accept_on_31": (frame(BUDGET - 1, tail=bytes(range(24))), P.PERR_NONE),
}
