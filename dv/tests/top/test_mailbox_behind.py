import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = ["test_slots_behind_one_write", "test_slots_behind_many_writes"]


@pytest.mark.parametrize("testcase", TESTS)
def test_mailbox_behind(testcase):
    run_case("mailbox_behind_tb", testcase, seed=1500)
