"""Runs the kh_tx unit tests on the small build."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, filelist, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SMALL = {"NUM_VI": 32, "NUM_MSG": 32, "NUM_SERVED": 16, "NUM_RCHUNK": 16}


def run_small(module, seed, testcase=None):
    """One cocotb module on the small kh_tx build, shared by every case file."""
    run(
        toplevel="kh_tx",
        sources=[RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + filelist("tx.f"),
        module=module,
        test_dir=HERE,
        build_name="nettx/tx_small",
        parameters=SMALL,
        seed=seed,
        testcase=testcase,
    )


def test_tx():
    run_small("tx_cases", seed=23)


def test_tx_src():
    run_small("tx_src_cases", seed=37)


@pytest.mark.injects_ecc("ecc_context_word", "ecc_pointer_word", "ecc_message_table", "ecc_job_table")
def test_tx_doorbells():
    run_small("tx_db_cases", seed=29)


def test_tx_room():
    run_small("tx_vc_cases", seed=37)


def test_tx_room_resend_order():
    run_small("tx_order_cases", seed=37)


def test_tx_corner():
    run_small("tx_corner", seed=41)


def test_tx_hold():
    run_small("tx_hold_cases", seed=61)


def test_tx_reuse():
    run_small("tx_reuse_cases", seed=71)
