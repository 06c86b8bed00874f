"""Test-level cover bins of the top-level benches, kept for make coverage when KH_COVERAGE=1."""

import os
import re
from pathlib import Path

from .packet import Opcode

ROOT = Path(__file__).resolve().parents[2]
BINS = Path(os.environ.get("KH_BUILD", ROOT / "build")) / "coverage" / "bins"
# Mutant runs point KH_RTL at a copy of rtl/ and never collect coverage
ENABLED = os.environ.get("KH_COVERAGE") == "1" and "KH_RTL" not in os.environ

ACK_RUN = 100
BEHIND_WRITE = 2

_seen = set()


def test_name():
    # The runner passes the test name as a regular expression
    names = re.findall(r"\w+", os.environ.get("COCOTB_TEST_FILTER", ""))
    return names[-1] if names else os.environ.get("COCOTB_TEST_MODULES", "unknown")


def hit(name):
    """Record one bin as hit by this test. Each test writes its own file, one bin a line."""
    if not ENABLED or name in _seen:
        return
    _seen.add(name)
    BINS.mkdir(parents=True, exist_ok=True)
    with (BINS / f"{test_name()}-{os.getpid()}.txt").open("a") as out:
        out.write(f"{name}\t{test_name()}\n")


# FABRIC BINS


def sample_fabric(fabric):
    """Bins that the fabric log shows, taken at the end of a test."""
    if not ENABLED:
        return
    _behind_write(fabric)
    _ack_run(fabric)
    _late_ack_then_duplicate(fabric)


def _behind_write(fabric):
    for port in range(len(fabric.ports)):
        ends = sorted(p.delivered_tail_cycle for p in fabric.delivered(dst=port, opcode=Opcode.WRITE))
        if not ends:
            continue
        for packet in fabric.delivered(dst=port, opcode=Opcode.MBX):
            start = packet.delivered_head_cycle
            if any(0 < start - end <= BEHIND_WRITE for end in ends):
                hit("mailbox packet behind a write's last flit")
                return


def _ack_run(fabric):
    for port in range(len(fabric.ports)):
        cycles = sorted({p.delivered_tail_cycle for p in fabric.delivered(dst=port, opcode=Opcode.ACK)})
        run = 0
        for before, cycle in zip([None] + cycles, cycles):
            run = run + 1 if before is not None and cycle == before + 1 else 1
            if run >= ACK_RUN:
                hit(f"{ACK_RUN} ACKs back to back at the sender")
                return


def _late_ack_then_duplicate(fabric):
    """An ACK of an older attempt delivered after a newer copy left, then another ACK of the same tag."""
    copies = {}
    for packet in fabric.sent():
        if packet.opcode in (Opcode.WRITE, Opcode.MBX, Opcode.READ_REQ, Opcode.READ_RESP):
            head = packet.head
            key = (packet.src, packet.epoch, head["inc"], head["tag_index"], head["tag_gen"])
            copies.setdefault(key, []).append((packet.head_cycle, head["tag_attempt"]))
    answers = {}
    for packet in fabric.delivered(opcode=Opcode.ACK):
        if packet.corrupted or packet.dst is None:
            continue
        head = packet.head
        key = (packet.dst, fabric.ports[packet.dst].epoch, head["inc"], head["tag_index"], head["tag_gen"])
        if key in copies:
            answers.setdefault(key, []).append((packet.delivered_tail_cycle, head["tag_attempt"]))
    for key, acks in answers.items():
        acks.sort()
        for cycle, attempt in acks[:-1]:
            if any(attempt < newer and left < cycle for left, newer in copies[key]):
                hit("late ACK after the resend, then a duplicate")
                return
