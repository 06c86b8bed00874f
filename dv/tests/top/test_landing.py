import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = [
    "test_landing_tags_busy",
    "test_landing_credits_held",
    "test_landing_ack_blackout",
    "test_landing_ack_loss",
    "test_landing_mixed_path_lost",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_landing(testcase):
    run_case("landing_tb", testcase, seed=1300)
