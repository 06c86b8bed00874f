import random

import cocotb
from rdma_tb import INCARNATIONS, NODES
from recovery_tb import KIB64, RULE_GLOBALS, RecoveryBench

from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_READ

OWNER = 1
NEW_INCARNATION = INCARNATIONS[OWNER] ^ 0x8000
READ_GLOBALS = dict(RULE_GLOBALS, READ_TIMEOUT=12000)
VIS = (1, 2)


async def reprogram(bench, k, incarnation):
    """Node ID, a new incarnation, the timers and the VIs, as software does after a reset."""
    await bench.priv(k, R.global_addr("NODE_ID"), NODES[k])
    await bench.priv(k, R.global_addr("INCARNATION"), incarnation)
    settings = dict(bench.settings)
    lifetime = settings.pop("LIFETIME")
    for name, value in settings.items():
        await bench.priv(k, R.global_addr(name), value)
    for vi in VIS:
        await bench.enable_vi(k, vi)
    await bench.priv(k, R.global_addr("LIFETIME"), lifetime)
    bench.model.incarnations[k] = incarnation


@cocotb.test()
async def test_read_across_owner_reset(dut):
    bench = RecoveryBench(dut, seed=1001, watchdog=80000)
    rng = random.Random(1001)
    await bench.setup(vis=VIS, globals_=READ_GLOBALS, wait_quiet=False)
    op = bench.post_pair(0, 1, 1, DESC_READ, KIB64, rng)
    # The owner loses the served job, so the chunk ends on its read timeout
    bench.model.expect_status(op, R.ST_TIMEOUT)
    await bench.ring_all()
    await bench.h.wait_for(
        lambda: len(bench.fabric.sent(src=OWNER, opcode=pk.READ_RESP)) >= 8, 20000, "READ_RESP from the owner"
    )

    # Reset the owner alone in mid-stream
    old_incarnation = INCARNATIONS[OWNER]
    await bench.h.reset(OWNER)
    released = bench.cycle
    responses = len(bench.fabric.sent(src=OWNER, opcode=pk.READ_RESP))
    await reprogram(bench, OWNER, NEW_INCARNATION)
    await bench.wait_ops([op], READ_GLOBALS["READ_TIMEOUT"] + 20000)
    bench.log.info("%s: record %d cycles after the owner reset, %d READ_RESP sent", op, op.record_cycle - released, responses)
    assert op.record["status"] == R.ST_TIMEOUT, f"{op}: status {op.record['status']}"
    assert not bench.fabric.sent(src=OWNER, opcode=pk.READ_RESP, after=released), "the reset owner served the old job"

    # ACKs of the initiator that reach the owner after its reset carry the old incarnation and match nothing
    stale = [
        p
        for p in bench.fabric.delivered(dst=OWNER, opcode=pk.ACK)
        if p.delivered_head_cycle > released and p.head["inc"] == old_incarnation
    ]
    counters = await bench.counters(OWNER, ("STALE_INCARNATION", "ACK_RX", "NACK_RX", "STALE_ANSWER"))
    bench.log.info("owner: %d old ACKs after reset, counters %s", len(stale), counters)
    assert counters["STALE_INCARNATION"] == len(stale), f"owner counters {counters}, {len(stale)} old ACKs"
    assert counters["ACK_RX"] == 0 and counters["NACK_RX"] == 0 and counters["STALE_ANSWER"] == 0

    # A new READ from the same owner completes with its data
    again = bench.post_pair(0, 2, 2, DESC_READ, 9000, rng)
    await bench.ring(0, 2)
    await bench.finish(timeout=40000)
    assert again.record["status"] == R.ST_OK
    inc_seen = {p.head["inc"] for p in bench.fabric.sent(src=OWNER, opcode=pk.READ_RESP, after=released)}
    assert inc_seen == {NEW_INCARNATION}, f"READ_RESP after the reset carry incarnations {inc_seen}"
