#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs).

draw UNIT:C:D...  add C control and D data rows for units that have none yet
run           apply each enabled row to a copy of rtl/ and run its test; fail on any
              row not killed, unless it is in the survivor list
copy ID DIR   write a copy of rtl/ with row ID applied to DIR/rtl, for an equivalence proof
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SURVIVORS = ROOT / "dv" / "mutants" / "survivors.tsv"
BUILD = ROOT / "build" / "mutants"
TOTAL = 30
SEED = "khabarovsk-nic-mutants"
TIME_LIMIT = 1200  # seconds a row may take, with eight rows sharing the machine
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "in_ci"]
MAX_WAIVED = 2

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-ge", r"(?<![<\s])\s<\s(?![<=])", " >= "),
    ("gt-to-le", r"(?<![>-])\s>\s(?![>=])", " <= "),
    ("plus-to-minus", r"\+\s*1(?![0-9'])", "- 1"),
    ("minus-to-plus", r"-\s*1(?![0-9'])", "+ 1"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("ones-to-zeros", r"'1\b", "'0"),
    ("zeros-to-ones", r"'0\b", "'1"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|stall|hazard|grant|full|empty|credit|busy|pending|"
    r"count|cnt|ptr|\bif\b|case|done|fault|match|expire|enable"
)
SKIP_LINE = re.compile(
    r"^\s*(//|input|output|inout|logic|wire|reg|parameter|localparam|typedef|"
    r"import|module|endmodule|`|genvar|function|endfunction|assert|assume|cover|property)"
)


def unit_files(unit):
    lines = (ROOT / "rtl" / f"{unit}.f").read_text().splitlines()
    return [ROOT / "rtl" / line.strip() for line in lines if line.strip()]


def candidate_lines(path):
    """Lines of logic outside assertion blocks that some operator can change."""
    out = []
    in_checks = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS") or "ASSERTIONS" in stripped:
            in_checks = True
        if in_checks:
            if stripped.startswith("`endif") or stripped.startswith("endmodule"):
                in_checks = False
            continue
        code = text.split("//")[0]
        if not code.strip() or SKIP_LINE.match(code) or "|->" in code or "|=>" in code:
            continue
        ops = [op for op in OPERATORS if re.search(op[1], code)]
        if ops:
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            out.append((number, text, kind, ops))
    return out


def shuf(items, count, salt):
    """Pick count items with shuf, from a fixed random source."""
    if not items or count <= 0:
        return []
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write((SEED + salt).encode() * 4096)
        source_name = source.name
    with tempfile.NamedTemporaryFile("w", delete=False) as listing:
        listing.write("\n".join(str(i) for i in range(len(items))) + "\n")
        listing_name = listing.name
    picked = subprocess.run(
        ["shuf", "-n", str(len(items)), f"--random-source={source_name}", listing_name],
        check=True,
        capture_output=True,
        text=True,
    ).stdout.split()
    os.unlink(source_name)
    os.unlink(listing_name)
    return [items[int(i)] for i in picked]


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t"):
        rows.append(row)
    return rows


def read_survivors(table):
    """Accepted survivors by id, or a list of faults in the list itself."""
    if not SURVIVORS.exists():
        return None, [f"{SURVIVORS.relative_to(ROOT)} is missing"]
    with SURVIVORS.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    accepted = {}
    faults = []
    ids = {row["id"] for row in table}
    for entry in csv.DictReader(lines, delimiter="\t"):
        row_id = entry["id"]
        verdict = entry["verdict"]
        if row_id not in ids:
            faults.append(f"row {row_id} of the survivor list is not in the mutant table")
        if row_id in accepted:
            faults.append(f"row {row_id} is listed twice")
        if verdict == "equivalent":
            proof = entry["proof"]
            if not proof or not (ROOT / proof).is_file():
                faults.append(f"row {row_id} is listed as equivalent without a proof file in the repository")
        elif verdict == "waived":
            if not entry["reason"].strip():
                faults.append(f"row {row_id} is waived without a reason")
        else:
            faults.append(f"row {row_id} has verdict {verdict!r}, not equivalent or waived")
        accepted[row_id] = entry
    waived = [row_id for row_id, entry in accepted.items() if entry["verdict"] == "waived"]
    if len(waived) > MAX_WAIVED:
        faults.append(f"{len(waived)} rows are waived, more than {MAX_WAIVED}")
    return accepted, faults


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of rtl/, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def apply(row, rtl_dir):
    """Replace the drawn line, found by its text nearest its recorded number."""
    path = rtl_dir / row["file"]
    if not path.exists():
        raise ValueError(f"mutant {row['id']}: {row['file']} is gone")
    lines = path.read_text().splitlines(keepends=True)
    hits = [i for i, line in enumerate(lines) if line.rstrip("\n") == row["old"]]
    if not hits:
        raise ValueError(f"mutant {row['id']}: its line in {row['file']} is gone")
    index = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    lines[index] = row["new"] + "\n"
    path.write_text("".join(lines))


def lints(unit, row):
    """A mutant must build: Verilator lint of the unit on a mutated copy."""
    with tempfile.TemporaryDirectory() as tmp:
        rtl_dir = Path(tmp) / "rtl"
        shutil.copytree(ROOT / "rtl", rtl_dir)
        apply(row, rtl_dir)
        files = [str(rtl_dir / "pkg" / "kh_pkg.sv")]
        files += [str(p) for p in sorted((rtl_dir / "common").glob("*.sv"))]
        files += [
            str(rtl_dir / line.strip())
            for line in (rtl_dir / f"{unit}.f").read_text().splitlines()
            if line.strip()
        ]
        result = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--top-module", f"kh_{unit}", f"-I{rtl_dir / 'pkg'}"] + files,
            capture_output=True,
            text=True,
        )
        return result.returncode == 0


