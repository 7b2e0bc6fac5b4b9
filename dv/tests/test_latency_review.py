import pytest
from common import run_top

TESTS = ["window_words_bank_busy", "shared_engine_fetch", "next_descriptor_after_pop", "offer_behind_store_wait"]


# about a minute each on the two-stage build, so they run with the target measurements
@pytest.mark.long
@pytest.mark.parametrize("testcase", TESTS)
def test_latency_review(testcase):
    run_top("tb_latency_review", "top_s2", testcase=testcase)
