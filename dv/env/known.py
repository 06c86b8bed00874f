"""A unit run whose failure on a reported text raises the suite's KnownFailure."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests" / "top"))

from env.sim import BUILD, run  # noqa: E402
from test_recovery import KnownFailure, failure_text  # noqa: E402

__all__ = ["KnownFailure", "run_known"]


def run_known(known, build_name, module, **args):
    """Run one cocotb module. A failure whose text contains known raises KnownFailure, any other fails."""
    build_dir = BUILD / build_name
    for old in build_dir.glob(f"{module}*_results.xml"):
        old.unlink()
    try:
        run(build_name=build_name, module=module, **args)
    except (SystemExit, AssertionError):
        if any(known in failure_text(path) for path in build_dir.glob(f"{module}*_results.xml")):
            raise KnownFailure(f"{module} failed with: {known}") from None
        raise
