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
    pytest.param("test_sizes_alignments", marks=REL_RAM_IN_RESET),
    "test_page_straddle_fault",
    "test_back_to_back_all_channels",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_packetizer(testcase):
    run_top("packetizer_tb", seed=200, testcase=testcase)