def draw(specs, more=False):
    rows = read_table()
    done = set() if more else {row["unit"] for row in rows}
    taken_lines = {(row["file"], row["old"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for spec in specs:
        unit, control, data = spec.split(":")
        if unit in done:
            print(f"{unit}: already drawn, rows are never redrawn")
            continue
        pools = {"control": [], "data": []}
        for path in unit_files(unit):
            for number, text, kind, ops in candidate_lines(path):
                pools[kind].append((path, number, text, ops))
        want = {"control": int(control), "data": int(data)}
        for kind in ("control", "data"):
            taken = 0
            for path, number, text, ops in shuf(pools[kind], len(pools[kind]), unit + kind):
                if taken == want[kind]:
                    break
                if (str(path.relative_to(ROOT / "rtl")), text) in taken_lines:
                    continue
                name, pattern, replacement = ops[(number * 7) % len(ops)]
                new = re.sub(pattern, replacement, text, count=1)
                row = {
                    "id": str(next_id),
                    "unit": unit,
                    "file": str(path.relative_to(ROOT / "rtl")),
                    "line": str(number),
                    "kind": f"{kind}:{name}",
                    "old": text,
                    "new": new,
                    "test": f"dv/tests/unit/{unit}",
                    "in_ci": "no",
                }
                if not lints(unit, row):
                    continue
                rows.append(row)
                next_id += 1
                taken += 1
            if taken < want[kind]:
                print(f"{unit}: only {taken} {kind} lines found")
    write_table(rows)
    print(f"{len(rows)} rows in the table")


def run_one(row):
    work = BUILD / f"m{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    rtl_dir = work / "rtl"
    shutil.copytree(ROOT / "rtl", rtl_dir)
    try:
        apply(row, rtl_dir)
    except ValueError as error:
        return row, "line-gone", str(error)
    env = dict(os.environ, KH_RTL=str(rtl_dir), KH_BUILD=str(work / "build"))
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider", row["test"]],
            cwd=ROOT,
            env=env,
            capture_output=True,
            text=True,
            timeout=TIME_LIMIT,
        )
    except subprocess.TimeoutExpired:
        return row, "timeout", "wall-clock limit, not a kill"
    log = result.stdout + result.stderr
    (work / "pytest.log").write_text(log)
    if result.returncode == 0:
        return row, "survived", ""
    # The exception line, not the source listing of sim.run that a failing test prints
    if re.search(r"BuildError: \S+: build failed", log):
        return row, "build-error", "does not build"
    return row, "killed", ""


def run(jobs, ids=None):
    table = read_table()
    accepted, faults = read_survivors(table)
    if faults:
        for fault in faults:
            print(f"survivor list: {fault}")
        return 1
    rows = [row for row in table if row["in_ci"] == "yes" and (not ids or row["id"] in ids)]
    if not rows:
        print("no mutant is enabled")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    print(f"{len(rows)} rows, {jobs} at a time")
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(run_one, rows))

    unjudged = unlisted = stale = 0
    print(f"{'id':>3} {'unit':8} {'result':12} line")
    for row, outcome, note in results:
        entry = accepted.get(row["id"])
        if outcome in ("line-gone", "build-error", "timeout"):
            unjudged += 1
        elif outcome == "survived" and entry is None:
            unlisted += 1
            note = "not in the survivor list"
        elif outcome == "survived" and entry["verdict"] == "equivalent":
            note = f"proved equivalent by {entry['proof']}"
        elif outcome == "survived":
            note = f"waived: {entry['reason']}"
        elif outcome == "killed" and entry is not None:
            stale += 1
            note = f"listed as {entry['verdict']}, so the survivor list is stale"
        print(f"{row['id']:>3} {row['unit']:8} {outcome:12} {row['file']}:{row['line']} {note}")

    killed = sum(1 for _, outcome, _ in results if outcome == "killed")
    survived = sum(1 for _, outcome, _ in results if outcome == "survived")
    print(
        f"{killed} killed, {survived} survived ({survived - unlisted} of them listed), "
        f"{unjudged} could not be judged, of {len(rows)}"
    )
    if unjudged or unlisted or stale:
        print("make mutants fails: every row must be killed or be a listed survivor")
        return 1
    return 0


def copy(row_id, out_dir):
    rows = [row for row in read_table() if row["id"] == row_id]
    if not rows:
        print(f"mutant {row_id} is not in the table")
        return 1
    rtl_dir = Path(out_dir) / "rtl"
    shutil.rmtree(rtl_dir, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", rtl_dir)
    try:
        apply(rows[0], rtl_dir)
    except ValueError as error:
        print(error)
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("units", nargs="+", help="UNIT:CONTROL:DATA, the lines to draw of each kind")
    draw_parser.add_argument("--more", action="store_true", help="add rows to a unit that has some, to replace a row whose line is gone")
    run_parser = sub.add_parser("run")
    run_parser.add_argument(
        "--jobs",
        type=int,
        default=int(os.environ.get("JOBS") or os.cpu_count() or 2),
        help="rows run at once, from JOBS (as in make mutants JOBS=3) or one per core",
    )
    run_parser.add_argument("--ids", nargs="*", help="run only these rows")
    copy_parser = sub.add_parser("copy")
    copy_parser.add_argument("id", help="row to apply")
    copy_parser.add_argument("dir", help="folder that gets the mutated rtl/")
    args = parser.parse_args()
    if args.command == "copy":
        return copy(args.id, args.dir)
    if args.command == "draw":
        draw(args.units, args.more)
        return 0
    return run(args.jobs, args.ids)


if __name__ == "__main__":
    sys.exit(main())
