import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import KnownFailure, run_case  # noqa: E402

# A WRITE resend due with three others leaves 199 cycles after the last beat
# of its source read, while 310 VC0 flits of new packets and resends pass it,
# 18 cycles past the resend bound and its 64 staged flits
RESEND_LATE = "resend late"


def test_both_vcs_out_of_credit():
    run_case("credit_tb", "test_both_vcs_out_of_credit", seed=1100, known=RESEND_LATE)
