import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_rdma import run_case  # noqa: E402

TESTS = [
    "test_goodput_one_way",
    "test_goodput_both_ways",
    "test_rx_latency",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_goodput(testcase):
    run_case("goodput_tb", testcase, seed=500)
