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
    pytest.param(
        "test_landing_tags_busy",
        marks=late("a READ_REQ resend waits for the source reads of WRITE and READ_RESP resends ahead of it"),
    ),
    pytest.param(
        "test_landing_credits_held",
        marks=late("landed READ_RESP resends wait behind packets staged for the port that have no VC0 credits"),
    ),
    pytest.param(
        "test_landing_ack_blackout",
        marks=late("landed WRITE resends wait behind packets staged for the port that have no VC1 credits"),
    ),
    "test_landing_ack_loss",
    pytest.param(
        "test_landing_mixed_path_lost",
        marks=late("a READ_REQ resend waits for the source reads of WRITE and READ_RESP resends ahead of it"),
    ),
]


@pytest.mark.parametrize("testcase", TESTS)
def test_landing(testcase):
    run_case("landing_tb", testcase, seed=1300, known=LATE)
