"""kh_rel teardown cases with launches still held by their launcher, on the small build."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_rel import run_module  # noqa: E402


def test_rel_td_hold():
    run_module("tb_rel_td_hold")
