import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

TESTS = [
    pytest.param("test_ecc_single"),
    pytest.param("test_ecc_single_rel"),
    pytest.param("test_ecc_double_context"),
    pytest.param("test_ecc_double_cq"),
    pytest.param("test_ecc_double_tables"),
    pytest.param("test_ecc_double_rel"),
    pytest.param("test_ecc_command"),
    pytest.param("test_ecc_served"),
    pytest.param("test_ecc_single_rel_live"),
    pytest.param("test_ecc_double_rel_live"),
    pytest.param("test_ecc_single_rel_words"),
    pytest.param("test_ecc_double_rel_words"),
    pytest.param("test_ecc_path_not_charged"),
    pytest.param("test_ecc_served_reuse"),
    pytest.param("test_ecc_double_copies"),
    pytest.param("test_ecc_drain_hold"),
]


@pytest.mark.injects_ecc
@pytest.mark.parametrize("testcase", TESTS)
def test_ecc(testcase):
    run_case("ecc_tb", testcase, seed=900)
