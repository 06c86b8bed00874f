"""Runs the kh_axi_m unit tests."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, run  # noqa: E402

HERE = Path(__file__).resolve().parent


def test_axi_m():
    run(
        toplevel="tb_axi_m",
        sources=[
            RTL / "pkg" / "kh_pkg.sv",
            RTL / "common" / "kh_fifo.sv",
            RTL / "common" / "kh_rr_arb.sv",
            RTL / "axi_m" / "kh_axi_m.sv",
            HERE / "tb_axi_m.sv",
        ],
        module="axi_m_cases",
        test_dir=HERE,
        build_name="rxaxi/axi_m",
        seed=31,
    )
