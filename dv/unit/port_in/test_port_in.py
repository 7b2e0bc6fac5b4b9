from pathlib import Path

import sim

HERE = Path(__file__).resolve().parent


def test_port_in():
    sim.run(
        toplevel="lgs_port_in_tb",
        filelists=["lgs_port_in.f"],
        extra_sources=[HERE / "lgs_port_in_tb.sv", HERE / "lgs_port_in_tb.vlt"],
        test_module="tb_port_in",
        test_dir=HERE,
        build_name="port_in",
        private=True,
    )
