"""Unit tests of the common blocks, one Verilator build per configuration."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, run  # noqa: E402

HERE = Path(__file__).resolve().parent
COMMON = RTL / "common"
MACROS = sorted((COMMON / "asap7_macros").glob("*.sv"))


def src(*names):
    return [COMMON / f"{name}.sv" for name in names]


def test_ram_1r1w():
    run(
        toplevel="kh_ram_1r1w",
        sources=src("kh_ram_1r1w"),
        module="tb_ram_1r1w",
        test_dir=HERE,
        build_name="common/ram_1r1w",
        parameters={"DEPTH": 48, "WIDTH": 20},
        seed=101,
    )


def test_ram_1r1w_tiled():
    run(
        toplevel="kh_ram_1r1w",
        sources=src("kh_ram_1r1w") + MACROS,
        module="tb_ram_1r1w",
        test_dir=HERE,
        build_name="common/ram_1r1w_tiled",
        parameters={"DEPTH": 200, "WIDTH": 70},
        seed=102,
        extra_args=["+define+SYNTHESIS"],
    )


def test_ram_1rw():
    run(
        toplevel="kh_ram_1rw",
        sources=src("kh_ram_1rw"),
        module="tb_ram_1rw",
        test_dir=HERE,
        build_name="common/ram_1rw",
        parameters={"DEPTH": 40, "WIDTH": 33},
        seed=103,
    )


def test_ram_1rw_tiled():
    run(
        toplevel="kh_ram_1rw",
        sources=src("kh_ram_1rw") + MACROS,
        module="tb_ram_1rw",
        test_dir=HERE,
        build_name="common/ram_1rw_tiled",
        parameters={"DEPTH": 300, "WIDTH": 40},
        seed=104,
        extra_args=["+define+SYNTHESIS"],
    )


@pytest.mark.parametrize("data_w", [32, 64, 512])
def test_secded(data_w):
    run(
        toplevel="tb_secded",
        sources=src("kh_secded_enc", "kh_secded_dec") + [HERE / "tb_secded.sv"],
        module="tb_secded",
        test_dir=HERE,
        build_name=f"common/secded_{data_w}",
        parameters={"DATA_W": data_w},
        seed=105,
    )


@pytest.mark.injects_ecc
def test_ram_ecc_1r1w():
    run(
        toplevel="kh_ram_ecc_1r1w",
        sources=src("kh_ram_1r1w", "kh_secded_enc", "kh_secded_dec", "kh_ram_ecc_1r1w"),
        module="tb_ram_ecc_1r1w",
        test_dir=HERE,
        build_name="common/ram_ecc_1r1w",
        parameters={"DEPTH": 32, "DATA_W": 64},
        seed=106,
    )


def test_fifo():
    run(
        toplevel="kh_fifo",
        sources=src("kh_fifo"),
        module="tb_fifo",
        test_dir=HERE,
        build_name="common/fifo",
        parameters={"WIDTH": 16, "DEPTH": 5},
        seed=107,
    )


def test_fifo_ram():
    run(
        toplevel="kh_fifo_ram",
        sources=src("kh_ram_1r1w", "kh_secded_enc", "kh_secded_dec", "kh_fifo_ram"),
        module="tb_fifo",
        test_dir=HERE,
        build_name="common/fifo_ram",
        parameters={"WIDTH": 64, "DEPTH": 16},
        seed=108,
    )


@pytest.mark.injects_ecc
def test_fifo_ram_ecc():
    run(
        toplevel="kh_fifo_ram",
        sources=src("kh_ram_1r1w", "kh_secded_enc", "kh_secded_dec", "kh_fifo_ram"),
        module="tb_fifo_ecc",
        test_dir=HERE,
        build_name="common/fifo_ram_ecc",
        parameters={"WIDTH": 28, "DEPTH": 16, "ECC": 1},
        seed=112,
    )


def test_fifo_ram_ecc_traffic():
    """The ECC build must keep the plain FIFO's ordering, flags and throughput."""
    run(
        toplevel="kh_fifo_ram",
        sources=src("kh_ram_1r1w", "kh_secded_enc", "kh_secded_dec", "kh_fifo_ram"),
        module="tb_fifo",
        test_dir=HERE,
        build_name="common/fifo_ram_ecc",
        parameters={"WIDTH": 28, "DEPTH": 16, "ECC": 1},
        seed=113,
    )


def test_rr_arb():
    run(
        toplevel="kh_rr_arb",
        sources=src("kh_rr_arb"),
        module="tb_rr_arb",
        test_dir=HERE,
        build_name="common/rr_arb",
        parameters={"N": 5},
        seed=109,
    )


def test_prio_enc2():
    run(
        toplevel="kh_prio_enc2",
        sources=src("kh_prio_enc2"),
        module="tb_prio_enc2",
        test_dir=HERE,
        build_name="common/prio_enc2",
        parameters={"N": 256, "GROUP": 16},
        seed=110,
    )


def test_crc32_512():
    run(
        toplevel="kh_crc32_512",
        sources=src("kh_crc32_512"),
        module="tb_crc32_512",
        test_dir=HERE,
        build_name="common/crc32_512",
        seed=111,
    )
