import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = ["test_read_req_resend_other_read", "test_read_req_timeout_not_stale"]


@pytest.mark.parametrize("testcase", TESTS)
def test_read_resend(testcase):
    run_case("read_resend_tb", testcase, seed=1600)
