import pytest
from common import run_top


@pytest.mark.parametrize("build", ["top_s1", pytest.param("top_s8", marks=pytest.mark.long)])
def test_latency(build):
    run_top("tb_targets", build, testcase="latency")


@pytest.mark.long
@pytest.mark.parametrize("testcase", ["line_rate_64", "line_rate_malformed"])
def test_line_rate(testcase):
    run_top("tb_targets", "top_s8", testcase=testcase)


@pytest.mark.long
def test_cuckoo_inserts():
    run_top("tb_targets", "top_s1", testcase="cuckoo_inserts")
