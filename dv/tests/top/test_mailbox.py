import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from runner_tb import run_top  # noqa: E402


TESTS = [
    "test_many_vis_both_ways",
    "test_ring_full",
    "test_behind_writes",
    "test_burst_two_senders",
    "test_slot_fault_out_of_order",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_mailbox(testcase):
    run_top("mailbox_tb", seed=300, testcase=testcase)
