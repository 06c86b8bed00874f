import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402


def test_vc1_answers():
    run_case("vc1_answers_tb", "test_answers_behind_stalled_reads", seed=1600)
