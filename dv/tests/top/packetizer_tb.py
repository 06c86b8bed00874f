import random

import cocotb

from top_tb import Bench, R, mailbox_payload, write_va


def size_cover(rng):
    """Every alignment, each with the sizes at its flit edges plus one random size."""
    cases = []
    for align in range(64):
        sizes = {1, 64, 64 - align, rng.randint(1, 64)}
        if align:
            sizes.add(65 - align)
        cases += [(align, size) for size in sorted(sizes)]
    # Every size at least once, at a random alignment
    for size in range(1, 65):
        cases.append((rng.randrange(64), size))
    return cases


@cocotb.test()
async def test_sizes_alignments(dut):
    bench = Bench(dut, seed=201, watchdog=120000)
    await bench.setup()
    rng = random.Random(201)
    channels = [(vi, chan) for vi in range(1, 7) for chan in range(4)]
    for n, (align, size) in enumerate(size_cover(rng)):
        vi, chan = channels[n % len(channels)]
        await bench.ready_channel(0, vi, chan)
        payload = rng.randbytes(size)
        # One launch at a time, so each sees an idle port for the TX latency
        launch = await bench.launch(0, vi, chan, payload, dst_vi=2, va=write_va(2, n * 128 + align))
        await bench.h.wait_for(lambda: launch.copies, 200, f"head flit of {launch}")
    await bench.finish()
    bench.check_latency(rx=False, min_idle=300)
    assert len(bench.launches) > 300


@cocotb.test()
async def test_page_straddle_fault(dut):
    bench = Bench(dut, seed=202)
    await bench.setup()
    # 64 bytes from 20 before a page end: the second page faults on every write
    va = write_va(2, 0x3000 - 20)
    bench.memory(1).set_fault(0x200 + 2, write_va(2, 0x3000), R.MF_PAGE, "w")
    launch = await bench.launch(0, 1, 0, bytes(range(100, 164)), dst_vi=2, va=va)
    state, code = await bench.wait_channel(0, 1, 0, timeout=20000)
    assert (state, code) == (R.NACKED, R.ST_FAULT), f"channel ended {state}/{code}"
    assert len(launch.copies) == bench.models[0].g("RETRY_LIMIT"), f"{len(launch.copies)} copies sent"
    for request in bench.memory(1).requests:
        if request.write and request.asid == 0x202:
            first = request.addr >> 12
            last = (request.addr + 64 * request.len) >> 12
            assert first == last, f"write burst at {request.addr:#x} crosses a page"
    await bench.finish()


@cocotb.test()
async def test_back_to_back_all_channels(dut):
    bench = Bench(dut, seed=203)
    await bench.setup()
    rng = random.Random(203)
    # Every channel of six VIs on both nodes, as fast as the host port takes the stores
    tasks = []
    for k in range(2):

        async def burst(k=k):
            for vi in range(6):
                for chan in range(4):
                    if chan % 2:
                        await bench.launch(k, vi, chan, mailbox_payload(f"b{k}.{vi}.{chan}", rng.randint(8, 64)), dst_vi=vi, mailbox=True)
                    else:
                        size = rng.randint(1, 64)
                        await bench.launch(k, vi, chan, rng.randbytes(size), dst_vi=vi, va=write_va(vi, 0x800 * k + 64 * chan + vi))

        tasks.append(cocotb.start_soon(burst()))
    for task in tasks:
        await task
    await bench.finish()
    for k in range(2):
        stale = await bench.read64(k, R.counter_addr("STALE_ANSWER"), 1)
        assert stale == 0, f"nic{k} STALE_ANSWER {stale} on a clean fabric"
