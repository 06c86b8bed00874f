import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = [
    "test_mailbox_hold_drop",
    "test_b_hold_ack_burst",
    "test_b_hold_reads_both_ways",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_backpressure(testcase):
    run_case("backpressure_tb", testcase, seed=900)
