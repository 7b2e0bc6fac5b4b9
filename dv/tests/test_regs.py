import pytest
from common import run_top

TESTS = ["reset_sweep_and_first_access", "register_reset_values", "register_access_types",
         "address_low_bits_ignored", "scrub_rate"]


@pytest.mark.parametrize("testcase", TESTS)
def test_regs(testcase):
    run_top("tb_regs", "top_s2", testcase=testcase)
