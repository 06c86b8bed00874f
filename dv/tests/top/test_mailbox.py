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
    "test_many_vis_both_ways",
    "test_ring_full",
    pytest.param("test_behind_writes", marks=REL_RAM_IN_RESET),
    "test_burst_two_senders",
    pytest.param("test_slot_fault_out_of_order", marks=REL_RAM_IN_RESET),
]


@pytest.mark.parametrize("testcase", TESTS)
def test_mailbox(testcase):
    run_top("mailbox_tb", seed=300, testcase=testcase)
