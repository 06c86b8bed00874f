import random

import cocotb

from recovery_tb import DESC_WRITE, KIB64, RecoveryBench

HOLD = 3000
FULL_PACKET_FLITS = 17


async def watch_credits(bench, seen):
    """Record the cycles at which node 0 has no VC1 credit and too few VC0 credits for a full packet."""
    port = bench.fabric.ports[0]
    while True:
        await bench.h.cycles(1)
        if port.credits[0] < FULL_PACKET_FLITS and port.credits[1] == 0:
            seen.append(bench.cycle)


@cocotb.test()
async def test_both_vcs_out_of_credit(dut):
    bench = RecoveryBench(dut, seed=1101, watchdog=200000)
    rng = random.Random(1101)
    await bench.setup(vis=(1, 2))
    seen = []
    watcher = cocotb.start_soon(watch_credits(bench, seen))

    # Node 0 writes to node 1 on VC0 and ACKs node 1's writes on VC1 while node 1 takes nothing
    ops = [
        bench.post_pair(0, 1, 1, DESC_WRITE, KIB64, rng),
        bench.post_pair(1, 2, 2, DESC_WRITE, KIB64, rng),
        bench.post_pair(1, 2, 2, DESC_WRITE, KIB64, rng),
    ]
    bench.fabric.hold(1, HOLD)
    await bench.ring_all()
    await bench.wait_ops(ops, 100000)
    await bench.finish(timeout=40000)
    watcher.cancel()

    assert seen, "node 0 never ran out of credit on both VCs"
    bench.log.info("node 0 out of credit on both VCs for %d cycles from cycle %d", len(seen), seen[0])
