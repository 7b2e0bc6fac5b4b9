import pytest

import sim

HERE = sim.ROOT / "dv" / "unit" / "salu"
RTL = sim.ROOT / "rtl" / "stage"

SOURCES = [
    RTL / "lgs_salu_pkg.sv",
    RTL / "lgs_salu_alu.sv",
    RTL / "lgs_salu.sv",
    sim.ROOT / "dv" / "formal" / "lgs_salu_sva.sv",
    sim.ROOT / "dv" / "formal" / "lgs_salu_bind.sv",
    HERE / "lgs_salu.vlt",
]


@pytest.mark.parametrize("depth,array", [(256, 0), (1024, 1), (16384, 0)])
def test_salu(depth, array, monkeypatch):
    monkeypatch.setenv("SALU_DEPTH", str(depth))
    monkeypatch.setenv("SALU_ARRAY", str(array))
    sim.run(
        toplevel="lgs_salu",
        filelists=["lgs_common.f"],
        extra_sources=SOURCES,
        test_module="tb_salu",
        test_dir=HERE,
        build_name=f"salu_{depth}",
        parameters={"DEPTH": depth},
        private=True,
    )
