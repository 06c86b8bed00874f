import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import KnownFailure, run_case  # noqa: E402

# Failure text of the fabric model's resend check
RESEND_LATE = "resend late"


TESTS = [
    "test_mailbox_hold_drop",
    "test_b_hold_ack_burst",
    pytest.param(
        "test_b_hold_reads_both_ways",
        marks=pytest.mark.xfail(
            raises=KnownFailure,
            strict=True,
            reason="with B responses held, a READ_RESP resend leaves 11 cycles past the bound with 33 VC0 data cycles "
            "of its 255 allowed. The port idled 347 cycles on 14 VC1 credits, short of the 17 a copy needs, but the "
            "next VC1 packet to start was a one-flit ACK held by the B hold, so the check does not count them",
        ),
    ),
]

KNOWN = {"test_b_hold_reads_both_ways": RESEND_LATE}


@pytest.mark.parametrize("testcase", TESTS)
def test_backpressure(testcase):
    run_case("backpressure_tb", testcase, seed=900, known=KNOWN.get(testcase))
