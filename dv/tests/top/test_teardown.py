import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = ["test_teardown_under_traffic", "test_teardown_fence"]


@pytest.mark.parametrize("testcase", TESTS)
def test_teardown(testcase):
    run_case("teardown_tb", testcase, seed=800)
