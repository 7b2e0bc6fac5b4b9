from pathlib import Path

import pytest

import sim

HERE = Path(__file__).resolve().parent
FORMAL = HERE.parents[1] / "formal"

# property checkers bound into the units
CHECKERS = [
    FORMAL / "lgs_ctrl_cmd_sva.sv",
    FORMAL / "lgs_ctrl_stats_sva.sv",
    FORMAL / "lgs_ctrl_scrub_sva.sv",
    FORMAL / "lgs_fifo_sva.sv",
    FORMAL / "lgs_fifo_bind.sv",
    FORMAL / "lgs_ctrl_bind.sv",
]

BUILDS = {
    "default": {"NUM_STAGES": 8, "EXACT_DEPTH": 1024, "TCAM_ENTRIES": 128, "SALU_DEPTH": 4096},
    "small": {"NUM_STAGES": 3, "EXACT_DEPTH": 256, "TCAM_ENTRIES": 16, "SALU_DEPTH": 256},
    "large": {"NUM_STAGES": 12, "EXACT_DEPTH": 4096, "TCAM_ENTRIES": 256, "SALU_DEPTH": 16384},
    "single": {"NUM_STAGES": 1, "EXACT_DEPTH": 256, "TCAM_ENTRIES": 16, "SALU_DEPTH": 256},
}

# the other builds repeat the tests whose checks depend on the parameters
PARAMETER_TESTS = [
    "test_register_reset_and_access",
    "test_error_statuses",
    "test_control_slots",
    "test_cfg_write_beats",
    "test_exact_table",
    "test_random_descriptors",
    "test_event_counters",
]


@pytest.mark.parametrize("build", list(BUILDS))
def test_ctrl(build):
    params = BUILDS[build]
    sim.run(
        toplevel="lgs_ctrl_tb",
        filelists=["lgs_ctrl.f"],
        test_module="tb_ctrl",
        test_dir=HERE,
        build_name=f"ctrl_{build}",
        parameters=params,
        extra_sources=[HERE / "lgs_ctrl_tb.sv", *CHECKERS],
        plusargs=[f"+{name}={value}" for name, value in params.items()],
        testcase=None if build == "default" else PARAMETER_TESTS,
    )
