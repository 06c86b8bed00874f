import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = ["test_src_fault_then_ok", "test_src_fault_every_read"]


@pytest.mark.parametrize("testcase", TESTS)
def test_src_fault(testcase):
    run_case("src_fault_tb", testcase, seed=1100)
