import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402


def test_both_vcs_out_of_credit():
    run_case("credit_tb", "test_both_vcs_out_of_credit", seed=1100)
