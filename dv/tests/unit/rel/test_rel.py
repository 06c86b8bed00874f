"""Unit tests of kh_rel on the small build."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, filelist, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + filelist("rel.f")
SMALL = {"NUM_VI": 32, "NUM_TRACK": 128, "NUM_MSG": 32, "NUM_SERVED": 16}


def run_module(module):
    run(
        toplevel="kh_rel",
        sources=SOURCES,
        module=module,
        test_dir=HERE,
        build_name="relrx/rel",
        parameters=SMALL,
        seed=2024,
    )


def test_rel():
    run_module("tb_rel")


def test_rel_cases():
    run_module("tb_rel_cases")


def test_rel_ecc():
    run_module("tb_rel_ecc")


def test_rel_race():
    run_module("tb_rel_race")
