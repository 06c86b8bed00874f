import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = ["test_desc_slot_reuse", "test_desc_read_fault"]


@pytest.mark.parametrize("testcase", TESTS)
def test_descriptor(testcase):
    run_case("descriptor_tb", testcase, seed=1300)
