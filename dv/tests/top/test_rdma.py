import fcntl
import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from env.sim import BUILD, BUILD_ARGS, ROOT, RTL, coverage_plusargs, filelist, run_plusargs, with_checkers  # noqa: E402

HERE = Path(__file__).resolve().parent
BUILD_DIR = BUILD / "rdmav" / "top"
TOPLEVEL = "kh_tb_top"

sys.path.insert(0, str(HERE))

from test_recovery import KnownFailure, failure_text  # noqa: E402


TESTS = [
    "test_write_sizes",
    "test_read_sizes",
    "test_both_ways_many_vis",
    "test_one_mib",
    "test_overlap",
    "test_zero_and_bad",
    "test_cq_wrap",
    "test_remote_fault_transient",
    "test_remote_fault_permanent",
    "test_pdid_mismatch",
    "test_read_owner_disabled",
]


def build():
    """Build the two-NIC top once. Workers and the other RDMA file wait on the lock, then find it up to date."""
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    with open(BUILD_DIR.parent / "top.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=with_checkers(filelist("kh_nic_small.f") + [HERE / "kh_tb_top.sv"]),
            includes=[str(RTL / "pkg")],
            hdl_toplevel=TOPLEVEL,
            build_args=BUILD_ARGS,
            build_dir=BUILD_DIR,
            timescale=("1ns", "1ps"),
        )
    return runner


def run_case(module, testcase, seed, known=None):
    """Run one cocotb test. A failure whose text contains known raises KnownFailure, any other fails."""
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
            plusargs=run_plusargs(f"rdmav-{module}-{testcase or 'all'}")
            + coverage_plusargs(f"rdmav-{module}-{testcase or 'all'}"),
            results_xml=str(results),
            extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(HERE), os.environ.get("PYTHONPATH", "")])},
        )
    except SystemExit:
        # The runner exits on a failed test; the results file tells which failure it was
        pass
    total, failed = get_results(results)
    assert total > 0, f"{module}: no test ran"
    if failed and known is not None and known in failure_text(results):
        raise KnownFailure(f"{module}: {testcase} failed with: {known}")
    assert failed == 0, f"{module}: {testcase} failed"


@pytest.mark.parametrize("testcase", TESTS)
def test_rdma(testcase):
    run_case("rdma_tb", testcase, seed=400)
