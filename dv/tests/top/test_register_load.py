import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = ["test_resend_under_status_reads", "test_resend_under_payload_writes"]


@pytest.mark.parametrize("testcase", TESTS)
def test_register_load(testcase):
    run_case("register_load_tb", testcase, seed=1200)
