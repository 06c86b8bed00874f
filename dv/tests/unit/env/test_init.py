import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env.sim import BUILD, RTL, run  # noqa: E402

HERE = Path(__file__).resolve().parent
DEPTH = 32


def read_unwritten(seed):
    dump = BUILD / "venv" / f"init_{seed}.json"
    dump.unlink(missing_ok=True)
    run(
        toplevel="kh_ram_1r1w",
        sources=[RTL / "common" / "kh_ram_1r1w.sv"],
        module="init_selftest",
        test_dir=HERE,
        build_name="venv/ram_init",
        parameters={"DEPTH": DEPTH, "WIDTH": 64},
        plusargs=[f"+init_dump={dump}"],
        init=seed,
    )
    return json.loads(dump.read_text())


def test_initial_state_follows_seed():
    first = read_unwritten(11)
    again = read_unwritten(11)
    other = read_unwritten(12)
    assert len(first) == DEPTH + 1
    values = set(first.values())

    # Verilator draws one value per variable from the seed and the variable's
    # name, so every word of the array holds the same value, and the read
    # register another
    assert not any(set(v) - set("01") for v in values), "unwritten words read as X or Z"
    assert "0" * 64 not in values, "an unwritten word read as zero"
    assert len(values) == 2

    assert again == first, "the same seed gave another initial state"
    assert all(other[key] != first[key] for key in first), "another seed gave the same initial state"
