"""kh_axi_m unit tests: mixed clients, control priority, ID pool limit, faults, latency and reset."""

import cocotb

from axi_m_bench import CONTROL_LATENCY, Bench
from env.packet import PAGE_BYTES, MemFault

SEED = 31


def random_burst(bench, writer, page):
    beats = bench.rng.randint(1, 16)
    offset = bench.rng.randint(0, 64 - beats)
    writer.add(writer.base + page * PAGE_BYTES + offset * 64, beats)


def random_read(bench, reader, pages):
    beats = bench.rng.randint(1, 16)
    offset = bench.rng.randint(0, 64 - beats)
    page = bench.rng.randrange(pages)
    reader.add(reader.base + page * PAGE_BYTES + offset * 64, beats - 1)


async def bring_up(dut, seed=SEED, **memory_args):
    bench = Bench(dut, seed, **memory_args)
    bench.start()
    await bench.reset()
    return bench


@cocotb.test()
async def mixed_clients(dut):
    """Every client at random with stalls on every channel and responses out of order."""
    bench = await bring_up(dut, read_latency=(4, 60), b_latency=(2, 50), aw_stall=0.2, w_stall=0.2,
                           ar_stall=0.2, r_gap=0.1)
    bench.limit = 40000
    pages = 8
    for reader in bench.readers:
        bench.fill_read_region(reader, pages)
        for _ in range(120):
            random_read(bench, reader, pages)
    for writer in bench.writers:
        bench.map_write_region(writer, 200)
        for page in range(120):
            random_burst(bench, writer, page)
    await bench.drain(30000)
    assert all(r.done == 120 for r in bench.readers), [r.done for r in bench.readers]
    assert all(w.done == 120 for w in bench.writers), [w.done for w in bench.writers]
    bench.finish()


@cocotb.test()
async def id_pool_limit(dut):
    """Slow responses fill the pool: exactly 32 reads and 32 writes outstanding, never more."""
    bench = await bring_up(dut, read_latency=(300, 320), b_latency=(300, 320))
    bench.limit = 20000
    for reader in bench.readers:
        bench.fill_read_region(reader, 1)
        for _ in range(60):
            reader.add(reader.base + bench.rng.randrange(64) * 64, 0)
    for writer in bench.writers:
        bench.map_write_region(writer, 60)
        for page in range(40):
            writer.add(writer.base + page * PAGE_BYTES, 1)
    await bench.drain(15000)
    assert bench.max_out == [32, 32], f"outstanding peak {bench.max_out}"
    bench.finish()


@cocotb.test()
async def bulk_leaves_control_room(dut):
    """Bulk clients alone stop short of the pool, so a control request never waits for an ID."""
    bench = await bring_up(dut, read_latency=(300, 320), b_latency=(300, 320))
    bench.limit = 20000
    bulk_reader = bench.readers[1]
    bulk_writer = bench.writers[2]
    bench.fill_read_region(bulk_reader, 1)
    for _ in range(60):
        bulk_reader.add(bulk_reader.base + bench.rng.randrange(64) * 64, 0)
    bench.map_write_region(bulk_writer, 60)
    for page in range(50):
        bulk_writer.add(bulk_writer.base + page * PAGE_BYTES, 1)
    await bench.run(200)
    assert bench.max_out == [28, 28], f"bulk peak {bench.max_out}"
    control = bench.writers[0]
    bench.map_write_region(control, 4)
    control.add(control.base, 1, full=True)
    await bench.run(10)
    assert bench.latencies and max(bench.latencies) <= CONTROL_LATENCY, bench.latencies
    await bench.drain(15000)
    bench.finish()


@cocotb.test()
async def fault_codes(dut):
    """Fault codes from RUSER and BUSER, SLVERR with code 0, and a read fault on a middle beat."""
    bench = await bring_up(dut, read_latency=(4, 20), b_latency=(2, 20), fault_resp=2)
    bench.limit = 20000
    mem = bench.memory
    reader = bench.readers[1]
    bench.fill_read_region(reader, 8)
    codes = {1: MemFault.PAGE, 2: MemFault.PERM, 3: MemFault.OTHER}
    for page, code in codes.items():
        mem.set_fault(reader.asid, reader.base + page * PAGE_BYTES, code, "r")
        bench.read_faults[(reader.asid, (reader.base >> 12) + page)] = code
    mem.err0_pages.add((reader.asid, (reader.base >> 12) + 4))
    mem.beat_faults[(reader.asid, (reader.base >> 12) + 5)] = (3, MemFault.PAGE)
    mem.beat_faults[(reader.asid, (reader.base >> 12) + 6)] = (0, MemFault.PERM)
    for page in range(7):
        reader.add(reader.base + page * PAGE_BYTES, 9)
        reader.add(reader.base + page * PAGE_BYTES + 0x800, 0)

    writer = bench.writers[2]
    bench.map_write_region(writer, 8)
    for page, code in codes.items():
        mem.set_fault(writer.asid, writer.base + page * PAGE_BYTES, code, "w")
        bench.write_faults[(writer.asid, (writer.base >> 12) + page)] = code
    mem.err0_pages.add((writer.asid, (writer.base >> 12) + 4))
    for page in range(6):
        writer.add(writer.base + page * PAGE_BYTES + 0x40, 4)
    await bench.drain(10000)
    assert reader.done == 14 and writer.done == 6
    bench.finish()


@cocotb.test()
async def control_latency(dut):
    """A control write with its beat ready reaches AWVALID within two cycles behind bulk streams."""
    bench = await bring_up(dut, read_latency=(20, 40), b_latency=(10, 40))
    bench.limit = 30000
    bulk = bench.writers[2]
    bench.map_write_region(bulk, 200)
    for page in range(150):
        bulk.add(bulk.base + page * PAGE_BYTES, 16)
    for writer in bench.writers[:2]:
        bench.map_write_region(writer, 100)
    await bench.run(50)
    for page in range(60):
        writer = bench.writers[page % 2]
        writer.add(writer.base + page * PAGE_BYTES + 0x100, 1)
        await bench.run(bench.rng.randint(3, 30))
    await bench.drain(20000)
    assert len(bench.latencies) == 60, len(bench.latencies)
    assert max(bench.latencies) <= CONTROL_LATENCY, f"control AW latency {max(bench.latencies)}"
    bench.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with every channel busy, then a request in the first cycle after reset is taken."""
    bench = await bring_up(dut, read_latency=(10, 60), b_latency=(5, 60), w_stall=0.1)
    bench.limit = 30000
    for reader in bench.readers:
        bench.fill_read_region(reader, 4)
        for _ in range(40):
            random_read(bench, reader, 4)
    for writer in bench.writers:
        bench.map_write_region(writer, 200)
        for page in range(40):
            random_burst(bench, writer, page)
    await bench.run(150)
    assert bench.memory.outstanding() != (0, 0)
    for reader in bench.readers:
        reader.queue.clear()
    for writer in bench.writers:
        writer.pending.clear()
    bench.writers[0].add(bench.writers[0].base + 150 * PAGE_BYTES, 1)
    bench.readers[0].add(bench.readers[0].base, 3)
    await bench.reset()
    await bench.run(2)
    first = bench.grants_after_reset[-2]
    assert first[0] == 1 and first[1] == 1 and first[2] == 1, f"first cycle after reset {first}"
    for page in range(41, 80):
        random_burst(bench, bench.writers[2], page)
    for _ in range(20):
        random_read(bench, bench.readers[1], 4)
    await bench.drain(20000)
    bench.finish()
