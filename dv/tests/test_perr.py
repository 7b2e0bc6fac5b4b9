import pytest
from common import run_top

TESTS = ["policy_drop", "policy_continue", "policy_cpu", "policy_per_state"]


@pytest.mark.parametrize("testcase", TESTS)
def test_perr_two_stages(testcase):
    run_top("tb_perr", "top_s2", testcase=testcase)


@pytest.mark.long
def test_malformed_line_rate():
    run_top("tb_perr", "top_s8", testcase="malformed_line_rate")
