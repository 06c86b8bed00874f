import shutil
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TOP_DIR = ROOT / "dv" / "tests" / "top"

# The simulator's Python path is this process's path
for path in (TOP_DIR, ROOT / "dv" / "model", ROOT / "dv", HERE):
    sys.path.insert(0, str(path))

from netlist import BUILD, OUT_DIR, RTL, layout_sizes, sources  # noqa: E402

TOPLEVEL = "kh_tb_top"


def test_netlist_traffic():
    assert shutil.which("iverilog"), "iverilog not on PATH"
    build_dir = BUILD / "netlist" / "top"
    runner = get_runner("icarus")
    runner.build(
        sources=[str(RTL / "pkg" / "kh_pkg.sv")] + [str(s) for s in sources()] + [str(TOP_DIR / "kh_tb_top.sv")],
        hdl_toplevel=TOPLEVEL,
        parameters=layout_sizes(),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
    )
    results = runner.test(
        hdl_toplevel=TOPLEVEL,
        test_module="netlist_tb",
        test_dir=HERE,
        build_dir=build_dir,
        seed=901,
        results_xml=str(OUT_DIR / "netlist_tb_results.xml"),
    )
    total, failed = get_results(results)
    assert total > 0, "netlist_tb: no test ran"
    assert failed == 0, f"netlist_tb: {failed} of {total} tests failed"
