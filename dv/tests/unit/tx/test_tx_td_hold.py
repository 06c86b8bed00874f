"""kh_tx teardown hold case on the small build."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_tx import run_small  # noqa: E402


def test_tx_td_hold():
    run_small("tx_td_hold_cases", seed=61)
