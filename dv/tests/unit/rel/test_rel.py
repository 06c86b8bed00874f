"""Unit tests of kh_rel on the small build."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import RTL, filelist, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [RTL / "pkg" / "kh_pkg.sv"] + filelist("common.f") + filelist("rel.f")
SMALL = {"NUM_VI": 32, "NUM_TRACK": 128, "NUM_MSG": 32, "NUM_SERVED": 16}


def test_rel():
    run(
        toplevel="kh_rel",
        sources=SOURCES,
        module="tb_rel",
        test_dir=HERE,
        build_name="rel2/rel",
        parameters=SMALL,
        seed=2024,
    )


@pytest.mark.xfail(strict=True, reason="events of one message issue 4 cycles apart, so a burst "
                   "of its ACKs overflows the 8-entry answer queue")
def test_rel_ack_burst():
    run(
        toplevel="kh_rel",
        sources=SOURCES,
        module="tb_rel",
        test_dir=HERE,
        build_name="rel2/rel_burst",
        parameters=SMALL,
        seed=2024,
        testcase="same_message_ack_burst",
        plusargs=["+ack_burst"],
    )
