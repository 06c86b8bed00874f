import fcntl
import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from env.sim import BUILD, BUILD_ARGS, ROOT, RTL, filelist, with_checkers  # noqa: E402

HERE = Path(__file__).resolve().parent
BUILD_DIR = BUILD / "rdmav" / "top"
TOPLEVEL = "kh_tb_top"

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


def run_case(module, testcase, seed):
    runner = build()
    results = runner.test(
        hdl_toplevel=TOPLEVEL,
        test_module=module,
        test_dir=HERE,
        build_dir=BUILD_DIR,
        seed=seed,
        testcase=testcase,
        results_xml=str(BUILD_DIR / f"{module}_{testcase}_results.xml"),
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(HERE), os.environ.get("PYTHONPATH", "")])},
    )
    total, failed = get_results(results)
    assert total > 0, f"{module}: no test ran"
    assert failed == 0, f"{module}: {testcase} failed"


@pytest.mark.parametrize("testcase", TESTS)
def test_rdma(testcase):
    run_case("rdma_tb", testcase, seed=400)
