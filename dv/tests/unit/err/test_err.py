"""Unit test of kh_err."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, filelist, run  # noqa: E402

HERE = Path(__file__).resolve().parent


def test_err():
    run(
        toplevel="tb_err",
        sources=[RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + [RTL / "err" / "kh_err.sv", HERE / "tb_err.sv"],
        module="tb_err",
        test_dir=HERE,
        build_name="hostif/err",
        parameters={"NUM_VI": 32, "NUM_LOG_SRC": 8, "NUM_TD_SRC": 10},
        seed=4242,
    )
