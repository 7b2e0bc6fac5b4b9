from pathlib import Path

import sim

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
STAGE_RTL = ROOT / "rtl" / "stage"


def test_action_alu():
    sim.run(
        toplevel="lgs_action_alu",
        filelists=["lgs_common.f"],
        extra_sources=[STAGE_RTL / "lgs_stage_pkg.sv",
                       STAGE_RTL / "lgs_action_pkg.sv",
                       STAGE_RTL / "lgs_action_pick.sv",
                       STAGE_RTL / "lgs_action_slot.sv",
                       STAGE_RTL / "lgs_action_group.sv",
                       STAGE_RTL / "lgs_action_merge.sv",
                       STAGE_RTL / "lgs_action_alu.sv",
                       HERE / "lgs_action_alu.vlt"],
        test_module="tb_action",
        test_dir=HERE,
        build_name="action_alu",
        private=True,
    )


def test_action_mem():
    sim.run(
        toplevel="lgs_action_mem",
        filelists=["lgs_common.f"],
        extra_sources=[STAGE_RTL / "lgs_stage_pkg.sv",
                       STAGE_RTL / "lgs_action_copy.sv",
                       STAGE_RTL / "lgs_action_mem.sv"],
        test_module="tb_action_mem",
        test_dir=HERE,
        build_name="action_mem",
    )
