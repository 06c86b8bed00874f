"""kh_rx read chunks met by a teardown (one started by an ECC error, one that finds a chunk already
closing, one in the cycle of an open or the cycle after it), and back-to-back opens met by the timeout
scan."""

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


@cocotb.test()
async def teardown_after_open(dut):
    """Teardowns in the cycle of an open and in the cycle after it, of the chunk's own VI and of others."""
    bench = await bring_up(dut, b_latency=(4, 20))
    bench.limit = 8000
    for vi in (4, 5, 6):
        bench.add_vi(vi, 0x100 * vi, 0x50 + vi, pages=512)
    await bench.run(6)
    await wait_for(bench, lambda: len(bench.offers) >= 4, 100, "no offers")

    # Another VI torn down in the open cycle, then in the cycle after the next open
    mark = len(bench.td_busy)
    keep = [bench.open_chunk(3, chunk_va(bench, 3, 2, 0x30), 0xA00)]
    bench.teardown_vi(4)
    await bench.run(4)
    keep.append(bench.open_chunk(3, chunk_va(bench, 3, 3, 0x0), 0x500))
    await bench.step()
    bench.teardown_vi(5)
    await bench.run(12)
    assert not any(bench.td_busy[mark:]), "teardown busy held by an open chunk of another VI"
    for chunk in keep:
        await send_chunk(bench, chunk)
    await bench.drain(3000)
    await wait_for(bench, lambda: all(c.reported for c in keep), 200, "chunks of another VI not reported")

    # Own VI torn down in the open cycle, then in the cycle after the open, with an ECC teardown last.
    # The done records are held, so busy has to cover each chunk until its record is taken.
    dead = []
    for vi, later, ecc in ((1, False, False), (2, True, False), (6, True, True)):
        await wait_for(bench, lambda: bench.offers, 100, "no offers")
        bench.done_ready_p = 0.0
        chunk = bench.open_chunk(vi, chunk_va(bench, vi, 5, 0x200), 0x600)
        if later:
            await bench.step()
        mark = len(bench.td_busy)
        if ecc:
            ecc_teardown(bench, vi)
        else:
            bench.teardown_vi(vi)
        await bench.run(30)
        assert all(bench.td_busy[mark + 1:]), f"teardown busy of VI {vi} low before the done record was taken"
        assert not chunk.reported
        bench.done_ready_p = 1.0
        await wait_for(bench, lambda: chunk.reported, 20, f"chunk of torn-down VI {vi} not reported")
        await bench.run(3)
        assert bench.td_busy[-1] == 0, f"teardown busy of VI {vi} held after its done record"
        dead.append(chunk)

    bench.finish()
    assert [c.reported_status for c in keep] == [Status.OK, Status.OK]
    assert [c.reported_status for c in dead] == [Status.FLUSHED, Status.FLUSHED, Status.ECC]


@cocotb.test()
async def open_pairs_meet_scan(dut):
    """Two opens back to back, at every phase of the timeout scan: one times out on time, one closes OK."""
    bench = await bring_up(dut, b_latency=(4, 20))
    entries = int(dut.NUM_RCHUNK.value)
    timeout = 8 * entries  # long enough for the quick chunk's data
    bench.cfg["read_timeout"] = timeout
    bench.limit = 60 * entries * (timeout + entries)
    pairs = []
    for phase in range(entries):
        await wait_for(bench, lambda: len(bench.offers) >= 2, 200, "no offers")
        await wait_for(bench, lambda: bench.cycle % entries == phase, entries, "phase not reached")
        slow = bench.open_chunk(1, chunk_va(bench, 1, phase, 0x40), 0x800)
        quick = bench.open_chunk(2, chunk_va(bench, 2, phase, 0x10), 0x400)
        opened = bench.cycle + 1
        await bench.run(3)
        await send_chunk(bench, quick)
        await wait_for(bench, lambda: slow.reported and quick.reported, 4 * (timeout + entries),
                       f"pair of phase {phase} not reported")
        slow.state, slow.status = "closing", Status.TIMEOUT
        slow.settle()
        pairs.append((phase, opened, slow, quick))
        await bench.drain(500)

    bench.finish()
    # The scan reaches a chunk at most NUM_RCHUNK + 2 cycles after its timeout, and the done
    # register adds up to two cycles
    for phase, opened, slow, quick in pairs:
        assert slow.reported_status == Status.TIMEOUT, f"phase {phase}: {slow.reported_status}"
        assert quick.reported_status == Status.OK, f"phase {phase}: {quick.reported_status}"
        late = slow.done_cycle - opened - timeout
        assert 0 < late <= entries + 4, f"phase {phase}: timeout reported {late} cycles after READ_TIMEOUT"
