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
    RTL / "common" / "kh_secded_enc.sv",
    RTL / "common" / "kh_secded_dec.sv",
    RTL / "common" / "kh_ram_ecc_1r1w.sv",
    RTL / "common" / "kh_fifo.sv",
] + [RTL / line.strip() for line in (RTL / "mbx.f").read_text().splitlines() if line.strip()]


@pytest.mark.parametrize(
    "build,num_vi,num_dedup,testcase",
    [
        pytest.param(
            "small",
            32,
            512,
            None,
            marks=pytest.mark.injects_ecc(
                "ecc_single_bit", "ecc_double_bit_packet_path", "ecc_double_bit_register_path", "ecc_double_bit_dedup_way"
            ),
        ),
        ("large", 256, 4096, "burst_latency,same_vi_back_to_back"),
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


@pytest.mark.injects_ecc
def test_mbx_poison():
    run(
        toplevel="kh_mbx",
        sources=SOURCES,
        module="tb_mbx_poison",
        test_dir=HERE,
        build_name="mbx2/mbx_small",
        parameters={"NUM_VI": 32, "NUM_DEDUP": 512},
        seed=11,
    )


def test_mbx_corner():
    run(
        toplevel="kh_mbx",
        sources=SOURCES,
        module="tb_mbx_corner",
        test_dir=HERE,
        build_name="mbx2/mbx_small",
        parameters={"NUM_VI": 32, "NUM_DEDUP": 512},
        seed=11,
        testcase="quiet_zero_lifetime",
    )


@pytest.mark.injects_ecc("ecc_corrected_pileup")
def test_mbx_ecc_pileup():
    run(
        toplevel="kh_mbx",
        sources=SOURCES,
        module="tb_mbx_corner",
        test_dir=HERE,
        build_name="mbx2/mbx_small",
        parameters={"NUM_VI": 32, "NUM_DEDUP": 512},
        seed=11,
        testcase="ecc_corrected_pileup",
    )
