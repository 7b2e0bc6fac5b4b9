import pytest
from common import run_top

TESTS = ["frame_pairs", "burst_with_drop"]


@pytest.mark.parametrize("testcase", TESTS)
def test_lanes_two_stages(testcase):
    run_top("tb_lanes", "top_s2", testcase=testcase)
