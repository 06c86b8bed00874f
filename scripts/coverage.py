#!/usr/bin/env python3
import hashlib
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
OUT = Path(os.environ.get("KH_BUILD", ROOT / "build")) / "coverage"
DAT = OUT / "dat"
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
BINS = OUT / "bins"
POINTS = ROOT / "scripts" / "cover_points.txt"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Verilator marks the arms of a case statement and of an if/else-if chain as
# line points, so those comments count as branches too
BRANCH_COMMENTS = {"if", "else", "elsif", "case"}
SOURCE_SUFFIXES = {".sv", ".svh", ".vh", ".v", ".f", ".vlt", ".py"}
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def source_hash():
    digest = hashlib.sha256()
    for top in ("rtl", "dv"):
        for path in sorted((ROOT / top).rglob("*")):
            if path.is_file() and path.suffix in SOURCE_SUFFIXES and "__pycache__" not in path.parts:
                digest.update(str(path.relative_to(ROOT)).encode())
                digest.update(path.read_bytes())
    return digest.hexdigest()


def start():
    for old in DAT.glob("*.dat"):
        old.unlink()
    for old in BINS.glob("*.txt"):
        old.unlink()
    (OUT / "complete").unlink(missing_ok=True)
    DAT.mkdir(parents=True, exist_ok=True)
    (OUT / "started").write_text(source_hash())


def seal():
    started = OUT / "started"
    if not started.exists():
        sys.exit("coverage: no run was started")
    (OUT / "complete").write_text(started.read_text())


