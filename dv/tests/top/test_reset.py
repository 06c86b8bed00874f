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
    "test_reset_receiver_in_traffic",
    "test_reset_sender_in_traffic",
    "test_reset_host_busy",
    "test_reset_memory_busy",
    pytest.param("test_reset_fabric_busy", marks=REL_RAM_IN_RESET),
]


@pytest.mark.parametrize("testcase", TESTS)
def test_reset(testcase):
    run_top("reset_tb", seed=500, testcase=testcase)
