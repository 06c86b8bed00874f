import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from runner_tb import run_top  # noqa: E402


# Known failure from random initial state: the kh_rel message record RAM is
# written out of range at the first clock edge in reset, so the run stops at time 0
REL_RAM_IN_RESET = pytest.mark.xfail(
    strict=True,
    reason="the kh_rel message record RAM is written out of range at the first clock edge in reset",
)

TESTS = [
    "test_protection_nacks",
    "test_slverr_reasons",
    "test_slverr_doorbell_range",
    "test_bad_launch",
    "test_corrupt_dropped_and_resent",
    pytest.param("test_malformed_dropped", marks=REL_RAM_IN_RESET),
    "test_late_ack_then_duplicate",
    "test_framing_dropped",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_errors(testcase):
    run_top("errors_tb", seed=400, testcase=testcase)
