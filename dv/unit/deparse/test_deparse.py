from pathlib import Path

import sim

HERE = Path(__file__).resolve().parent
CREDIT_SVA = [
    HERE.parents[1] / "formal" / "lgs_deparse_credit_sva.sv",
    HERE.parents[1] / "formal" / "lgs_deparse_bind.sv",
]


def test_deparse():
    sim.run(
        toplevel="lgs_deparse_tb",
        filelists=["lgs_deparse.f"],
        extra_sources=[HERE / "lgs_deparse_tb.sv", HERE / "lgs_deparse_tb.vlt", *CREDIT_SVA],
        test_module="tb_deparse",
        test_dir=HERE,
        build_name="deparse",
        private=True,
    )


def test_deparse_twelve_stages():
    sim.run(
        toplevel="lgs_deparse_tb",
        filelists=["lgs_deparse.f"],
        extra_sources=[HERE / "lgs_deparse_tb.sv", HERE / "lgs_deparse_tb.vlt", *CREDIT_SVA],
        test_module="tb_deparse",
        test_dir=HERE,
        build_name="deparse_12",
        private=True,
        parameters={"NUM_STAGES": 12},
        testcase="header_rows_deep",
        plusargs=["+num_stages=12"],
    )


def test_csum_region():
    sim.run(
        toplevel="lgs_csum_region",
        filelists=["lgs_common.f"],
        extra_sources=[HERE / "lgs_csum_region.vlt"],
        test_module="tb_csum_region",
        test_dir=HERE,
        build_name="csum_region",
        private=True,
    )


def test_csum_region_window():
    sim.run(
        toplevel="lgs_csum_region",
        filelists=["lgs_common.f"],
        extra_sources=[HERE / "lgs_csum_region.vlt"],
        test_module="tb_csum_region",
        test_dir=HERE,
        build_name="csum_region_32",
        private=True,
        parameters={"WINDOW_WORDS": 32},
        testcase="region_window",
        plusargs=["+window_words=32"],
    )
