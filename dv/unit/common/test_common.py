from pathlib import Path

import sim

HERE = Path(__file__).resolve().parent


def test_common():
    sim.run(
        toplevel="lgs_common_tb",
        filelists=["lgs_common.f"],
        extra_sources=[HERE / "lgs_common_tb.sv"],
        test_module="tb_common",
        test_dir=HERE,
        build_name="common",
    )
