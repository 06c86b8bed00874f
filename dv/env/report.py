"""Measured figures, collected from every test into one file that make test prints."""

import os
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FIGURES = Path(os.environ.get("KH_BUILD", ROOT / "build")) / "results" / "figures.txt"


def figure(log, line):
    """Log a measured figure and keep it for the end of the run."""
    log.info("%s", line)
    FIGURES.parent.mkdir(parents=True, exist_ok=True)
    with FIGURES.open("a") as handle:
        handle.write(line + "\n")
