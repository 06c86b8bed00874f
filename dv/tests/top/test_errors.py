import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from runner_tb import run_top  # noqa: E402


TESTS = [
    "test_protection_nacks",
    "test_slverr_reasons",
    "test_slverr_doorbell_range",
    "test_bad_launch",
    "test_corrupt_dropped_and_resent",
    "test_malformed_dropped",
    "test_late_ack_then_duplicate",
    "test_framing_dropped",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_errors(testcase):
    run_top("errors_tb", seed=400, testcase=testcase)
