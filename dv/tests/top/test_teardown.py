import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import KnownFailure, run_case  # noqa: E402

# A fenced tracking entry is freed at its next answer or timer pop, so TD_STATUS can show done while a
# copy of the VI is still held in the fabric
FENCE_EARLY = "teardown done early"
FENCE_REASON = "teardown ends before a held copy of the VI has landed or been dropped"

TESTS = [
    ("test_teardown_under_traffic", None),
    pytest.param(
        "test_teardown_fence",
        FENCE_EARLY,
        marks=pytest.mark.xfail(raises=KnownFailure, strict=True, reason=FENCE_REASON),
    ),
]


@pytest.mark.parametrize("testcase, known", TESTS)
def test_teardown(testcase, known):
    run_case("teardown_tb", testcase, seed=800, known=known)
