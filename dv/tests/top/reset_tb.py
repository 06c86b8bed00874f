import random

import cocotb
from cocotb.triggers import RisingEdge

from top_tb import INCARNATIONS, NODES, PRIV, Bench, R, mailbox_payload, write_va


async def traffic(bench, k, vi, count, rng, stop):
    """Mailbox messages and writes from one VI until count or a reset of its own node."""
    for n in range(count):
        if stop.get(k):
            return
        chan = n % 4
        try:
            await bench.ready_channel(k, vi, chan, timeout=8000)
        except AssertionError:
            return
        if stop.get(k):
            return
        if n % 2:
            await bench.launch(k, vi, chan, mailbox_payload(f"r{k}.{vi}.{n}", 48), dst_vi=vi, mailbox=True)
        else:
            await bench.launch(k, vi, chan, rng.randbytes(32), dst_vi=vi, va=write_va(vi, 0x40 * n + 0x1000 * k))
        await bench.h.cycles(rng.randint(5, 60))


async def reset_node(bench, k, new_incarnation):
    """Reset node k with its memory and link partner, access it in the first cycle after, then reprogram."""
    await RisingEdge(bench.h.clock)
    bench.h.nics[k].reset.value = 0
    await bench.h.cycles(8)
    bench.models[k].reset(bench.cycle)
    bench.epoch[k] += 1
    bench.h.nics[k].reset.value = 1
    # First cycle after reset: the store must be accepted and must take effect
    resp = await bench.write(k, R.global_addr("NODE_ID"), NODES[k].to_bytes(8, "little"), PRIV)
    assert resp == 0
    await bench.read64(k, R.global_addr("NODE_ID"), PRIV)
    await bench.program(k, wait_quiet=False, incarnation=new_incarnation)


async def reset_in_traffic(dut, victim, seed):
    bench = Bench(dut, seed=seed, watchdog=90000)
    await bench.setup()
    rng = random.Random(seed)
    stop = {}
    tasks = [cocotb.start_soon(traffic(bench, k, vi, 16, rng, stop)) for k in range(2) for vi in (1, 2, 3)]
    await bench.h.cycles(700)
    stop[victim] = True
    launches_before = len(bench.launches)
    await reset_node(bench, victim, INCARNATIONS[victim] ^ 0x8000)
    for task in tasks:
        await task
    await bench.wait_quiet(victim)
    # Traffic after the quiet period must flow again both ways
    for k in range(2):
        await bench.launch(k, 5, 0, mailbox_payload(f"after{k}", 20), dst_vi=5, mailbox=True)
        assert await bench.wait_channel(k, 5, 0) == (R.ACKED, R.ST_OK)
    await bench.finish(timeout=30000)
    assert launches_before > 4
    quiet_drops = bench.models[victim].counters[R.COUNTER_INDEX["MBX_QUIET_DROP"]]
    bench.log.info("node %d reset: %d mailbox packets dropped in its quiet period", victim, quiet_drops)


@cocotb.test()
async def test_reset_receiver_in_traffic(dut):
    await reset_in_traffic(dut, 1, 501)


@cocotb.test()
async def test_reset_sender_in_traffic(dut):
    await reset_in_traffic(dut, 0, 502)
