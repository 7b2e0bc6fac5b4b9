from pathlib import Path

import sim

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]


def test_action_alu():
    sim.run(
        toplevel="lgs_action_alu",
        filelists=["lgs_common.f"],
        extra_sources=[ROOT / "rtl" / "stage" / "lgs_stage_pkg.sv",
                       ROOT / "rtl" / "stage" / "lgs_action_alu.sv"],
        test_module="tb_action",
        test_dir=HERE,
        build_name="action_alu",
    )
