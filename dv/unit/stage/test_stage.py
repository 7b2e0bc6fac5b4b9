from pathlib import Path

import pytest

import sim

HERE = Path(__file__).resolve().parent

# stage number on stage_i, parameters, and the cases run (None for all)
BUILDS = {
    "small": (0, dict(EXACT_DEPTH=256, TCAM_ENTRIES=16, SALU_DEPTH=256), None),
    # Every case runs at the small sizes. The default build runs the cases whose outcome
    # depends on the sizes or on the stage number: hash index widths, TCAM priority over
    # 128 entries, and control slots addressed to a stage other than 0.
    "default": (3, dict(EXACT_DEPTH=1024, TCAM_ENTRIES=128, SALU_DEPTH=4096),
                ["key_and_hashes_match_zlib", "tcam_priority_and_write_order", "control_slots"]),
}


@pytest.mark.parametrize("build", BUILDS)
def test_stage(build, monkeypatch):
    stage, parameters, cases = BUILDS[build]
    monkeypatch.setenv("STAGE_NUMBER", str(stage))
    monkeypatch.setenv("STAGE_EXACT_DEPTH", str(parameters["EXACT_DEPTH"]))
    monkeypatch.setenv("STAGE_TCAM_ENTRIES", str(parameters["TCAM_ENTRIES"]))
    monkeypatch.setenv("STAGE_SALU_DEPTH", str(parameters["SALU_DEPTH"]))
    sim.run(
        toplevel="lgs_stage",
        filelists=["lgs_stage.f"],
        extra_sources=[HERE / "lgs_stage.vlt"],
        test_module="tb_stage",
        test_dir=HERE,
        build_name=f"stage_{build}",
        parameters=parameters,
        testcase=cases,
        private=True,
    )
