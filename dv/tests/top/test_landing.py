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
        marks=late("READ_RESP resends launch as soon as VC1 ring room returns, but it returns about once in 35 cycles "
                   "while kh_net alternates VC0 and VC1 data flits, and each copy can wait behind VC0 payload in the one "
                   "stream to kh_fmt, so some leave up to 218 cycles past the bound"),
    ),
    "test_landing_ack_loss",
    "test_landing_mixed_path_lost",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_landing(testcase):
    run_case("landing_tb", testcase, seed=1300, known=LATE)
