#!/usr/bin/env python3
"""Run kh_reset_x_tb on the kh_nic gate netlist in Icarus."""

import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from netlist import OUT_DIR, RTL, NetlistError, sources  # noqa: E402


def main():
    if not shutil.which("iverilog") or not shutil.which("vvp"):
        print("reset_x: FAIL: iverilog or vvp not on PATH")
        return 1
    try:
        files = [RTL / "pkg" / "kh_pkg.sv"] + sources() + [HERE / "kh_reset_x_tb.sv"]
    except NetlistError as error:
        print(f"reset_x: FAIL: {error}")
        return 1

    image = OUT_DIR / "kh_reset_x_tb.vvp"
    log = OUT_DIR / "reset_x.log"
    # The cell models' edge-sensitive ifnone paths are only timing, which this run does not use
    compile_cmd = ["iverilog", "-g2012", "-s", "kh_reset_x_tb", "-o", str(image)] + [str(f) for f in files]
    compiled = subprocess.run(compile_cmd, capture_output=True, text=True)
    if compiled.returncode != 0:
        print(compiled.stdout + compiled.stderr)
        print("reset_x: FAIL: iverilog did not compile the bench")
        return 1

    run = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True, timeout=3600)
    log.write_text(run.stdout + run.stderr)
    print(run.stdout, end="")
    passed = run.returncode == 0 and any(line.startswith("PASS:") for line in run.stdout.splitlines())
    print(f"reset_x: {'PASS' if passed else 'FAIL'} (log {log})")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
