import os
from pathlib import Path

import pytest

import sim

HERE = Path(__file__).resolve().parent
RTL = sim.ROOT / "rtl" / "stage"

# the unit's own sources in compile order, so that the unit builds without the
# rest of the stage
SOURCES = [
    RTL / "lgs_stage_pkg.sv",
    RTL / "lgs_exact_pkg.sv",
    RTL / "lgs_exact_hash.sv",
    RTL / "lgs_exact_seed.sv",
    RTL / "lgs_exact_stash.sv",
    RTL / "lgs_exact_lookup.sv",
    RTL / "lgs_exact_path.sv",
    RTL / "lgs_exact_read.sv",
    RTL / "lgs_exact_drain.sv",
    RTL / "lgs_exact_write.sv",
    RTL / "lgs_exact_engine.sv",
    RTL / "lgs_exact_fix.sv",
    RTL / "lgs_exact.sv",
    sim.ROOT / "dv" / "formal" / "lgs_exact_hitless_sva.sv",
    sim.ROOT / "dv" / "formal" / "lgs_exact_bind.sv",
]


# Every case runs at depth 256. Depth 1,024 runs the cases whose outcome depends on the
# depth: the load of the first FULL, the refill after a stash drain and the sweep length.
CASES = {256: None, 1024: ["fill_to_full", "stash_drains", "sweep_after_reset"]}


@pytest.mark.parametrize("depth", CASES)
def test_exact(depth, monkeypatch):
    monkeypatch.setenv("EXACT_DEPTH", str(depth))
    sim.run(
        toplevel="lgs_exact",
        filelists=["lgs_common.f"],
        extra_sources=SOURCES,
        test_module="tb_exact",
        test_dir=HERE,
        build_name=f"exact_{depth}",
        parameters={"DEPTH": depth},
        testcase=CASES[depth],
    )
