from pathlib import Path

import pytest

import sim

HERE = Path(__file__).resolve().parent


@pytest.mark.parametrize("module", ["tb_parse", "tb_parse_kill", "tb_parse_store"])
def test_parse(module):
    sim.run(
        toplevel="lgs_parse_tb",
        filelists=["lgs_parse.f"],
        extra_sources=[
            HERE / "lgs_parse_tb.sv",
            HERE.parents[1] / "formal" / "lgs_parse_arbiter_sva.sv",
            HERE.parents[1] / "formal" / "lgs_parse_credit_sva.sv",
            HERE.parents[1] / "formal" / "lgs_parse_order_sva.sv",
            HERE.parents[1] / "formal" / "lgs_parse_finish_sva.sv",
            HERE.parents[1] / "formal" / "lgs_parse_dispatch_sva.sv",
            HERE.parents[1] / "formal" / "lgs_parse_bind.sv",
        ],
        test_module=module,
        test_dir=HERE,
        build_name="parse",
    )
