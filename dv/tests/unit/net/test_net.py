"""kh_net unit tests on Verilator, small and large path counts."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, filelist, run  # noqa: E402

HERE = Path(__file__).resolve().parent


@pytest.mark.parametrize("num_path", [4, 16])
def test_net(num_path, monkeypatch):
    monkeypatch.setenv("KH_NUM_PATH", str(num_path))
    run(
        toplevel="kh_net",
        sources=[RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + [RTL / "net" / "kh_net_vc1_ingress.sv", RTL / "net" / "kh_net.sv"],
        module="net_cases",
        test_dir=HERE,
        build_name=f"nettx/net_{num_path}",
        parameters={"NUM_PATH": num_path},
        seed=4242,
    )
