"""Unit test of kh_host_if in the small build."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, filelist, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SMALL = {"NUM_VI": 32, "NUM_TRACK": 128, "NUM_PATH": 4, "NUM_DEDUP": 512}


@pytest.mark.injects_ecc("test_context_ecc")
def test_host_if():
    run(
        toplevel="tb_host_if",
        sources=[RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f")
        + sorted((RTL / "host_if").glob("*.sv")) + [HERE / "tb_host_if.sv"],
        module="tb_host_if",
        test_dir=HERE,
        build_name="hostif/host_if",
        parameters=SMALL,
        seed=2024,
    )
