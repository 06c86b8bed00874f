import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402


def test_resend_vc():
    run_case("resend_vc_tb", "test_vc1_resend_vc0_held", seed=1700)
