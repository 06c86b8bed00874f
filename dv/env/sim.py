"""Build and run one cocotb test module on Verilator."""

import ast
import fcntl
import hashlib
import os
import re
import xml.etree.ElementTree as ET
import zlib
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
# Mutant runs point KH_RTL at a mutated copy of rtl/
RTL = Path(os.environ.get("KH_RTL", ROOT / "rtl"))
BUILD = Path(os.environ.get("KH_BUILD", ROOT / "build"))

# Shared assertion and warning settings for every testbench build
BUILD_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-WIDTHTRUNC",
    "-Wno-WIDTHEXPAND",
    "-Wno-UNUSEDSIGNAL",
    "-Wno-UNUSEDPARAM",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-O2",
]

# COVERAGE
# Line, branch and cover-point counters when KH_COVERAGE=1. Mutant runs point
# KH_RTL at a copy of rtl/ and never collect coverage.
COVERAGE = os.environ.get("KH_COVERAGE") == "1" and "KH_RTL" not in os.environ
COVERAGE_DIR = BUILD / "coverage" / "dat"
if COVERAGE:
    BUILD_ARGS += ["--coverage-line", "--coverage-user"]


def coverage_plusargs(name):
    """Return the plusarg that sends this run's counts to its own .dat file, or none."""
    if not COVERAGE:
        return []
    COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
    test = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0]
    stem = "-".join(part for part in (name, test) if part)
    stem = "".join(c if c.isalnum() or c in "-_." else "_" for c in stem)
    if len(stem) > 120:
        stem = stem[:100] + hashlib.sha1(stem.encode()).hexdigest()[:12]
    return [f"+verilator+coverage+file+{COVERAGE_DIR / f'{stem}-{os.getpid()}.dat'}"]


# RANDOM INITIAL STATE AND ECC CHECK
# Every run starts its flops and arrays from values drawn by Verilator, with a
# seed taken from the pytest node ID, so a rerun of one test sees the same
# start. KH_INIT_SEED overrides it to try another start.
def init_seed(name=""):
    """Return the seed of this run's initial values, from KH_INIT_SEED or the pytest node ID."""
    if os.environ.get("KH_INIT_SEED"):
        return int(os.environ["KH_INIT_SEED"])
    test = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0] or name
    # Verilator takes seed 0 as a request for a random seed
    return zlib.crc32(test.encode()) % 0x7FFF_FFFF + 1


def ecc_quiet():
    """True unless the pytest test carries the injects_ecc mark (see conftest.py)."""
    return not os.environ.get("KH_INJECTS_ECC")


def ecc_injecting():
    """The cocotb tests that the injects_ecc mark names, empty when it names none."""
    marked = os.environ.get("KH_INJECTS_ECC", "")
    return [] if marked in ("", "*") else marked.split(",")


def cocotb_tests(path):
    """Names of the cocotb tests in a test module, in file order."""
    names = []
    for node in ast.parse(Path(path).read_text()).body:
        if not isinstance(node, (ast.FunctionDef, ast.AsyncFunctionDef)):
            continue
        for decorator in node.decorator_list:
            target = decorator.func if isinstance(decorator, ast.Call) else decorator
            if isinstance(target, ast.Attribute) and target.attr == "test":
                names.append(node.name)
                break
    return names


def name_filter(names):
    """COCOTB_TEST_FILTER for exactly these tests, with their parametrized variants."""
    return r"\.(" + "|".join(re.escape(name) for name in names) + r")(/.*)?$"


def run_plusargs(name="", seed=None, quiet=None):
    """Return the plusargs of random initial values and, for a run without injected errors, of the ECC check."""
    seed = init_seed(name) if seed is None else seed
    print(f"initial state seed {seed}")
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if ecc_quiet() if quiet is None else quiet:
        plusargs.append("+kh_ecc_quiet")
    return plusargs


# Bound checkers and cover points, added to every build. A bind to a module
# that the build does not contain is ignored.
CHECKERS = sorted((ROOT / "dv" / "bind").glob("*.sv"))


def with_checkers(sources):
    """Return the sources with the bound checkers appended."""
    return [str(s) for s in sources] + [str(c) for c in CHECKERS]


class KnownFailure(AssertionError):
    """A test failed with exactly the message of a design failure already reported."""


def failure_text(path):
    """Failure messages and texts of a cocotb results file."""
    messages = []
    for failure in ET.parse(path).getroot().iter("failure"):
        messages.append((failure.get("message") or "") + (failure.text or ""))
    return "\n".join(messages)


class BuildError(RuntimeError):
    """The design did not compile, which is never a test result."""


def filelist(name):
    """Return the sources named by a .f file under rtl/, nested lists expanded."""
    out = []
    path = RTL / name
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line or line.startswith("+") or line.startswith("-G"):
            continue
        if line.startswith("-F") or line.startswith("-f"):
            out += filelist(str((path.parent / line.split(None, 1)[1]).relative_to(RTL)))
            continue
        out.append(str((path.parent / line).resolve()))
    return out


def run(
    toplevel,
    sources,
    module,
    test_dir,
    build_name,
    parameters=None,
    seed=1,
    testcase=None,
    extra_args=(),
    waves=False,
    plusargs=(),
    init=None,
):
    """Compile sources with Verilator into build/<build_name>, run a cocotb module, check results."""
    build_dir = BUILD / build_name
    runner = get_runner("verilator")
    # Tests that share a build folder run in parallel under xdist, so one
    # builds while the others wait, then find it up to date
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f".{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            runner.build(
                sources=with_checkers(sources),
                includes=[str(RTL / "pkg")],
                hdl_toplevel=toplevel,
                parameters=parameters or {},
                build_args=BUILD_ARGS + list(extra_args),
                build_dir=build_dir,
                waves=waves,
                timescale=("1ns", "1ps"),
            )
        except Exception as error:
            raise BuildError(f"{build_name}: build failed") from error
    # A test marked with the names of its injecting cocotb tests runs the
    # others first in a run of their own with the ECC check on
    wanted = testcase.split(",") if isinstance(testcase, str) else testcase
    groups = [(wanted, ecc_quiet())]
    injecting = ecc_injecting()
    if injecting:
        names = cocotb_tests(Path(test_dir) / f"{module}.py")
        missing = set(injecting) - set(names)
        assert not missing, f"{module} has no cocotb test {', '.join(sorted(missing))}"
        names = [name for name in names if not wanted or name in wanted]
        groups = [
            ([name for name in names if name not in injecting], True),
            ([name for name in names if name in injecting], False),
        ]
    for tests, quiet in groups:
        if tests is not None and not tests:
            continue
        label = f"{module}-{'quiet' if quiet else 'ecc'}" if injecting else module
        name = f"{build_name}-{label}-{testcase or 'all'}"
        results = runner.test(
            hdl_toplevel=toplevel,
            test_module=module,
            test_dir=Path(test_dir),
            build_dir=build_dir,
            seed=seed,
            test_filter=None if tests is None else name_filter(tests),
            waves=waves,
            plusargs=list(plusargs) + run_plusargs(name, init, quiet) + coverage_plusargs(name),
            results_xml=str(build_dir / f"{label}_results.xml"),
            extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(test_dir), os.environ.get("PYTHONPATH", "")])},
        )
        # A run that executed no test is a failure, never a pass
        total, failed = get_results(results)
        assert total > 0, f"{module}: no test ran"
        assert failed == 0, f"{module}: {failed} of {total} tests failed"
