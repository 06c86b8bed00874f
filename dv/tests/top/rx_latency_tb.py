import cocotb
from env.report import figure as record_figure
from goodput_tb import RX_LATENCY_MAX, check_slots, clean_bench, fake_packet, ring_of, slot_latencies
from rdma_tb import MBX_LOG2, asid_of, data_va

from khmodel import packet as pk

WRITE_FLITS = 17
MBX_FLITS = 2


async def train(bench, trains, writes=1):
    """Inject on VC0, back to back, 1 KiB WRITEs and then mailbox packets to VI 3 and VI 4 in turn.

    trains lists the number of mailbox packets behind each group of writes. Returns the payloads by VI.
    """
    for vi in (3, 4):
        bench.model.allow(1, asid_of(1, vi), ring_of(vi), 64 << MBX_LOG2)
    payloads = {3: [], 4: []}
    index = 0
    for n, count in enumerate(trains):
        start = 20 + 200 * n
        for w in range(writes):
            va = data_va(2, 0x400 * (writes * n + w), half=1)
            data = bench.rng.randbytes(1024)
            bench.memory(1).map(asid_of(1, 2), va, 1024)
            bench.model.expect_data(1, asid_of(1, 2), va, data)
            bench.fabric.inject(1, fake_packet(pk.WRITE, 2, index, data, va), delay=start + WRITE_FLITS * w)
            index += 1
        for m in range(count):
            vi = 3 + m % 2
            payloads[vi].append(bench.rng.randbytes(40 + m % 24))
            delay = start + WRITE_FLITS * writes + MBX_FLITS * m
            bench.fabric.inject(1, fake_packet(pk.MBX, vi, index, payloads[vi][-1]), delay=delay)
            index += 1
    await bench.h.cycles(200 * len(trains) + 200)
    return payloads


async def slots_behind_write(dut, seed, trains, writes=1):
    bench = clean_bench(dut, seed)
    await bench.setup(vis=range(1, 5), wait_quiet=True)
    payloads = await train(bench, trains, writes)
    await bench.finish()
    seen = {}
    for vi in (3, 4):
        packets, latencies = slot_latencies(bench, vi, len(payloads[vi]))
        check_slots(bench, vi, payloads[vi])
        seen[vi] = latencies
        for before, after in zip(packets, packets[1:]):
            assert after.delivered_head_cycle > before.delivered_tail_cycle
    worst = max(seen[3] + seen[4])
    record_figure(
        bench.log,
        "RXLAT mailbox trains %s behind %d x 1 KiB WRITE: worst %d cycles (target %d), VI 3 %s, VI 4 %s"
        % (trains, writes, worst, RX_LATENCY_MAX, seen[3], seen[4]),
    )
    assert worst <= RX_LATENCY_MAX, f"RX latency {worst} cycles"


@cocotb.test()
async def test_two_slots_behind_write(dut):
    await slots_behind_write(dut, 511, [2, 2, 2])


@cocotb.test()
async def test_four_slots_behind_write(dut):
    await slots_behind_write(dut, 512, [4, 3])


@cocotb.test()
async def test_eight_slots_behind_write(dut):
    await slots_behind_write(dut, 513, [8])


@cocotb.test()
async def test_twelve_slots_behind_two_writes(dut):
    await slots_behind_write(dut, 514, [12], writes=2)
