"""A kh_fmt run whose failure on a reported text raises the suite's KnownFailure."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "top"))

from env.sim import BUILD, run  # noqa: E402
from test_recovery import KnownFailure, failure_text  # noqa: E402


def run_known(known, build_name, module, **args):
    """Run one cocotb module. A failure whose text contains known raises KnownFailure, any other fails."""
    results = BUILD / build_name / f"{module}_results.xml"
    results.unlink(missing_ok=True)
    try:
        run(build_name=build_name, module=module, **args)
    except (SystemExit, AssertionError):
        if results.exists() and known in failure_text(results):
            raise KnownFailure(f"{module} failed with: {known}") from None
        raise
