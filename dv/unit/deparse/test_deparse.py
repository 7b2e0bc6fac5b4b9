from pathlib import Path

import sim

HERE = Path(__file__).resolve().parent


def test_deparse():
    sim.run(
        toplevel="lgs_deparse_tb",
        filelists=["lgs_deparse.f"],
        extra_sources=[HERE / "lgs_deparse_tb.sv"],
        test_module="tb_deparse",
        test_dir=HERE,
        build_name="deparse",
    )
