import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from runner_tb import run_top  # noqa: E402


TESTS = [
    "test_reset_receiver_in_traffic",
    "test_reset_sender_in_traffic",
    "test_reset_host_busy",
    "test_reset_memory_busy",
    "test_reset_fabric_busy",
    "test_reset_fall_memory_w",
    "test_reset_fall_memory_aw",
    "test_reset_fall_fabric_tx",
    "test_reset_fall_rx_credit",
    "test_reset_fall_host_r",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_reset(testcase):
    run_top("reset_tb", seed=500, testcase=testcase)
