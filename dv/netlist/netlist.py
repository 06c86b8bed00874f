"""Sources of the kh_nic gate netlist at the layout sizes for Icarus."""

import os
import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
BUILD = Path(os.environ.get("KH_BUILD", ROOT / "build"))
NETLIST = BUILD / "syn" / "layout" / "results" / "asap7" / "kh_nic_layout" / "base" / "1_2_yosys.v"
OUT_DIR = BUILD / "netlist"

LAYOUT_LIST = RTL / "kh_nic_layout.f"
TOP_PARAMETERS = ("NUM_VI", "NUM_TRACK", "NUM_PATH", "NUM_DEDUP", "NUM_MSG", "NUM_RCHUNK", "NUM_SERVED")
MACRO_MODELS = sorted((RTL / "common" / "asap7_macros").glob("fakeregfile_*.sv"))


class NetlistError(RuntimeError):
    """A missing tool, netlist or model, which is never a test result."""


def layout_sizes():
    """The top's parameters from the -G lines of the layout file list, as a dict of ints."""
    sizes = {}
    for line in LAYOUT_LIST.read_text().splitlines():
        match = re.fullmatch(r"\s*-G(\w+)=(\d+)\s*", line)
        if match and match.group(1) in TOP_PARAMETERS:
            sizes[match.group(1)] = int(match.group(2))
    missing = set(TOP_PARAMETERS) - set(sizes)
    if missing:
        raise NetlistError(f"{LAYOUT_LIST} does not set {', '.join(sorted(missing))}")
    return sizes


def cell_models():
    """The platform's RVT cell models and its empty physical cells, read where they lie."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise NetlistError("FLOW_HOME is not set")
    stdcell = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(stdcell.glob("*RVT*.v")) + [stdcell / "empty.v"]
    if len(models) < 2 or not all(model.is_file() for model in models):
        raise NetlistError(f"ASAP7 cell models not found in {stdcell}")
    return models


def parameterized_netlist():
    """Copy the netlist with the top's size parameters added, so the testbench top can pass them.

    A size other than the layout one stops elaboration, because the gates were
    built for the layout sizes alone.
    """
    if not NETLIST.is_file():
        raise NetlistError(f"{NETLIST} not found: run make synth SYN_BUILD=layout")
    sizes = layout_sizes()
    text = NETLIST.read_text()

    header = re.search(r"^module kh_nic\((.*?)\);", text, re.M | re.S)
    if not header:
        raise NetlistError("no kh_nic module in the netlist")
    parameters = ", ".join(f"parameter int unsigned {name} = {value}" for name, value in sizes.items())
    mismatch = " || ".join(f"{name} != {value}" for name, value in sizes.items())
    check = (
        f"\n  if ({mismatch}) begin : g_size_check\n"
        '    initial $fatal(1, "kh_nic netlist: sizes differ from the layout set");\n'
        "  end\n"
    )
    text = text[: header.start()] + f"module kh_nic #({parameters}) ({header.group(1)});" + check + text[header.end() :]

    OUT_DIR.mkdir(parents=True, exist_ok=True)
    out = OUT_DIR / "kh_nic_netlist.v"
    out.write_text(text)
    return out


def sources():
    """Netlist, cell models and macro models, in compile order."""
    if not MACRO_MODELS:
        raise NetlistError("no fakeregfile models under rtl/common/asap7_macros")
    return [parameterized_netlist()] + cell_models() + MACRO_MODELS
