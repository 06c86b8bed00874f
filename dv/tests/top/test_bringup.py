import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from runner_tb import run_top  # noqa: E402

TESTS = [
    "test_bringup",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_bringup(testcase):
    run_top("bringup_tb", seed=100, testcase=testcase)
