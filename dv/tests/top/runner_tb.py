import fcntl
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from env.sim import BUILD, BUILD_ARGS, ROOT, RTL, coverage_plusargs, filelist, run_plusargs, with_checkers  # noqa: E402

HERE = Path(__file__).resolve().parent
BUILD_DIR = BUILD / "model" / "top"
TOPLEVEL = "kh_tb_top"


def sources():
    return filelist("kh_nic_small.f") + [HERE / "kh_tb_top.sv"]


def build():
    """Build the two-NIC top once per pytest run. Parallel workers wait on the lock and reuse the build."""
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    run_id = os.environ.get("PYTEST_XDIST_TESTRUNUID", f"pid{os.getpid()}")
    stamp = BUILD_DIR / "run.stamp"
    with open(BUILD_DIR.parent / "top.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        # Sources that change during a run are picked up by the next run, so every test sees one build
        if stamp.exists() and stamp.read_text() == run_id and (BUILD_DIR / TOPLEVEL).exists():
            runner._build_command = lambda: []
        runner.build(
            sources=with_checkers(sources()),
            includes=[str(RTL / "pkg")],
            hdl_toplevel=TOPLEVEL,
            build_args=BUILD_ARGS,
            build_dir=BUILD_DIR,
            timescale=("1ns", "1ps"),
        )
        stamp.write_text(run_id)
    return runner


def run_top(module, seed, testcase=None):
    """Run one cocotb module of top-level tests on the shared build."""
    runner = build()
    results = runner.test(
        hdl_toplevel=TOPLEVEL,
        test_module=module,
        test_dir=HERE,
        build_dir=BUILD_DIR,
        seed=seed,
        testcase=testcase,
        plusargs=run_plusargs(f"top-{module}-{testcase or 'all'}")
        + coverage_plusargs(f"top-{module}-{testcase or 'all'}"),
        results_xml=str(BUILD_DIR / f"{module}_{testcase or 'all'}_results.xml"),
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(HERE), os.environ.get("PYTHONPATH", "")])},
    )
    total, failed = get_results(results)
    assert total > 0, f"{module}: no test ran"
    assert failed == 0, f"{module}: {failed} of {total} tests failed"
