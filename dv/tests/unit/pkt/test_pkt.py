"""kh_pkt unit tests on Verilator, small and large VI counts."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, filelist, run  # noqa: E402

HERE = Path(__file__).resolve().parent


@pytest.mark.parametrize("num_vi", [32, 256])
@pytest.mark.injects_ecc("ecc_single_bit", "ecc_double_bit", "ecc_cmd_single_bit", "ecc_cmd_double_bit", "deadline_time_word_ecc")
def test_pkt(num_vi, monkeypatch):
    monkeypatch.setenv("KH_NUM_VI", str(num_vi))
    run(
        toplevel="kh_pkt",
        sources=[RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + filelist("pkt.f"),
        module="pkt_cases",
        test_dir=HERE,
        build_name=f"pktnet/pkt_{num_vi}",
        parameters={"NUM_VI": num_vi},
        seed=2121,
    )


def test_pkt_corner(monkeypatch):
    monkeypatch.setenv("KH_NUM_VI", "32")
    run(
        toplevel="kh_pkt",
        sources=[RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + filelist("pkt.f"),
        module="pkt_corner",
        test_dir=HERE,
        build_name="pktnet/pkt_32",
        parameters={"NUM_VI": 32},
        seed=2121,
    )
