import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results

sys.path.insert(0, str(Path(__file__).resolve().parent))

from env.sim import ROOT, coverage_plusargs, failure_text, name_filter, run_plusargs  # noqa: E402
from test_recovery import BUILD_DIR, HERE, TOPLEVEL, build  # noqa: E402

KINDS = ["w_beat", "aw", "ar", "flit", "credit"]


def run_variants(module, name, seed):
    """Run one cocotb test with every parametrized variant of it, on the shared two-NIC build."""
    runner = build()
    results = BUILD_DIR / f"{module}_{name}_results.xml"
    results.unlink(missing_ok=True)
    try:
        runner.test(
            hdl_toplevel=TOPLEVEL,
            test_module=module,
            test_dir=HERE,
            build_dir=BUILD_DIR,
            seed=seed,
            test_filter=name_filter([name]),
            plusargs=run_plusargs(f"recov-{module}-{name}") + coverage_plusargs(f"recov-{module}-{name}"),
            results_xml=str(results),
            extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(HERE), os.environ.get("PYTHONPATH", "")])},
        )
    except SystemExit:
        pass
    total, failed = get_results(results)
    assert total > 0, f"{module}: no test ran"
    assert failed == 0, f"{module}: {failed} of {total} variants of {name} failed\n{failure_text(results)}"


@pytest.mark.parametrize("kind", KINDS)
def test_reset_fall(kind):
    run_variants("reset_fall_tb", f"test_reset_fall_{kind}", seed=1400)
