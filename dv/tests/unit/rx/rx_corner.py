"""kh_rx read chunks met by a teardown: one started by an ECC error, and one that finds a chunk
already closing."""

import cocotb

from env.packet import Nack, Status
from rx_read_cases import bring_up, chunk_va, send_chunk, wait_for

TEARDOWN_ECC = 1 << 9  # above the valid bit that the bench adds


def ecc_teardown(bench, vi):
    """Teardown pulse next cycle with ecc set. Open chunks of the VI then end with ECC."""
    bench.teardown_vi(vi)
    bench.teardown = vi | TEARDOWN_ECC
    for chunk in bench.chunks.values():
        if chunk.vi == vi and chunk.status == Status.FLUSHED:
            chunk.status = Status.ECC


@cocotb.test()
async def read_teardown_ecc(dut):
    bench = await bring_up(dut, b_latency=(150, 250))
    bench.limit = 20000
    await wait_for(bench, lambda: len(bench.offers) >= 3, 100, "no offers")
    victim = [bench.open_chunk(1, chunk_va(bench, 1, 5 + k, 0x30), 0x1800) for k in range(2)]
    keep = bench.open_chunk(2, chunk_va(bench, 2, 5, 0x10), 0x800)
    await bench.run(2)
    for chunk in victim + [keep]:
        await send_chunk(bench, chunk)
    await bench.run(120)
    assert bench.memory.outstanding()[1] > 0

    ecc_teardown(bench, 1)
    mark = len(bench.td_busy)
    await bench.run(3)
    assert any(bench.td_busy[mark:]), "no teardown busy with read writes outstanding"
    late = bench.read_resp(victim[1], *bench.chunk_pieces(victim[1])[0])
    await bench.drain(4000)
    await wait_for(bench, lambda: all(c.reported for c in victim + [keep]), 500, "chunks not reported")
    await bench.run(5)
    assert bench.td_busy[-1] == 0
    bench.finish()
    assert late.answer == (1, Nack.PROT)
    assert [c.reported_status for c in victim] == [Status.ECC, Status.ECC]
    assert keep.reported_status == Status.OK


@cocotb.test()
async def teardown_meets_closing(dut):
    bench = await bring_up(dut, b_latency=(4, 20))
    bench.limit = 8000
    await wait_for(bench, lambda: len(bench.offers) >= 2, 100, "no offers")

    # The done record of another VI's chunk is held, so a finished chunk of VI 1 waits for the
    # record port when its teardown comes
    bench.done_ready_p = 0.0
    ahead = bench.open_chunk(3, chunk_va(bench, 3, 2, 0x0), 0x400)
    closing = bench.open_chunk(1, chunk_va(bench, 1, 2, 0x10), 0x600)
    await bench.run(2)
    for chunk in (ahead, closing):
        await send_chunk(bench, chunk)
        await bench.drain(2000)
    assert not ahead.reported and not closing.reported

    bench.teardown_vi(1)
    mark = len(bench.td_busy)
    await bench.run(40)
    assert all(bench.td_busy[mark + 1:]), "teardown done with a record of the VI not taken"

    bench.done_ready_p = 1.0
    await wait_for(bench, lambda: ahead.reported and closing.reported, 40, "records not taken")
    await bench.run(3)
    assert bench.td_busy[-1] == 0
    bench.finish()
    assert ahead.reported_status == Status.OK and closing.reported_status == Status.OK
