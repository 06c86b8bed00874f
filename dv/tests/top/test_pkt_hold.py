import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = ["test_launch_held_across_teardown", "test_resend_under_register_load"]


@pytest.mark.parametrize("testcase", TESTS)
def test_pkt_hold(testcase):
    run_case("pkt_hold_tb", testcase, seed=830)
