import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_recovery import run_case  # noqa: E402

REL_NOT_CORRECTED = "a single-bit error in a kh_rel free list word is not counted in ECC_CORRECTED"
REL_NOT_COUNTED = "a double-bit error in a kh_rel free list word is not counted in ECC_UNCORRECTED"

TESTS = [
    pytest.param("test_ecc_single"),
    pytest.param("test_ecc_single_rel", marks=pytest.mark.xfail(strict=False, reason=REL_NOT_CORRECTED)),
    pytest.param("test_ecc_double_context"),
    pytest.param("test_ecc_double_cq"),
    pytest.param("test_ecc_double_tables"),
    pytest.param("test_ecc_double_rel", marks=pytest.mark.xfail(strict=False, reason=REL_NOT_COUNTED)),
]


@pytest.mark.parametrize("testcase", TESTS)
def test_ecc(testcase):
    run_case("ecc_tb", testcase, seed=900)
