import pytest
from common import run_top

TESTS = ["header_stacks", "exact_and_tcam", "register_back_to_back", "counter_clear_between_packets",
         "commit_in_flight", "malformed_mixed", "tm_backpressure", "reset_under_traffic",
         "syn_counter_program", "ecmp_program", "random_program"]
TWO_STAGE_TESTS = ["vxlan_acl_program", "meter_classes_program"]


@pytest.mark.parametrize("testcase", TESTS)
def test_e2e_one_stage(testcase):
    run_top("tb_e2e", "top_s1", testcase=testcase)


@pytest.mark.long
@pytest.mark.parametrize("testcase", TESTS + TWO_STAGE_TESTS)
def test_e2e_eight_stages(testcase):
    run_top("tb_e2e", "top_s8", testcase=testcase)
