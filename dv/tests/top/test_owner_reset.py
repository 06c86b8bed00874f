import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = ["test_read_across_owner_reset"]


@pytest.mark.parametrize("testcase", TESTS)
def test_owner_reset(testcase):
    run_case("owner_reset_tb", testcase, seed=1000)
