import sys

import pytest
from common import ROOT, run_top

TESTS = ["policy_drop", "policy_continue", "policy_cpu", "policy_per_state"]


@pytest.mark.parametrize("testcase", TESTS)
def test_perr_two_stages(testcase):
    run_top("tb_perr", "top_s2", testcase=testcase)


@pytest.mark.long
def test_malformed_line_rate():
    run_top("tb_perr", "top_s8", testcase="malformed_line_rate")


@pytest.mark.parametrize("policy", [0, 1, 2])
def test_perr_frames_in_model(policy):
    """The model parses every bad frame to the code, state and egress that the frame was built for."""
    for path in (ROOT / "dv" / "model", ROOT / "dv"):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    from env.traffic import BadHeaderMaker
    from lgsmodel import phv as P
    from lgsmodel.model import Model
    from lgsmodel.parser import parse
    from tests.cases import perr_graph as PG

    model = Model(num_stages=2, exact_depth=256)
    PG.program(model.fw, {state: policy for state in PG.STATES}, 2, cpu_port=0x2A, cpu_queue=5)
    model.fw.commit()
    maker = BadHeaderMaker(40 + policy)
    for kind in PG.KINDS:
        for flow in range(PG.FLOWS):
            bad = PG.bad_frame(kind, maker, flow)
            pkt = model.process(model.ingress_frame(flow % 4, bad.frame)[0])
            assert pkt.meta.perr == bad.perr, f"{kind}: code {pkt.meta.perr}, built for {bad.perr}"
            result = parse(model.config.parser(pkt.epoch), bad.frame, flow % 4)
            assert result.trace[-1][0] == bad.state, f"{kind}: failed in state {result.trace[-1][0]}"
            if policy == P.POLICY_DROP:
                assert not pkt.egress.sent, kind
            elif policy == P.POLICY_CPU:
                assert pkt.egress.data == bad.frame, kind
                assert (pkt.egress.tuser.egress_port, pkt.egress.tuser.queue) == (0x2A, 5), kind
            else:
                assert pkt.egress.data == PG.continued(bad), kind
                assert pkt.meta.payload_off == bad.payload_off, kind
            assert pkt.egress.perr == bad.perr, kind
