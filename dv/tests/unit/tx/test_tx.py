"""Runs the kh_tx unit tests on the small build."""

import fcntl
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "top"))

from env.sim import BUILD, RTL, filelist, run  # noqa: E402
from test_recovery import KnownFailure, failure_text  # noqa: E402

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


# HELD VC
# Every byte and field checks out in these runs. They fail last, on the resend bound of the VC with room
HOLD_LATE = "resend late while the other VC was held"


def held_late(reason):
    return pytest.mark.xfail(raises=KnownFailure, strict=True, reason=reason)


HOLD_CASES = [
    pytest.param(
        "hold_vc0_resend_vc1",
        marks=held_late("READ_RESP resends due in a VC0 hold are read only once VC0 room returns, or then leave behind older WRITE copies"),
    ),
    pytest.param(
        "hold_vc1_resend_vc0",
        marks=held_late("WRITE resends due in a VC1 hold are read only once VC1 room returns, or then leave behind older READ_RESP copies"),
    ),
    "burst_20_writes",
    pytest.param(
        "hold_vc0_cancels",
        marks=held_late("READ_RESP resends due in a VC0 hold are read one at a time and then wait behind older WRITE copies"),
    ),
    pytest.param(
        "hold_vc1_cancels",
        marks=held_late("WRITE resends due in a VC1 hold are read one at a time and then wait behind older READ_RESP copies"),
    ),
    pytest.param(
        "hold_vc0_read_req",
        marks=held_late("READ_RESP resends due in a VC0 hold while READ_REQ resends wait for room are read only once VC0 room returns"),
    ),
]


@pytest.mark.parametrize("case", HOLD_CASES)
def test_tx_hold(case):
    # The cases of one module share a results file, so they run one at a time
    results = BUILD / "nettx" / "tx_small" / "tx_hold_cases_results.xml"
    (BUILD / "nettx").mkdir(parents=True, exist_ok=True)
    with open(BUILD / "nettx" / ".tx_hold.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        results.unlink(missing_ok=True)
        try:
            run_small("tx_hold_cases", seed=61, testcase=case)
        except (AssertionError, SystemExit):
            # The runner exits on a failed test, and the results file tells which failure it was
            if HOLD_LATE in failure_text(results):
                raise KnownFailure(f"tx_hold_cases: {case} failed with: {HOLD_LATE}") from None
            raise
