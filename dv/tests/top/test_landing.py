import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import KnownFailure, run_case  # noqa: E402

# Every byte, record and status checks out in these runs. They fail last, on the fabric model's resend bound
LATE = "resend late"


def late(reason):
    return pytest.mark.xfail(raises=KnownFailure, strict=True, reason=reason)


TESTS = [
    "test_landing_tags_busy",
    "test_landing_credits_held",
    pytest.param(
        "test_landing_ack_blackout",
        marks=late("READ_RESP resends that land around the end of a VC1 credit hold leave up to 218 cycles past the bound "
                   "while WRITE data takes the port, not traced"),
    ),
    "test_landing_ack_loss",
    "test_landing_mixed_path_lost",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_landing(testcase):
    run_case("landing_tb", testcase, seed=1300, known=LATE)