def read_dat(path):
    points = []
    for number, line in enumerate(path.read_text(errors="strict").splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = RECORD.match(line)
        if not match:
            sys.exit(f"coverage: {path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        points.append((fields, int(match.group(2))))
    return points


def read_waivers():
    waivers = []
    for number, raw in enumerate(WAIVERS.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        parts = [part.strip() for part in raw.split(" :: ")]
        if len(parts) != 3 or not all(parts):
            sys.exit(f"coverage: {WAIVERS.name}:{number}: expected 'file :: line text :: reason'")
        waivers.append((number, *parts))
    return waivers


def waived_lines(waivers):
    """Return the (file, line) pairs that the waivers name. A waiver that matches no line fails."""
    lines = set()
    for number, name, text, _ in waivers:
        path = ROOT / name
        if not path.exists():
            sys.exit(f"coverage: {WAIVERS.name}:{number}: no file {name}")
        source = path.read_text().splitlines()
        first, _, last = text.partition(" .. ")
        found = [index for index, line in enumerate(source, 1) if first in line]
        if not found:
            sys.exit(f"coverage: {WAIVERS.name}:{number}: no line of {name} contains {first!r}")
        for start in found:
            end = start
            if last:
                ends = [index for index in range(start, len(source) + 1) if last in source[index - 1]]
                if not ends:
                    sys.exit(f"coverage: {WAIVERS.name}:{number}: no line of {name} after {start} contains {last!r}")
                end = ends[0]
            lines |= {(name, index) for index in range(start, end + 1)}
    return lines


def expand(text):
    """Expand each {first..last} or {a,b} of a bin name, left to right."""
    match = re.search(r"\{([^}]*)\}", text)
    if not match:
        return [text]
    inner = match.group(1)
    if ".." in inner:
        low, high = inner.split("..")
        values = [str(n) for n in range(int(low), int(high) + 1)]
    else:
        values = inner.split(",")
    return [name for value in values for name in expand(text[: match.start()] + value + text[match.end() :])]


def read_points():
    """Return {bin: tests named} of the test-level cover points."""
    points = {}
    for number, raw in enumerate(POINTS.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        name, _, tests = (part.strip() for part in raw.partition(" :: "))
        if not name or not tests:
            sys.exit(f"coverage: {POINTS.name}:{number}: expected 'bin :: test'")
        for point in expand(name):
            points[point] = tests
    return points


def read_bins():
    """Return {bin: set of tests} from the files the top-level tests wrote."""
    hits = defaultdict(set)
    for path in sorted(BINS.glob("*.txt")):
        for number, line in enumerate(path.read_text(errors="strict").splitlines(), 1):
            name, tab, test = line.partition("\t")
            if not tab or not name or not test:
                sys.exit(f"coverage: {path}:{number}: unparsed line")
            hits[name].add(test)
    return hits


def test_points():
    """Report lines and failures of the test-level cover points."""
    points = read_points()
    hits = read_bins()
    lines = ["test-level cover points (tests that hit each)"]
    for point, tests in points.items():
        seen = ", ".join(sorted(hits.get(point, ()))) or "none"
        lines.append(f"{len(hits.get(point, ())):10}  {point}: {seen} (planned: {tests})")
    failures = [] if hits else ["no test-level bin was written"]
    failures += [f"test-level cover point '{point}' never hit" for point in points if point not in hits]
    failures += [f"bin '{name}' is not in {POINTS.name}" for name in sorted(hits) if name not in points]
    return lines, failures


def points():
    """The test-level cover points alone, for a run of some tests."""
    lines, failures = test_points()
    print("\n".join(lines + [""] + (["FAIL " + failure for failure in failures] or ["PASS"])))
    return 1 if failures else 0


def spans(text, first):
    """Expand a point's source span such as '135,137-138' into line numbers."""
    if not text:
        return [first]
    lines = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines += range(int(low), int(high or low) + 1)
    return lines


def unit_of(name):
    parts = Path(name).parts
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report():
    complete = OUT / "complete"
    if not complete.exists():
        sys.exit("coverage: no complete test run with KH_COVERAGE=1 (run make coverage, or make test with KH_COVERAGE=1)")
    if complete.read_text() != source_hash():
        sys.exit("coverage: the counts are stale, sources under rtl/ or dv/ changed after the test run")
    inputs = sorted(DAT.glob("*.dat"))
    if not inputs:
        sys.exit("coverage: the test run left no .dat file")

    merged = OUT / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in inputs], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(OUT / "merged.info"), str(merged)], check=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", str(OUT / "annotate"), "--annotate-min", "1", str(merged)],
        check=True,
        stdout=subprocess.DEVNULL,
    )

    waivers = read_waivers()
    waived = waived_lines(waivers)
    line_counts = defaultdict(int)
    branch_counts = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in read_dat(merged):
        path = Path(fields.get("f", ""))
        if not path.is_absolute():
            path = ROOT / path
        try:
            name = str(path.resolve().relative_to(ROOT))
        except ValueError:
            continue
        kind = fields.get("t")
        if name.startswith("dv/bind/kh_cover") and kind in ("user", "covergroup"):
            label = fields.get("o") if kind == "user" else fields.get("h")
            covers[(Path(name).name, label)] += count
            continue
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        first = int(fields["l"])
        for line in spans(fields.get("S"), first):
            if (name, line) not in waived:
                line_counts[(name, line)] = max(line_counts[(name, line)], count)
        if (kind == "branch" or fields.get("o") in BRANCH_COMMENTS) and (name, first) not in waived:
            branch_counts[(name, first, fields.get("n"), fields.get("o"))] += count

    units = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_counts.items():
        units[unit_of(name)][0] += count > 0
        units[unit_of(name)][1] += 1
    for (name, *_), count in branch_counts.items():
        units[unit_of(name)][2] += count > 0
        units[unit_of(name)][3] += 1
    whole = [sum(unit[i] for unit in units.values()) for i in range(4)]

    out = [f"{len(inputs)} coverage files, {len(waivers)} waivers", ""]
    out.append(f"{'unit':10} {'lines':>18} {'branches':>18}")
    for unit in sorted(units) + ["whole"]:
        line_hit, line_total, branch_hit, branch_total = whole if unit == "whole" else units[unit]
        out.append(
            f"{unit:10} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):5.1f}%"
            f" {branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):5.1f}%"
        )
    out += ["", "cover points"]
    for (name, label), count in sorted(covers.items()):
        out.append(f"{count:10}  {name} {label}")

    failures = []
    if percent(whole[0], whole[1]) < LINE_TARGET:
        failures.append(f"lines {percent(whole[0], whole[1]):.1f}% below {LINE_TARGET}%")
    if percent(whole[2], whole[3]) < BRANCH_TARGET:
        failures.append(f"branches {percent(whole[2], whole[3]):.1f}% below {BRANCH_TARGET}%")
    if not covers:
        failures.append("no cover point found")
    failures += [f"cover point {name} {label} never hit" for (name, label), count in sorted(covers.items()) if not count]
    lines, missed = test_points()
    out += [""] + lines
    failures += missed
    out += [""] + (["FAIL " + failure for failure in failures] or ["PASS"])
    (OUT / "report.txt").write_text("\n".join(out) + "\n")

    uncovered = [f"{name}:{line}" for (name, line), count in sorted(line_counts.items()) if not count]
    uncovered += [f"{name}:{line} {comment} (col {column})" for (name, line, column, comment), count in sorted(branch_counts.items()) if not count]
    (OUT / "uncovered.txt").write_text("\n".join(uncovered) + "\n")
    print("\n".join(out))
    return 1 if failures else 0


if __name__ == "__main__":
    commands = {"start": start, "seal": seal, "report": report, "points": points}
    if len(sys.argv) != 2 or sys.argv[1] not in commands:
        sys.exit(f"usage: {sys.argv[0]} {'|'.join(commands)}")
    sys.exit(commands[sys.argv[1]]() or 0)
