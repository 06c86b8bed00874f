import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from runner_tb import run_top  # noqa: E402


TESTS = [
    "test_two_slots_behind_write",
    "test_four_slots_behind_write",
    "test_eight_slots_behind_write",
    "test_twelve_slots_behind_two_writes",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_rx_latency(testcase):
    run_top("rx_latency_tb", seed=510, testcase=testcase)
