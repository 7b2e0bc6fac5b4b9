from pathlib import Path

import sim

HERE = Path(__file__).resolve().parent
FORMAL = HERE.parents[1] / "formal"


def test_parse_order():
    sim.run(
        toplevel="lgs_parse_order",
        filelists=["lgs_common.f"],
        extra_sources=[
            sim.RTL / "parse" / "lgs_parse_pkg.sv",
            sim.RTL / "parse" / "lgs_parse_order.sv",
            FORMAL / "lgs_parse_order_sva.sv",
            FORMAL / "lgs_parse_bind.sv",
        ],
        test_module="tb_parse_order",
        test_dir=HERE,
        build_name="parse_order",
    )
