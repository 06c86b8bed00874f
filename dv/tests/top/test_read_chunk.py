import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = ["test_read_req_resend_in_later_chunk"]


@pytest.mark.parametrize("testcase", TESTS)
def test_read_chunk(testcase):
    run_case("read_chunk_tb", testcase, seed=1700)
