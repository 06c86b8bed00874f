import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from runner_tb import run_top  # noqa: E402


TESTS = [
    "test_sizes_alignments",
    "test_page_straddle_fault",
    "test_back_to_back_all_channels",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_packetizer(testcase):
    run_top("packetizer_tb", seed=200, testcase=testcase)
