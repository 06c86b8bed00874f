"""Runs the kh_rx unit tests on the small build, and the line-rate and placement tests on the large one."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [
    RTL / "pkg" / "kh_pkg.sv",
    RTL / "common" / "kh_ram_1r1w.sv",
    RTL / "common" / "kh_secded_enc.sv",
    RTL / "common" / "kh_secded_dec.sv",
    RTL / "common" / "kh_ram_ecc_1r1w.sv",
    RTL / "common" / "kh_fifo.sv",
    RTL / "common" / "kh_rr_arb.sv",
    RTL / "axi_m" / "kh_axi_m.sv",
    RTL / "rx" / "kh_rx_pkg.sv",
    RTL / "rx" / "kh_rx_intake.sv",
    RTL / "rx" / "kh_rx_ctx.sv",
    RTL / "rx" / "kh_rx_wr.sv",
    RTL / "rx" / "kh_rx_rtab.sv",
    RTL / "rx" / "kh_rx_vc1.sv",
    RTL / "rx" / "kh_rx.sv",
    HERE / "tb_rx.sv",
]
BUILDS = {"small": {"NUM_VI": 32, "NUM_RCHUNK": 16}, "large": {"NUM_VI": 256, "NUM_RCHUNK": 64}}


@pytest.mark.parametrize(
    "build,module,testcase",
    [
        ("small", "rx_cases", None),
        ("small", "rx_read_cases", None),
        pytest.param("small", "rx_ctx_cases", None, marks=pytest.mark.injects_ecc("context_ecc", "read_table_ecc")),
        ("small", "rx_answer_cases", None),
        ("small", "rx_corner", None),
        ("large", "rx_cases", "line_rate"),
        ("large", "rx_read_cases", "read_placement"),
    ],
)
def test_rx(build, module, testcase):
    run(
        toplevel="tb_rx",
        sources=SOURCES,
        module=module,
        test_dir=HERE,
        build_name=f"relrx/rx_{build}",
        parameters=BUILDS[build],
        seed=57,
        testcase=testcase,
    )
