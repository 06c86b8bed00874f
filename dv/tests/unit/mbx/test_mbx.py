"""Runs the kh_mbx unit tests on the small and large builds."""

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
    RTL / "mbx" / "kh_mbx_pkg.sv",
    RTL / "mbx" / "kh_mbx_ctx.sv",
    RTL / "mbx" / "kh_mbx_dedup.sv",
    RTL / "mbx" / "kh_mbx_pend.sv",
    RTL / "mbx" / "kh_mbx.sv",
]


@pytest.mark.parametrize(
    "build,num_vi,num_dedup,testcase",
    [
        ("small", 32, 512, None),
        ("large", 256, 4096, "burst_latency"),
    ],
)
def test_mbx(build, num_vi, num_dedup, testcase):
    run(
        toplevel="kh_mbx",
        sources=SOURCES,
        module="tb_mbx",
        test_dir=HERE,
        build_name=f"mbx2/mbx_{build}",
        parameters={"NUM_VI": num_vi, "NUM_DEDUP": num_dedup},
        seed=11,
        testcase=testcase,
    )
