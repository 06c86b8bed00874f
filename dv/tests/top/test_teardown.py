import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import KnownFailure, run_case  # noqa: E402

STALE_NOT_PROT = "READ_RESP for the torn-down VI answered NACK STALE, not NACK PROT"

# Only this failure counts as expected; any other failure of the test fails the run
TESTS = [
    pytest.param(
        "test_teardown_under_traffic",
        STALE_NOT_PROT,
        marks=pytest.mark.xfail(strict=True, raises=KnownFailure, reason=STALE_NOT_PROT),
    ),
]


@pytest.mark.parametrize("testcase, known", TESTS)
def test_teardown(testcase, known):
    run_case("teardown_tb", testcase, seed=800, known=known)
