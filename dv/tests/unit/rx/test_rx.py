"""Runs the kh_rx unit tests on the small build, and the line-rate test on the large one."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [
    RTL / "pkg" / "kh_pkg.sv",
    RTL / "common" / "kh_ram_1r1w.sv",
    RTL / "common" / "kh_fifo.sv",
    RTL / "common" / "kh_rr_arb.sv",
    RTL / "axi_m" / "kh_axi_m.sv",
    RTL / "rx" / "kh_rx_pkg.sv",
    RTL / "rx" / "kh_rx_ctx.sv",
    RTL / "rx" / "kh_rx_wr.sv",
    RTL / "rx" / "kh_rx.sv",
    HERE / "tb_rx.sv",
]


@pytest.mark.parametrize("build,num_vi,testcase", [("small", 32, None), ("large", 256, "line_rate")])
def test_rx(build, num_vi, testcase):
    run(
        toplevel="tb_rx",
        sources=SOURCES,
        module="rx_cases",
        test_dir=HERE,
        build_name=f"rxaxi/rx_{build}",
        parameters={"NUM_VI": num_vi},
        seed=57,
        testcase=testcase,
    )
