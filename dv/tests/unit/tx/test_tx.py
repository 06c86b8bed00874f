"""Runs the kh_tx unit tests on the small build."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, filelist, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SMALL = {"NUM_VI": 32, "NUM_MSG": 32, "NUM_SERVED": 16, "NUM_RCHUNK": 16}


def test_tx():
    run(
        toplevel="kh_tx",
        sources=[RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + filelist("tx.f"),
        module="tx_cases",
        test_dir=HERE,
        build_name="nettx/tx_small",
        parameters=SMALL,
        seed=23,
    )


def test_tx_src():
    run(
        toplevel="kh_tx",
        sources=[RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + filelist("tx.f"),
        module="tx_src_cases",
        test_dir=HERE,
        build_name="nettx/tx_small",
        parameters=SMALL,
        seed=37,
    )


@pytest.mark.injects_ecc("ecc_context_word", "ecc_pointer_word", "ecc_message_table", "ecc_job_table")
def test_tx_doorbells():
    run(
        toplevel="kh_tx",
        sources=[RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + filelist("tx.f"),
        module="tx_db_cases",
        test_dir=HERE,
        build_name="nettx/tx_small",
        parameters=SMALL,
        seed=29,
    )


def test_tx_room():
    run(
        toplevel="kh_tx",
        sources=[RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + filelist("tx.f"),
        module="tx_vc_cases",
        test_dir=HERE,
        build_name="nettx/tx_small",
        parameters=SMALL,
        seed=37,
    )


def test_tx_room_resend_order():
    run(
        toplevel="kh_tx",
        sources=[RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + filelist("tx.f"),
        module="tx_order_cases",
        test_dir=HERE,
        build_name="nettx/tx_small",
        parameters=SMALL,
        seed=37,
    )
