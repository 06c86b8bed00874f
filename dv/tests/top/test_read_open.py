import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = [
    "test_teardown_meets_read_open",
    "test_back_to_back_read_opens",
    "test_refused_read_closes_early",
    "test_read_timeout_among_opens",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_read_open(testcase):
    run_case("read_open_tb", testcase, seed=2100)
