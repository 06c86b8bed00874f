"""Unit tests of kh_rel on the small build."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, filelist, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + filelist("rel.f")
# The cocotb tests of tb_rel_ecc that flip bits
REL_ECC_INJECTING = (
    "count_ecc_single",
    "count_ecc_double",
    "count_ecc_teardown_copy",
    "track_ecc_single",
    "track_ecc_double",
    "track_ecc_resend",
    "drain_ecc_resend_late",
    "drain_ecc_double",
    "msg_ecc_double",
    "track_ecc_ownerless",
    "msg_ecc_dead",
    "depart_path_ecc_single",
    "depart_path_ecc_double",
    "msg_ecc_owed",
    "msg_ecc_dead_full",
    "src_fault_ecc",
    "free_ecc_single",
    "free_ecc_double",
    "next_ecc_single",
    "next_ecc_double",
    "next_ecc_full_load",
)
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


@pytest.mark.injects_ecc(*REL_ECC_INJECTING)
def test_rel_ecc():
    run_module("tb_rel_ecc")


def test_rel_race():
    run_module("tb_rel_race")


@pytest.mark.injects_ecc("track_ecc_resend_unsent", "next_ecc_rescue_blocked")
def test_rel_corner():
    run_module("tb_rel_corner")


@pytest.mark.injects_ecc("ecc_burst_corrected", "ecc_burst_uncorrected")
def test_rel_ecc_burst():
    run_module("tb_rel_ecc_burst")


@pytest.mark.injects_ecc("park_ecc_double")
def test_rel_cap():
    run_module("tb_rel_cap")


def test_rel_cap_answer_stream():
    run_module("tb_rel_cap_load")
