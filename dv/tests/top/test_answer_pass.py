import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_rdma import run_case  # noqa: E402

TESTS = ["test_answer_behind_held_read_resp"]


@pytest.mark.parametrize("testcase", TESTS)
def test_answer_pass(testcase):
    run_case("answer_pass_tb", testcase, seed=430)
