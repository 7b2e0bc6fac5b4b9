import pytest
from common import run_top

TESTS = ["exact_entry_errors", "action_word_errors", "stateful_word_errors", "counter_errors",
         "meter_errors", "scrub_every_ram", "scrub_during_inserts", "scrub_action_copies",
         "exact_dbe_on_move_path", "ecc_sources_in_one_cycle", "scrub_interval_one_with_control",
         "action_copies_during_commit", "scrub_write_backs_during_searches",
         "action_read_in_scrub_write_back"]


@pytest.mark.parametrize("testcase", TESTS)
def test_errors_two_stages(testcase):
    run_top("tb_errors", "top_s2", testcase=testcase)


@pytest.mark.long
def test_scrub_every_ram_eight_stages():
    run_top("tb_errors", "top_s8", testcase="scrub_every_ram")
