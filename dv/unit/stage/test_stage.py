from pathlib import Path

import pytest

import sim

HERE = Path(__file__).resolve().parent

# stage number on stage_i, and parameters
BUILDS = {
    "small": (0, dict(EXACT_DEPTH=256, TCAM_ENTRIES=16, SALU_DEPTH=256)),
    "default": (3, dict(EXACT_DEPTH=1024, TCAM_ENTRIES=128, SALU_DEPTH=4096)),
}


@pytest.mark.parametrize("build", BUILDS)
def test_stage(build, monkeypatch):
    stage, parameters = BUILDS[build]
    monkeypatch.setenv("STAGE_NUMBER", str(stage))
    monkeypatch.setenv("STAGE_EXACT_DEPTH", str(parameters["EXACT_DEPTH"]))
    monkeypatch.setenv("STAGE_TCAM_ENTRIES", str(parameters["TCAM_ENTRIES"]))
    monkeypatch.setenv("STAGE_SALU_DEPTH", str(parameters["SALU_DEPTH"]))
    sim.run(
        toplevel="lgs_stage",
        filelists=["lgs_stage.f"],
        test_module="tb_stage",
        test_dir=HERE,
        build_name=f"stage_{build}",
        parameters=parameters,
    )
