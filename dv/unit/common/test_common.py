from pathlib import Path

import sim

HERE = Path(__file__).resolve().parent
FORMAL = HERE.parents[1] / "formal"

# property checkers bound into the units
CHECKERS = [
    FORMAL / "lgs_fifo_sva.sv",
    FORMAL / "lgs_fifo_bind.sv",
    FORMAL / "lgs_rr_arb_sva.sv",
    FORMAL / "lgs_secded_sva.sv",
    FORMAL / "lgs_common_bind.sv",
]


def test_common():
    sim.run(
        toplevel="lgs_common_tb",
        filelists=["lgs_common.f"],
        extra_sources=[HERE / "lgs_common_tb.sv", HERE / "lgs_common_tb.vlt", *CHECKERS],
        test_module="tb_common",
        test_dir=HERE,
        build_name="common",
        private=True,
    )
