"""kh_rx unit tests behind the real kh_axi_m: writes at every alignment, faults, protection, hold, teardown, reset."""

import cocotb

from env.packet import PAGE_BYTES, MemFault, Nack
from rx_bench import CTR, LOG_RX_DROP, Bench

SEED = 57
PDID = {1: 0x111, 2: 0x222, 3: 0x333, 4: 0x444}
ASID = {1: 0x51, 2: 0x52, 3: 0x53, 4: 0x54}


async def bring_up(dut, seed=SEED, vis=(1, 2, 3), **args):
    bench = Bench(dut, seed, int(dut.NUM_VI.value), **args)
    bench.start()
    bench.in_reset = True
    await bench.run(5)
    bench.in_reset = False
    bench.since_reset = 0
    for vi in vis:
        bench.add_vi(vi, PDID[vi], ASID[vi])
    await bench.run(len(vis) + 2)
    return bench


@cocotb.test()
async def random_writes(dut):
    """Writes of 1 to 1024 bytes at every alignment, with bad CRCs, protection misses, faulting pages and READ_REQ."""
    bench = await bring_up(dut, read_latency=10, b_latency=(4, 80), aw_stall=0.1, w_stall=0.15)
    bench.limit = 60000
    bench.ans_ready_p = 0.7
    bench.log_ready_p = 0.5
    bench.job_ready_p = 0.5
    bench.add_vi(4, PDID[4], ASID[4], enable=False)
    mem = bench.memory
    fault_pages = {1: MemFault.PAGE, 2: MemFault.PERM, 3: MemFault.OTHER}
    for vi, code in fault_pages.items():
        for page in range(5, 60, 11):
            mem.set_fault(ASID[vi], bench.vis[vi].base + page * PAGE_BYTES, code, "w")
    await bench.run(4)
    for number in range(420):
        vi = bench.rng.choice((1, 1, 2, 3))
        roll = bench.rng.random()
        if roll < 0.05:
            bench.write_packet(vi, verdict_ok=False)
        elif roll < 0.08:
            bench.write_packet(vi, pdid=PDID[vi] ^ 0x8)
        elif roll < 0.10:
            bench.write_packet(4)
        elif roll < 0.14:
            bench.read_request(vi, pdid=PDID[vi] if bench.rng.random() < 0.7 else 0x999)
        elif roll < 0.25:
            bench.write_packet(vi, length=bench.rng.randint(2, 64), straddle=True)
        else:
            bench.write_packet(vi, align=number % 64)
        if bench.rng.random() < 0.2:
            await bench.run(bench.rng.randint(1, 20))
    await bench.drain(50000)
    bench.finish()
    answered = [p.answer for p in bench.packets if p.answered]
    assert (0, 0) in answered and (1, Nack.FAULT) in answered and (1, Nack.PROT) in answered
    assert (1, Nack.BUSY) in answered


@cocotb.test()
async def fault_on_later_burst(dut):
    """A write across 4 KiB whose second burst faults is NACKed, although its first burst landed."""
    bench = await bring_up(dut, b_latency=(2, 30))
    bench.limit = 20000
    mem = bench.memory
    cases = []
    for vi, code, want in ((1, MemFault.PAGE, Nack.FAULT), (2, MemFault.PERM, Nack.PROT),
                           (3, MemFault.OTHER, Nack.PROT)):
        for page, before in ((3, 0x40), (7, 0x3A1), (11, 0x7), (15, 0x3BF)):
            boundary = bench.vis[vi].base + page * PAGE_BYTES
            mem.set_fault(ASID[vi], boundary, code, "w")
            va = boundary - before
            packet = bench.write_packet(vi, length=min(0x400 - (va & 63), before + 0x80), va=va)
            assert packet.length > before
            cases.append((packet, want, boundary))
            bench.vis[vi].cursor = boundary + PAGE_BYTES
    await bench.drain(15000)
    bench.finish()
    for packet, want, boundary in cases:
        assert packet.answer == (1, want), (hex(packet.va), packet.answer)
        ctx = bench.vis[packet.vi]
        head = boundary - packet.va
        assert mem.read(ctx.asid, packet.va, head) == packet.payload[:head], "first burst did not land"


