import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import KnownFailure, run_case  # noqa: E402

# With B responses held at both nodes, a WRITE resend leaves 177 cycles after
# the last beat of its source read, 31 cycles past the resend bound, while VC0
# carries nothing else
RESEND_LATE = "resend late"


# Known failure from random initial state: the kh_rel message record RAM is
# written out of range at the first clock edge in reset, so the run stops at time 0
REL_RAM_IN_RESET = pytest.mark.xfail(
    strict=True,
    reason="the kh_rel message record RAM is written out of range at the first clock edge in reset",
)

TESTS = [
    pytest.param("test_mailbox_hold_drop", marks=REL_RAM_IN_RESET),
    "test_b_hold_ack_burst",
    pytest.param(
        "test_b_hold_reads_both_ways",
        marks=pytest.mark.xfail(
            raises=KnownFailure,
            strict=True,
            reason="a WRITE resend leaves past the resend bound while B responses are held",
        ),
    ),
]

KNOWN = {"test_b_hold_reads_both_ways": RESEND_LATE}


@pytest.mark.parametrize("testcase", TESTS)
def test_backpressure(testcase):
    run_case("backpressure_tb", testcase, seed=900, known=KNOWN.get(testcase))
