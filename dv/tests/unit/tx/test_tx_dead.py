"""Runs the kh_tx deadline tests on the small build."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, filelist, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SMALL = {"NUM_VI": 32, "NUM_MSG": 32, "NUM_SERVED": 16, "NUM_RCHUNK": 16}


@pytest.mark.injects_ecc("deadline_word_ecc")
def test_tx_deadline():
    run(
        toplevel="kh_tx",
        sources=[RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + filelist("tx.f"),
        module="tx_dead_cases",
        test_dir=HERE,
        build_name="nettx/tx_small",
        parameters=SMALL,
        seed=31,
    )
