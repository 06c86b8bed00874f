import fcntl
import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from env.sim import (  # noqa: E402
    BUILD,
    BUILD_ARGS,
    ROOT,
    RTL,
    KnownFailure,
    coverage_plusargs,
    failure_text,
    filelist,
    run_plusargs,
    with_checkers,
)

HERE = Path(__file__).resolve().parent
BUILD_DIR = BUILD / "recov" / "top"
TOPLEVEL = "kh_tb_top"

TESTS = [
    "test_recovery",
    "test_recovery_sustained",
    "test_late_ack_duplicate",
    "test_fault_mid_packet",
    "test_prot_with_siblings",
    "test_path_fails_loaded",
    "test_mailbox_retry_stop",
    "test_prot_stops_message",
]


def build():
    """Build the two-NIC top once per pytest run. Workers wait on the lock, then reuse it."""
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    run_id = os.environ.get("PYTEST_XDIST_TESTRUNUID", f"pid{os.getpid()}")
    stamp = BUILD_DIR / "run.stamp"
    with open(BUILD_DIR.parent / "top.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and stamp.read_text() == run_id and (BUILD_DIR / TOPLEVEL).exists():
            runner._build_command = lambda: []
        runner.build(
            sources=with_checkers(filelist("kh_nic_small.f") + [HERE / "kh_tb_top.sv"]),
            includes=[str(RTL / "pkg")],
            hdl_toplevel=TOPLEVEL,
            build_args=BUILD_ARGS,
            build_dir=BUILD_DIR,
            timescale=("1ns", "1ps"),
        )
        stamp.write_text(run_id)
    return runner


def run_case(module, testcase, seed, known=None):
    """Run one cocotb test. A failure whose text contains known (a text or a tuple of texts) raises
    KnownFailure, any other fails."""
    runner = build()
    results = BUILD_DIR / f"{module}_{testcase}_results.xml"
    results.unlink(missing_ok=True)
    try:
        runner.test(
            hdl_toplevel=TOPLEVEL,
            test_module=module,
            test_dir=HERE,
            build_dir=BUILD_DIR,
            seed=seed,
            testcase=testcase,
            plusargs=run_plusargs(f"recov-{module}-{testcase or 'all'}")
            + coverage_plusargs(f"recov-{module}-{testcase or 'all'}"),
            results_xml=str(results),
            extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(HERE), os.environ.get("PYTHONPATH", "")])},
        )
    except SystemExit:
        # The runner exits on a failed test; the results file tells which failure it was
        pass
    total, failed = get_results(results)
    assert total > 0, f"{module}: no test ran"
    texts = (known,) if isinstance(known, str) else tuple(known or ())
    found = [text for text in texts if text in failure_text(results)] if failed else []
    if found:
        raise KnownFailure(f"{module}: {testcase} failed with: {found[0]}")
    assert failed == 0, f"{module}: {testcase} failed"


@pytest.mark.parametrize("testcase", TESTS)
def test_recovery(testcase):
    run_case("recovery_tb", testcase, seed=700)
