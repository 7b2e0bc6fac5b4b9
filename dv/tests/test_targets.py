import pytest
from common import run_top

LONG = pytest.mark.long


@pytest.mark.parametrize("build", ["top_s2", pytest.param("top_s1", marks=LONG), pytest.param("top_s8", marks=LONG),
                                   pytest.param("top_s12", marks=LONG)])
def test_latency(build):
    run_top("tb_targets", build, testcase="latency")


@LONG
@pytest.mark.parametrize("build", ["top_s8", "top_s12"])
def test_line_rate_64(build):
    run_top("tb_targets", build, testcase="line_rate_64")


@LONG
@pytest.mark.parametrize("build", ["top_s8", "top_s12"])
def test_line_rate_eight_steps(build):
    run_top("tb_targets", build, testcase="line_rate_eight_steps")


@LONG
@pytest.mark.parametrize("testcase", ["line_rate_malformed", "line_rate_budget", "line_rate_sparse_budget",
                                      "ethernet_rate_sparse_budget"])
def test_line_rate_bad_frames(testcase):
    run_top("tb_targets", "top_s8", testcase=testcase)


@LONG
@pytest.mark.parametrize("testcase", ["latency_eight_step_three_ports", "latency_budget_neighbour",
                                      "latency_budget_neighbour_paced", "latency_commit", "latency_bank_wait",
                                      "latency_rewind_wait"])
def test_latency_cases(testcase):
    run_top("tb_targets", "top_s8", testcase=testcase)


@LONG
def test_long_frames_alone():
    run_top("tb_targets", "top_s8", testcase="long_frames_alone")


@LONG
def test_cuckoo_inserts():
    run_top("tb_targets", "top_s8", testcase="cuckoo_inserts")


@LONG
def test_sim_speed():
    run_top("tb_targets", "top_s8", testcase="sim_speed")


@LONG
@pytest.mark.parametrize("testcase", ["line_rate_eight_step_latency", "line_rate_eight_step_latency_bad_frames",
                                      "jumbo_mix_eight_step_latency", "commits_at_line_rate"])
def test_eight_step_latency(testcase):
    run_top("tb_targets", "top_s8", testcase=testcase)


@pytest.mark.parametrize("build", ["top_s2", pytest.param("top_s8", marks=LONG)])
def test_latency_line_rate_control_reads(build):
    run_top("tb_targets", build, testcase="latency_line_rate_control_reads")
