import pytest
from common import run_top

TESTS = ["mixed_line_rate", "sequence_wrap_held_store", "commit_with_store_backlog", "control_between_releases"]


@pytest.mark.parametrize("testcase", TESTS)
def test_order_two_stages(testcase):
    run_top("tb_order", "top_s2", testcase=testcase)
