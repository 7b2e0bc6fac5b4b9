import sim

HERE = sim.ROOT / "dv" / "unit" / "cntmtr"
RTL = sim.ROOT / "rtl" / "stage"

SOURCES = [
    RTL / "lgs_cntmtr_pkg.sv",
    RTL / "lgs_cntmtr_mul.sv",
    RTL / "lgs_cntmtr_bucket.sv",
    RTL / "lgs_cntmtr_cnt.sv",
    RTL / "lgs_cntmtr_mtr.sv",
    RTL / "lgs_cntmtr.sv",
    HERE / "lgs_cntmtr.vlt",
]


def test_cntmtr():
    sim.run(
        toplevel="lgs_cntmtr",
        filelists=["lgs_common.f"],
        extra_sources=SOURCES,
        test_module="tb_cntmtr",
        test_dir=HERE,
        build_name="cntmtr",
        private=True,
    )
