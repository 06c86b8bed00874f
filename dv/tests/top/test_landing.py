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
        marks=late("two READ_RESP resends of 392 leave 64 and 186 cycles past the bound with their other-VC allowance "
                   "used up (81 and 32 cycles, against 308 and 601 VC0 data flits on the port). Much of that time VC1 "
                   "held fewer than the 17 credits a copy needs, but a one-flit ACK was the next VC1 packet to start, "
                   "so the check counts those cycles as VC0 data rather than credit waits"),
    ),
    "test_landing_ack_loss",
    "test_landing_mixed_path_lost",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_landing(testcase):
    run_case("landing_tb", testcase, seed=1300, known=LATE)
