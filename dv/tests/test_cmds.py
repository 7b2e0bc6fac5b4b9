import pytest
from common import run_top

TESTS = ["error_status_changes_nothing", "argument_poisoning", "command_fifo_overflow", "commit_epochs",
         "commit_during_commit", "firmware_traffic_at_full_rate"]


@pytest.mark.parametrize("testcase", TESTS)
def test_cmds(testcase):
    run_top("tb_cmds", "top_s2", testcase=testcase)
