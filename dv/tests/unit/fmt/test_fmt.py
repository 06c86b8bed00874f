"""Unit tests of kh_fmt in the small build."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, filelist, run  # noqa: E402

HERE = Path(__file__).resolve().parent
FMT = ["kh_fmt_tx_ring", "kh_fmt_tx_ans", "kh_fmt_tx", "kh_fmt_rx_vc", "kh_fmt_rx", "kh_fmt"]


def sources():
    common = [s for s in filelist("common.f") if "asap7_macros" not in s]
    return [RTL / "pkg" / "kh_pkg.sv"] + common + [RTL / "fmt" / f"{name}.sv" for name in FMT] + [HERE / "tb_fmt.sv"]


def test_fmt_small():
    run(
        toplevel="tb_fmt",
        sources=sources(),
        module="tb_fmt_test",
        test_dir=HERE,
        build_name="fmt/small",
        parameters={"NUM_VI": 32, "NUM_PATH": 4},
        seed=2024,
    )


def test_fmt_corner():
    run(
        toplevel="tb_fmt",
        sources=sources(),
        module="fmt_corner",
        test_dir=HERE,
        build_name="fmt/small",
        parameters={"NUM_VI": 32, "NUM_PATH": 4},
        seed=2024,
    )