@cocotb.test()
async def hold_bound(dut):
    """A write decided more than RX_HOLD cycles after its head arrived is dropped without an answer."""
    bench = await bring_up(dut, rx_hold=60, b_latency=(2, 10))
    bench.limit = 20000
    late = []
    for number in range(40):
        if number % 3 == 0:
            late.append(bench.write_packet(1, arrival_age=300 + number))
        else:
            bench.write_packet(2, length=bench.rng.randint(1, 200))
        await bench.run(bench.rng.randint(10, 30))
    await bench.drain(10000)
    bench.finish()
    assert all(p.answered == 0 for p in late)
    assert bench.counters["RX_HOLD_DROP"] == len(late)
    drops = [r for r in bench.logs if r["kind"] == LOG_RX_DROP]
    assert len(drops) + bench.log_lost == len(late) and all(r["code"] == CTR["RX_HOLD_DROP"] for r in drops)


@cocotb.test()
async def teardown_drains(dut):
    """Teardown in traffic: packets of the VI get NACK PROT, its writes drain, busy until then."""
    bench = await bring_up(dut, b_latency=(150, 250))
    bench.limit = 20000
    for _ in range(30):
        bench.write_packet(bench.rng.choice((1, 2)), length=bench.rng.randint(1, 300))
    await bench.run(150)
    assert bench.memory.outstanding()[1] > 0
    for packet in bench.packets:
        if packet.vi == 1 and not packet.answered:
            packet.fenced = True
            packet.expect = (1, Nack.PROT) if packet.verdict_ok else None
    bench.teardown = 1
    bench.vis[1].enabled = False
    mark = len(bench.td_busy)
    await bench.run(3)
    assert any(bench.td_busy[mark:]), "no teardown busy with writes of the VI outstanding"
    for _ in range(10):
        bench.write_packet(1)
        bench.write_packet(2)
    await bench.drain(15000)
    assert bench.td_busy[-1] == 0
    bench.finish()
    for packet in bench.packets:
        if packet.vi == 1 and packet.fenced and packet.answered:
            assert packet.answer == (1, Nack.PROT), hex(packet.tag)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with packets buffered, deciding and writing; a head in the first cycle after reset is taken."""
    bench = await bring_up(dut, b_latency=(20, 120), w_stall=0.2)
    bench.limit = 30000
    for _ in range(40):
        bench.write_packet(bench.rng.choice((1, 2, 3)))
    await bench.run(200)
    pending = list(bench.queue)
    bench.queue.clear()
    await bench.reset()
    for packet in pending:
        packet.lost = True
    post = bench.write_packet(2, length=100)
    await bench.run(1)
    assert bench.head_ready_after_reset[-1] == 1, "head not taken in the first cycle after reset"
    for vi in (1, 2, 3):
        bench.write_context(vi, True)
    for _ in range(40):
        bench.write_packet(bench.rng.choice((1, 2, 3)))
    await bench.drain(20000)
    bench.finish()
    assert post.answered == 1


@cocotb.test()
async def line_rate(dut):
    """Aligned 1 KiB writes back to back flow at one flit per cycle with B responses 60 cycles away."""
    bench = await bring_up(dut, b_latency=(50, 70), b_reorder=True)
    bench.limit = 20000
    count = 60
    for _ in range(count):
        bench.write_packet(bench.rng.choice((1, 2, 3)), length=1024, align=0)
    start = bench.cycle
    while bench.queue or bench.current is not None:
        await bench.step()
    cycles = bench.cycle - start
    await bench.drain(5000)
    bench.finish()
    assert cycles <= count * 17 + 20, f"{count} packets of 17 flits took {cycles} cycles"
    assert bench.rx_ready_low <= 20, bench.rx_ready_low
