import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))


def pytest_configure(config):
    config.addinivalue_line(
        "markers",
        "injects_ecc(*names): the test flips bits in SECDED RAMs, in the cocotb tests named or in all of them",
    )


@pytest.fixture(autouse=True)
def ecc_injection(request, monkeypatch):
    """Tell the runner which cocotb tests may see ECC reports."""
    mark = request.node.get_closest_marker("injects_ecc")
    if mark is None:
        monkeypatch.delenv("KH_INJECTS_ECC", raising=False)
    else:
        monkeypatch.setenv("KH_INJECTS_ECC", ",".join(mark.args) or "*")
