import pytest
from common import run_top

TESTS = ["header_stacks", "exact_and_tcam", "register_back_to_back", "counter_clear_between_packets",
         "commit_in_flight", "malformed_mixed", "tm_backpressure", "reset_under_traffic",
         "syn_counter_program", "ecmp_program", "random_program", "vxlan_acl_program",
         "meter_classes_program", "vxlan_checksums_both_levels", "cuckoo_move_lookups",
         "parse_budget_edges", "keep_zero_tlast", "vxlan_checksum_rewrites",
         "commit_with_packets_in_stages", "checksums_over_unsent_bytes", "checksums_over_absent_headers",
         "checksums_at_odd_offsets"]
# The stash drain case measures the insert time of the requirements at up to a full table. The
# stash behaviour is tested per landing by the exact unit cases stash_keys and stash_drains and
# the lookups at a move by cuckoo_move_lookups.
EXACT_DEPTH_256_TESTS = ["exact_stash_drain"]


@pytest.mark.parametrize("testcase", TESTS)
def test_e2e_two_stages(testcase):
    run_top("tb_e2e", "top_s2", testcase=testcase)


@pytest.mark.long
@pytest.mark.parametrize("testcase", EXACT_DEPTH_256_TESTS)
def test_e2e_stash_drain(testcase):
    run_top("tb_e2e", "top_s2", testcase=testcase)


@pytest.mark.long
@pytest.mark.parametrize("testcase", TESTS)
def test_e2e_eight_stages(testcase):
    run_top("tb_e2e", "top_s8", testcase=testcase)
