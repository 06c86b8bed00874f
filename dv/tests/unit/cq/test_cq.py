"""Runs the kh_cq unit tests on the small build, and one on the large build."""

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
    RTL / "cq" / "kh_cq_pkg.sv",
    RTL / "cq" / "kh_cq_regs.sv",
    RTL / "cq" / "kh_cq_ctx.sv",
    RTL / "cq" / "kh_cq.sv",
]


@pytest.mark.parametrize(
    "build,num_vi,testcase",
    [
        pytest.param("small", 32, None, marks=pytest.mark.injects_ecc("ecc_single_and_double", "ecc_two_vis_at_once")),
        ("large", 256, "full_rate"),
    ],
)
def test_cq(build, num_vi, testcase):
    run(
        toplevel="kh_cq",
        sources=SOURCES,
        module="tb_cq",
        test_dir=HERE,
        build_name=f"cq/{build}",
        parameters={"NUM_VI": num_vi},
        seed=23,
        testcase=testcase,
        plusargs=[f"+num_vi={num_vi}"],
    )


@pytest.mark.injects_ecc
def test_cq_corner():
    run(
        toplevel="kh_cq",
        sources=SOURCES,
        module="tb_cq_corner",
        test_dir=HERE,
        build_name="cq/small",
        parameters={"NUM_VI": 32},
        seed=23,
        plusargs=["+num_vi=32"],
    )
