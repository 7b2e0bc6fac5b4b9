import pytest
from common import run_top


@pytest.mark.parametrize("build", ["top_s2", pytest.param("top_small", marks=pytest.mark.long),
                                   pytest.param("top_large", marks=pytest.mark.long)])
def test_range_ends(build):
    run_top("tb_ranges", build, testcase="range_ends")
