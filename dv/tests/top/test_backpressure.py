import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import KnownFailure, run_case  # noqa: E402

# With B responses held at both nodes, a WRITE resend leaves 177 cycles after
# the last beat of its source read, 31 cycles past the resend bound, while VC0
# carries nothing else
RESEND_LATE = "resend late"


TESTS = [
    "test_mailbox_hold_drop",
    "test_b_hold_ack_burst",
    pytest.param(
        "test_b_hold_reads_both_ways",
        marks=pytest.mark.xfail(
            raises=KnownFailure,
            strict=True,
            reason="a WRITE resend waits behind READ_RESP resends without VC1 room in the kh_tx resend queue "
            "while B responses are held",
        ),
    ),
]

KNOWN = {"test_b_hold_reads_both_ways": RESEND_LATE}


@pytest.mark.parametrize("testcase", TESTS)
def test_backpressure(testcase):
    run_case("backpressure_tb", testcase, seed=900, known=KNOWN.get(testcase))
