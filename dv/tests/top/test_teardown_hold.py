import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = ["test_teardown_held_launch", "test_teardown_held_rdma"]


@pytest.mark.parametrize("testcase", TESTS)
def test_teardown_hold(testcase):
    run_case("teardown_hold_tb", testcase, seed=1100)
