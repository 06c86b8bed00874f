import random

import cocotb
from rdma_tb import DESC_BASE, RING_STRIDE, RdmaBench, asid_of, data_va

from env.harness import Watchdog
from khmodel import regs as R
from khmodel.rdma import DESC_WRITE

OKAY = 0
SLVERR = 2
RECORD_WAIT = 20000


async def wait_record(bench, op, timeout=RECORD_WAIT):
    deadline = bench.cycle + timeout
    while op.record is None:
        await bench.consume(op.node, op.vi)
        bench.raise_errors()
        if bench.cycle > deadline:
            raise Watchdog(f"{op}: no CQ record by cycle {bench.cycle}")
        await bench.h.cycles(32)


def descriptor_reads(bench, k, vi):
    """Accepted ARs of node k that touch the descriptor ring of vi."""
    base = DESC_BASE + vi * RING_STRIDE
    return [
        r
        for r in bench.memory(k).requests
        if not r.write and r.asid == asid_of(k, vi) and base <= r.addr < base + RING_STRIDE
    ]


# SLOT REUSE AFTER DB_HEAD


@cocotb.test()
async def test_desc_slot_reuse(dut):
    bench = RdmaBench(dut, seed=1301, memory_args={"read_latency": (150, 200)})
    await bench.setup(vis=range(1, 3))
    await bench.h.cycles(10)

    # A ring of one descriptor on VI 3 of node 0
    vi, remote_vi = 3, 2
    await bench.enable_vi(0, vi, desc_log2=0)
    await bench.enable_vi(1, vi)
    reads = {}
    bench.memory(0).on_read.append(lambda req, now: reads.setdefault(id(req), now))

    first = bench.post(0, vi, DESC_WRITE, 300, data_va(vi, 0x30), data_va(remote_vi, 0x10, half=1), remote_vi)
    await bench.ring(0, vi)

    # Software polls DB_HEAD and rewrites the slot as soon as it reads 1
    polls = 0
    deadline = bench.cycle + RECORD_WAIT
    while True:
        head, resp = await bench.host(0).read64(R.user_addr(vi, R.DB_HEAD))
        assert resp == OKAY, "DB_HEAD read refused"
        polls += 1
        if head == 1:
            break
        assert head == 0, f"DB_HEAD {head} with one descriptor posted"
        if bench.cycle > deadline:
            raise Watchdog("DB_HEAD never passed descriptor 0")
    passed = bench.cycle
    fetches = descriptor_reads(bench, 0, vi)
    outstanding = [r for r in fetches if id(r) not in reads]
    bench.log.info(
        "DB_HEAD read 1 at cycle %d after %d polls, descriptor reads %s, %d still outstanding",
        passed,
        polls,
        [(r.accept_cycle, reads.get(id(r))) for r in fetches],
        len(outstanding),
    )

    second = bench.post(0, vi, DESC_WRITE, 500, data_va(vi, 0x8030), data_va(remote_vi, 0x8010, half=1), remote_vi)
    await bench.ring(0, vi)
    await wait_record(bench, first)
    await wait_record(bench, second)

    problems = []
    for op in (first, second):
        record = op.record
        if (record["index"], record["cookie"], record["length"], record["status"]) != (op.index, op.cookie, op.length, R.ST_OK):
            problems.append(
                f"descriptor {op.index} (cookie {op.cookie:#x}, len {op.length}) got record index"
                f" {record['index']} cookie {record['cookie']:#x} len {record['length']} status {record['status']}"
            )
    if problems:
        raise AssertionError(
            f"slot rewritten once DB_HEAD read 1 at cycle {passed}, with {len(outstanding)} read of the slot"
            " still outstanding: " + "; ".join(problems) + "; " + "; ".join(bench.model.errors[:4])
        )
    await bench.finish()


# FAULTED DESCRIPTOR READ

FAULT_CASES = [(code, resp) for resp in (OKAY, SLVERR) for code in (R.MF_PAGE, R.MF_PERM, R.MF_OTHER)]


@cocotb.test()
async def test_desc_read_fault(dut):
    bench = RdmaBench(dut, seed=1302)
    await bench.setup(vis=range(1, 3))
    rng = random.Random(1302)
    memory = bench.memory(0)
    vi, remote_vi = 1, 2
    base = DESC_BASE + vi * RING_STRIDE
    armed = []

    def fault_next_fetch(req):
        if armed and req.asid == asid_of(0, vi) and base <= req.addr < base + RING_STRIDE:
            return armed.pop()
        return None

    memory.read_faults.append(fault_next_fetch)
    memory.fault_data = lambda req, beat: rng.getrandbits(512)

    # One descriptor at a time, so each faulted burst holds one descriptor only
    problems = []
    for n, (code, resp) in enumerate(FAULT_CASES):
        op = bench.post(0, vi, DESC_WRITE, 256, data_va(vi, 0x1000 * n + 0x10), data_va(remote_vi, 0x1000 * n, half=1), remote_vi)
        bench.model.expect_status(op, R.ST_SRC_FAULT)
        bench.model.expect_fields(op, cookie=None, opcode=None, length=None)
        memory.fault_resp = resp
        armed.append(code)
        start = bench.cycle
        await bench.ring(0, vi)
        await wait_record(bench, op)
        assert not armed, f"descriptor {op.index} was not fetched"
        sent = bench.packets(src=0, after=start)
        record = op.record
        bench.log.info("fault code %d resp %d: record %s, %d packets sent", code, resp, record, len(sent))
        if record["status"] != R.ST_SRC_FAULT or record["cookie"] != 0 or sent:
            problems.append(
                f"descriptor {op.index} read with fault code {code} and {'SLVERR' if resp else 'OKAY'}: record"
                f" status {record['status']} cookie {record['cookie']:#x}, {len(sent)} packets sent"
            )
    memory.read_faults.remove(fault_next_fetch)
    memory.fault_data = None
    memory.fault_resp = OKAY

    # The ring goes on after the faults
    clean = bench.post(0, vi, DESC_WRITE, 700, data_va(vi, 0x9030), data_va(remote_vi, 0x9010, half=1), remote_vi)
    await bench.ring(0, vi)
    await wait_record(bench, clean)
    if problems:
        raise AssertionError(
            "faulted descriptor reads must complete with SRC_FAULT and a zero cookie: " + "; ".join(problems)
        )
    await bench.finish()
    assert clean.record["status"] == R.ST_OK

