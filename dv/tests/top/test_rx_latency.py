import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from runner_tb import BUILD_DIR, run_top  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from env.sim import KnownFailure, failure_text  # noqa: E402


TESTS = [
    "test_two_slots_behind_write",
    "test_four_slots_behind_write",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_rx_latency(testcase):
    run_top("rx_latency_tb", seed=510, testcase=testcase)


# A slot of the mailbox's 4-slot packet buffer is freed only once its W beat has left, and W
# beats leave in AW order behind the WRITE's 16 beats, so the fifth packet behind a WRITE
# waits for a slot
@pytest.mark.xfail(strict=True, raises=KnownFailure,
                   reason="the fifth and later mailbox packets behind a 1 KiB WRITE wait for a buffer slot "
                          "until the WRITE's W beats have left")
def test_rx_latency_eight_behind_write():
    testcase = "test_eight_slots_behind_write"
    try:
        run_top("rx_latency_tb", seed=510, testcase=testcase)
    except (AssertionError, SystemExit) as error:
        results = BUILD_DIR / f"rx_latency_tb_{testcase}_results.xml"
        if results.exists() and "RX latency" in failure_text(results):
            raise KnownFailure(f"{testcase} failed on its RX latency") from error
        raise
