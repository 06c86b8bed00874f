"""kh_rx read path tests: served READ_REQ, READ_RESP placement and bitmaps, stale and lost answers, closes."""

import cocotb

from env.packet import Nack, Status
from rx_bench import CHUNK_BYTES, Bench

SEED = 58
PDID = {1: 0x111, 2: 0x222, 3: 0x333, 4: 0x444}
ASID = {1: 0x51, 2: 0x52, 3: 0x53, 4: 0x54}
OFFSETS = (0x0, 0x10, 0x30, 0x200, 0x3C0)


async def bring_up(dut, seed=SEED, vis=(1, 2, 3), **args):
    bench = Bench(dut, seed, int(dut.NUM_VI.value), **args)
    bench.start()
    bench.in_reset = True
    await bench.run(5)
    bench.in_reset = False
    bench.since_reset = 0
    for vi in vis:
        bench.add_vi(vi, PDID[vi], ASID[vi], pages=512)
    await bench.run(len(vis) + 4)
    return bench


def chunk_va(bench, vi, number, offset):
    return bench.vis[vi].base + number * CHUNK_BYTES + offset


async def send_chunk(bench, chunk, shuffle=True):
    pieces = bench.chunk_pieces(chunk)
    if shuffle:
        bench.rng.shuffle(pieces)
    return [bench.read_resp(chunk, offset, length) for offset, length in pieces]


async def wait_for(bench, condition, limit, text):
    for _ in range(limit):
        if condition():
            return
        await bench.step()
    raise AssertionError(f"watchdog: {text} after {limit} cycles")


@cocotb.test()
async def read_request_serve(dut):
    """READ_REQ is served with a job and an ACK, refused with PROT or, without a free job slot, BUSY."""
    bench = await bring_up(dut, b_latency=(2, 20))
    bench.limit = 20000
    bench.job_ready_p = 0.5
    bench.ans_ready_p = 0.8
    bench.add_vi(4, PDID[4], ASID[4], enable=False)
    await bench.run(3)
    for number in range(120):
        roll = bench.rng.random()
        if roll < 0.15:
            bench.read_request(1, pdid=PDID[1] ^ 0x40)
        elif roll < 0.2:
            bench.read_request(4)
        elif roll < 0.7:
            bench.read_request(bench.rng.choice((1, 2, 3)), length=bench.rng.choice((1, 0x10000, None)))
        else:
            bench.write_packet(bench.rng.choice((1, 2)))
        if bench.rng.random() < 0.3:
            await bench.run(bench.rng.randint(1, 8))
    await bench.drain(15000)
    bench.finish()
    reqs = [p for p in bench.packets if p.opcode == 3 and p.answered]
    assert any(p.answer == (0, 0) for p in reqs) and any(p.answer == (1, Nack.BUSY) for p in reqs)
    assert any(p.answer == (1, Nack.PROT) for p in reqs)
    assert len(bench.jobs_seen()) == sum(1 for p in reqs if p.answer == (0, 0))


@cocotb.test()
async def read_placement(dut):
    """Chunks of 1 B to 64 KiB at local offsets 0x0 to 0x3C0 land exactly and close OK once."""
    bench = await bring_up(dut, b_latency=(4, 60), w_stall=0.1, aw_stall=0.1)
    bench.limit = 80000
    bench.ans_ready_p = 0.8
    bench.done_ready_p = 0.6
    await wait_for(bench, lambda: len(bench.offers) >= 4, 100, "no offers")
    number = 0
    for offset in OFFSETS:
        for length in (1, 0x40 - (offset % 0x40), 0x400, 0x1234, CHUNK_BYTES - offset):
            vi = bench.rng.choice((1, 2, 3))
            await wait_for(bench, lambda: bench.offers, 5000, "no free read entry")
            chunk = bench.open_chunk(vi, chunk_va(bench, vi, number, offset), length)
            number += 1
            await bench.run(2)
            await send_chunk(bench, chunk)
            if bench.rng.random() < 0.5:
                await bench.run(bench.rng.randint(1, 50))
    await bench.drain(60000)
    await wait_for(bench, lambda: all(c.reported for c in bench.all_chunks), 3000, "chunks not reported")
    bench.finish()
    assert all(c.reported_status == Status.OK for c in bench.all_chunks)


@cocotb.test()
async def duplicates_and_stale(dut):
    """A duplicate READ_RESP is written and ACKed twice and the chunk closes once, later copies are STALE."""
    bench = await bring_up(dut, b_latency=(4, 40))
    bench.limit = 20000
    await wait_for(bench, lambda: len(bench.offers) >= 2, 100, "no offers")
    chunk = bench.open_chunk(1, chunk_va(bench, 1, 0, 0x200), 0x900)
    other = bench.open_chunk(2, chunk_va(bench, 2, 0, 0x30), 0x100)
    await bench.run(2)
    pieces = bench.chunk_pieces(chunk)
    first = bench.read_resp(chunk, *pieces[0])
    await bench.drain(2000)
    bench.resend(first)
    await bench.drain(2000)
    assert first.answer == (0, 0) and bench.packets[-1].answer == (0, 0)
    assert chunk.reported == 0
    # Outside the chunk, wrong generation and an entry never opened: STALE, nothing written
    bench.read_resp(chunk, 0, 0x10, va=chunk.va - 0x10)
    bench.read_resp(chunk, 0x400, 0x10, read_tag=chunk.read_tag + (1 << 8))
    closed_index = next(i for i in range(16) if i not in (chunk.index, other.index))
    bench.read_resp(chunk, 0x400, 0x10, read_tag=closed_index)
    await bench.drain(2000)
    for offset, length in pieces[1:]:
        bench.read_resp(chunk, offset, length)
    await bench.drain(4000)
    await wait_for(bench, lambda: chunk.reported, 500, "chunk not reported")
    stale = bench.read_resp(chunk, *pieces[-1])
    await bench.drain(2000)
    assert stale.answer == (1, Nack.STALE)
    await send_chunk(bench, other)
    await bench.drain(2000)
    await wait_for(bench, lambda: other.reported, 500, "other chunk not reported")
    bench.finish()
    assert chunk.reported == 1 and chunk.reported_status == Status.OK


@cocotb.test()
async def wrong_incarnation(dut):
    """A READ_RESP for another incarnation is dropped without answer or write, and counted."""
    bench = await bring_up(dut, b_latency=(4, 40))
    bench.limit = 20000
    await wait_for(bench, lambda: bench.offers, 100, "no offers")
    chunk = bench.open_chunk(3, chunk_va(bench, 3, 1, 0x10), 0x500)
    await bench.run(2)
    pieces = bench.chunk_pieces(chunk)
    ghosts = [bench.read_resp(chunk, offset, length, inc=bench.cfg["incarnation"] ^ 0x100) for offset, length in pieces]
    await bench.drain(2000)
    assert all(not g.answered for g in ghosts) and chunk.reported == 0
    for offset, length in pieces:
        bench.read_resp(chunk, offset, length)
    await bench.drain(3000)
    await wait_for(bench, lambda: chunk.reported, 500, "chunk not reported")
    bench.finish()


@cocotb.test()
async def read_err_closes(dut):
    """READ_ERR closes an open chunk with its code once its writes drain; stray READ_ERRs are ignored."""
    bench = await bring_up(dut, b_latency=(150, 200))
    bench.limit = 20000
    await wait_for(bench, lambda: len(bench.offers) >= 2, 100, "no offers")
    chunk = bench.open_chunk(1, chunk_va(bench, 1, 2, 0x3C0), 0x1000)
    await bench.run(2)
    pieces = bench.chunk_pieces(chunk)
    bench.read_err(chunk, Status.SRC_FAULT, inc=bench.cfg["incarnation"] ^ 1)
    bench.read_err(chunk, Status.SRC_FAULT, read_tag=chunk.read_tag + (1 << 8))
    inflight = bench.read_resp(chunk, *pieces[0])
    await bench.run(60)
    bench.read_err(chunk, Status.SRC_FAULT)
    await bench.run(20)
    late = bench.read_resp(chunk, *pieces[1])
    await bench.drain(3000)
    await wait_for(bench, lambda: chunk.reported, 500, "chunk not reported")
    assert inflight.answer == (0, 0) and late.answer == (1, Nack.STALE)
    assert chunk.done_cycle > inflight.decided_cycle + 100, "closed before the outstanding write drained"
    bench.finish()
    assert chunk.reported_status == Status.SRC_FAULT


@cocotb.test()
async def read_timeout(dut):
    """A chunk open longer than READ_TIMEOUT closes with TIMEOUT, a complete one before it closes OK."""
    bench = await bring_up(dut, b_latency=(4, 20))
    bench.limit = 20000
    bench.cfg["read_timeout"] = 600
    await wait_for(bench, lambda: len(bench.offers) >= 2, 100, "no offers")
    slow = bench.open_chunk(2, chunk_va(bench, 2, 3, 0x10), 0x2000)
    quick = bench.open_chunk(2, chunk_va(bench, 2, 4, 0x0), 0x400)
    opened = bench.cycle
    await bench.run(2)
    bench.read_resp(slow, *bench.chunk_pieces(slow)[0])
    await send_chunk(bench, quick)
    await bench.drain(400)
    await wait_for(bench, lambda: quick.reported, 200, "quick chunk not reported")
    assert not slow.reported
    await wait_for(bench, lambda: bench.cycle > opened + 600 + 40, 1000, "no time")
    slow.state, slow.status = "closing", Status.TIMEOUT
    slow.settle()
    await wait_for(bench, lambda: slow.reported, 200, "timeout not reported")
    assert slow.done_cycle >= opened + 600
    stale = bench.read_resp(slow, *bench.chunk_pieces(slow)[1])
    await bench.drain(1000)
    assert stale.answer == (1, Nack.STALE)
    bench.finish()


@cocotb.test()
async def answer_slot_exhaustion(dut):
    """With answers blocked, VC1 keeps taking READ_RESP and drops those without an answer slot."""
    bench = await bring_up(dut, b_latency=(4, 20))
    bench.limit = 30000
    await wait_for(bench, lambda: len(bench.offers) >= 3, 100, "no offers")
    chunks = [bench.open_chunk(vi, chunk_va(bench, vi, 5, 0x30), 0x3000) for vi in (1, 2, 3)]
    await bench.run(3)
    bench.ans_ready_p = 0.0
    sent = []
    for chunk in chunks:
        sent += await send_chunk(bench, chunk)
    for packet in sent:
        packet.may_drop = True
    for _ in range(6):
        bench.write_packet(1, length=200)
    await wait_for(bench, lambda: not bench.queue1 and bench.current1 is None, 2000, "VC1 input waited")
    await bench.run(100)
    assert bench.rx1_ready_low == 0, f"VC1 ready low for {bench.rx1_ready_low} cycles"
    bench.ans_ready_p = 1.0
    await bench.drain(3000)
    dropped = [p for p in sent if not p.answered]
    assert dropped and bench.counters["RESP_NO_ACK_SLOT"] == len(dropped)
    assert not any(p.chunk.reported for p in dropped)
    # The owner resends what was dropped
    for packet in dropped:
        bench.read_resp(packet.chunk, packet.va - packet.chunk.va, packet.length, payload=packet.payload)
    await bench.drain(3000)
    await wait_for(bench, lambda: all(c.reported for c in chunks), 500, "chunks not reported")
    bench.finish()


@cocotb.test()
async def read_teardown(dut):
    """Teardown closes the VI's chunks FLUSHED after their writes drain; its READ_REQ and READ_RESP get PROT."""
    bench = await bring_up(dut, b_latency=(150, 250))
    bench.limit = 20000
    await wait_for(bench, lambda: len(bench.offers) >= 4, 100, "no offers")
    victim = [bench.open_chunk(1, chunk_va(bench, 1, 6 + k, 0x200), 0x2000) for k in range(2)]
    keep = bench.open_chunk(2, chunk_va(bench, 2, 6, 0x0), 0x1000)
    await bench.run(2)
    for chunk in victim + [keep]:
        await send_chunk(bench, chunk)
    await bench.run(120)
    assert bench.memory.outstanding()[1] > 0
    bench.teardown_vi(1)
    mark = len(bench.td_busy)
    await bench.run(3)
    assert any(bench.td_busy[mark:]), "no teardown busy with read writes outstanding"
    late = bench.read_resp(victim[0], *bench.chunk_pieces(victim[0])[0])
    req = bench.read_request(1)
    await bench.drain(4000)
    await wait_for(bench, lambda: all(c.reported for c in victim + [keep]), 500, "chunks not reported")
    await bench.run(5)
    assert bench.td_busy[-1] == 0
    assert late.answer == (1, Nack.PROT) and req.answer == (1, Nack.PROT)
    # An entry opened for the disabled VI closes at once
    await wait_for(bench, lambda: bench.offers, 100, "no offers")
    dead = bench.open_chunk(1, chunk_va(bench, 1, 9, 0), 0x400)
    await wait_for(bench, lambda: dead.reported, 200, "open for a disabled VI not reported")
    bench.finish()
    assert all(c.reported_status == Status.FLUSHED for c in victim + [dead])
    assert keep.reported_status == Status.OK


@cocotb.test()
async def open_meets_teardown(dut):
    """A chunk opened in the cycle of a teardown pulse, for another VI and then for its own."""
    bench = await bring_up(dut, b_latency=(4, 20))
    bench.limit = 8000
    await wait_for(bench, lambda: len(bench.offers) >= 2, 100, "no offers")

    # Teardown of another VI
    keep = bench.open_chunk(3, chunk_va(bench, 3, 4, 0x10), 0x900)
    bench.teardown_at(bench.cycle + 1, 2)
    await bench.run(12)
    assert not any(bench.td_busy[-8:]), "teardown busy held by an open chunk of another VI"
    await send_chunk(bench, keep)
    await bench.drain(3000)
    await wait_for(bench, lambda: keep.reported, 200, "chunk of another VI not reported")

    # Teardown of its own VI
    # The done record is held back so that busy has to cover it for many cycles.
    bench.done_ready_p = 0.0
    dead = bench.open_chunk(1, chunk_va(bench, 1, 4, 0x200), 0x600)
    bench.teardown_at(bench.cycle + 1, 1)
    mark = len(bench.td_busy)
    await bench.run(20)
    late = bench.read_resp(dead, *bench.chunk_pieces(dead)[0])
    await bench.drain(2000)
    assert not dead.reported
    assert all(bench.td_busy[mark + 1:]), "teardown busy fell before the done record was taken"

    # Done record taken
    bench.done_ready_p = 1.0
    await wait_for(bench, lambda: dead.reported, 20, "open for a torn-down VI not reported")
    await bench.run(3)
    assert bench.td_busy[-1] == 0
    bench.finish()
    assert late.answer == (1, Nack.PROT)
    assert dead.reported_status == Status.FLUSHED and keep.reported_status == Status.OK


@cocotb.test()
async def read_resp_disabled_vi(dut):
    """A READ_RESP for a torn-down VI gets PROT before any chunk check, after the incarnation check."""
    bench = await bring_up(dut, b_latency=(4, 40))
    bench.limit = 20000
    await wait_for(bench, lambda: len(bench.offers) >= 2, 100, "no offers")
    victim = bench.open_chunk(2, chunk_va(bench, 2, 3, 0x30), 0x1800)
    keep = bench.open_chunk(1, chunk_va(bench, 1, 3, 0x0), 0x800)
    await bench.run(2)
    pieces = bench.chunk_pieces(victim)
    for offset, length in pieces[:2]:
        bench.read_resp(victim, offset, length)
    await bench.drain(2000)

    # Teardown in the middle of the stream
    streamed = await send_chunk(bench, victim)
    await bench.run(6)
    bench.teardown_vi(2)
    await bench.drain(4000)
    assert any(p.answer == (1, Nack.PROT) for p in streamed)

    # Every later READ_RESP of the VI: PROT whether it matches a chunk or not
    late = [bench.read_resp(victim, offset, length) for offset, length in pieces]
    wrong_tag = bench.read_resp(victim, 0, 0x10, read_tag=victim.read_tag + (1 << 8))
    outside = bench.read_resp(victim, 0, 0x10, va=victim.va - 0x10)
    ghost = bench.read_resp(victim, *pieces[0], inc=bench.cfg["incarnation"] ^ 0x40)
    other_stale = bench.read_resp(keep, 0, 0x10, read_tag=keep.read_tag + (1 << 8))
    await bench.drain(4000)
    assert all(p.answer == (1, Nack.PROT) for p in late + [wrong_tag, outside])
    assert not ghost.answered
    assert other_stale.answer == (1, Nack.STALE)
    await send_chunk(bench, keep)
    await bench.drain(3000)
    await wait_for(bench, lambda: victim.reported and keep.reported, 500, "chunks not reported")
    bench.finish()
    assert victim.reported_status == Status.FLUSHED and keep.reported_status == Status.OK
    assert bench.counters["NACK_PROT_TX"] >= len(late) + 2


@cocotb.test()
async def read_reset(dut):
    """Reset with reads in flight; VC1 takes a head in the first cycle after, old answers stay dead."""
    bench = await bring_up(dut, b_latency=(20, 80))
    bench.limit = 20000
    await wait_for(bench, lambda: len(bench.offers) >= 3, 100, "no offers")
    chunks = [bench.open_chunk(vi, chunk_va(bench, vi, 10, 0x10), 0x1800) for vi in (1, 2, 3)]
    await bench.run(2)
    for chunk in chunks:
        await send_chunk(bench, chunk)
    await bench.run(60)
    bench.queue1.clear()
    old_inc = bench.cfg["incarnation"]
    await bench.reset()
    bench.cfg["incarnation"] = old_inc + 1
    ghost_chunk = chunks[0]
    ghost = bench.read_resp(ghost_chunk, 0, 0x10, inc=old_inc)
    await bench.run(1)
    assert int(dut.o_rx1_ready.value) == 1
    for vi in (1, 2, 3):
        bench.write_context(vi, True)
    await wait_for(bench, lambda: bench.offers, 100, "no offers after reset")
    fresh = bench.open_chunk(1, chunk_va(bench, 1, 12, 0x3C0), 0x800)
    await bench.run(2)
    assert (fresh.index, fresh.gen) == (0, 0)
    stale_twin = bench.read_resp(fresh, 0, 0x40, inc=old_inc)
    await bench.drain(3000)
    assert not ghost.answered and not stale_twin.answered
    await send_chunk(bench, fresh)
    await bench.drain(3000)
    await wait_for(bench, lambda: fresh.reported, 500, "fresh chunk not reported")
    bench.finish()


@cocotb.test()
async def chunk_abort(dut):
    """An abort from kh_rel closes its open chunk with the status once accepted writes drain, and an
    abort for another message, an entry out of range or a chunk already closed changes nothing."""
    bench = await bring_up(dut, b_latency=(120, 160))
    bench.limit = 30000
    bench.done_ready_p = 0.7
    await wait_for(bench, lambda: len(bench.offers) >= 4, 100, "no offers")

    # Nothing outstanding: the chunk closes at once and later pieces are STALE
    idle = bench.open_chunk(1, chunk_va(bench, 1, 20, 0x200), 0xC00)
    await bench.run(2)
    pieces = bench.chunk_pieces(idle)
    first = bench.read_resp(idle, *pieces[0])
    await bench.drain(2000)
    bench.abort(idle, Status.PROT)
    await wait_for(bench, lambda: idle.reported, 40, "idle chunk not closed by its abort")
    late = bench.read_resp(idle, *pieces[1])
    await bench.drain(2000)
    assert first.answer == (0, 0) and late.answer == (1, Nack.STALE)

    # Writes outstanding: the close waits for their B responses
    busy = bench.open_chunk(2, chunk_va(bench, 2, 20, 0x30), 0x1000)
    await bench.run(2)
    sent = await send_chunk(bench, busy)
    await wait_for(bench, lambda: all(p.expect is not None for p in sent), 400, "no verdicts")
    await bench.run(10)
    assert bench.memory.outstanding()[1] > 0, "writes already drained"
    bench.abort(busy, Status.TIMEOUT)
    aborted = bench.cycle
    await bench.drain(3000)
    await wait_for(bench, lambda: busy.reported, 200, "busy chunk not reported")
    assert busy.done_cycle > aborted + 60, "closed before its accepted writes drained"
    assert all(p.answer == (0, 0) for p in sent)

    # Aborts that miss: other message, other generation, index out of range
    kept = bench.open_chunk(3, chunk_va(bench, 3, 20, 0x10), 0x800)
    await bench.run(2)
    bench.abort(kept, Status.PROT, msg_slot=(kept.slot + 1) % 256)
    bench.abort(kept, Status.PROT, delay=1, msg_gen=(kept.msg_gen + 1) % 0x10000)
    bench.abort(kept, Status.PROT, delay=2, index=200)
    bench.abort(kept, Status.PROT, delay=3, index=(kept.index + 1) % int(dut.NUM_RCHUNK.value))
    await bench.run(10)
    await send_chunk(bench, kept)
    await bench.drain(3000)
    await wait_for(bench, lambda: kept.reported, 200, "kept chunk not reported")

    # A chunk already closed, then the same entry reopened for another message
    await wait_for(bench, lambda: bench.offers, 200, "no offers")
    done = bench.open_chunk(1, chunk_va(bench, 1, 21, 0x0), 0x400)
    await bench.run(2)
    await send_chunk(bench, done)
    await bench.drain(2000)
    await wait_for(bench, lambda: done.reported, 200, "chunk not reported")
    bench.abort(done, Status.PROT)
    await bench.run(20)
    await wait_for(bench, lambda: any(i == done.index for i, _ in bench.offers), 2000, "entry not offered again")
    while bench.offers[0][0] != done.index:
        bench.offers.rotate(-1)
    again = bench.open_chunk(1, chunk_va(bench, 1, 22, 0x40), 0x800)
    await bench.run(2)
    bench.abort(done, Status.PROT)
    await send_chunk(bench, again)
    await bench.drain(3000)
    await wait_for(bench, lambda: again.reported, 200, "reopened chunk not reported")
    bench.finish()
    assert idle.reported_status == Status.PROT and busy.reported_status == Status.TIMEOUT
    assert kept.reported_status == Status.OK and done.reported == 1 and done.reported_status == Status.OK
    assert again.index == done.index and again.reported_status == Status.OK


@cocotb.test()
async def chunk_abort_later_chunk(dut):
    """A chunk closes OK and its entry reopens for a later chunk of the same READ, with the same
    message slot and generation. An abort of the closed chunk's READ_REQ then changes nothing,
    nor does one with a generation that the later chunk does not have, and the later chunk
    closes OK on its data."""
    bench = await bring_up(dut, b_latency=(20, 60))
    bench.limit = 20000
    await wait_for(bench, lambda: len(bench.offers) >= 2, 100, "no offers")
    slot, msg_gen = 7, 0x2468
    first = bench.open_chunk(1, chunk_va(bench, 1, 30, 0x80), 0x900, slot=slot, msg_gen=msg_gen)
    await bench.run(2)
    await send_chunk(bench, first)
    await bench.drain(2000)
    await wait_for(bench, lambda: first.reported, 200, "first chunk not reported")

    await wait_for(bench, lambda: any(i == first.index for i, _ in bench.offers), 2000, "entry not offered again")
    while bench.offers[0][0] != first.index:
        bench.offers.rotate(-1)
    later = bench.open_chunk(1, chunk_va(bench, 1, 31, 0x40), 0xA00, slot=slot, msg_gen=msg_gen)
    await bench.run(2)
    assert later.index == first.index and later.gen != first.gen
    bench.abort(first, Status.TIMEOUT)
    bench.abort(later, Status.TIMEOUT, delay=1, gen=(later.gen + 1) & 0xFFFF)
    await bench.run(10)
    await send_chunk(bench, later)
    await bench.drain(3000)
    await wait_for(bench, lambda: later.reported, 200, "later chunk not reported")
    bench.finish()
    assert first.reported == 1 and first.reported_status == Status.OK
    assert later.reported == 1 and later.reported_status == Status.OK, \
        f"later chunk closed with {later.reported_status} by the closed chunk's abort"


@cocotb.test()
async def abort_races_last_resp(dut):
    """An abort lands from before to after the verdict of a chunk's last READ_RESP. The chunk
    closes once, with OK only when every piece was ACKed, and with the abort status whenever
    the last piece was refused STALE."""
    bench = await bring_up(dut, b_latency=(4, 30))
    bench.limit = 40000
    bench.done_ready_p = 0.8
    outcomes = []
    for trial, offset in enumerate(range(-2, 90, 4)):
        await wait_for(bench, lambda: bench.offers, 2000, "no offers")
        chunk = bench.open_chunk(1 + trial % 3, chunk_va(bench, 1 + trial % 3, trial, 0x3C0), 0x600)
        await bench.run(2)
        pieces = bench.chunk_pieces(chunk)
        head = [bench.read_resp(chunk, offset_, length) for offset_, length in pieces[:-1]]
        await bench.drain(2000)
        last = bench.read_resp(chunk, *pieces[-1])
        last.race = True
        last.abort_race = (offset, Status.FAULT)
        await bench.drain(2000)
        await wait_for(bench, lambda: chunk.reported, 500, "raced chunk not reported")
        await bench.run(5)
        assert chunk.reported == 1
        if last.answer == (1, Nack.STALE):
            assert chunk.reported_status == Status.FAULT, f"offset {offset}: STALE piece but {chunk.reported_status}"
        else:
            assert last.answer == (0, 0) and all(p.answer == (0, 0) for p in head)
            assert chunk.reported_status in (Status.OK, Status.FAULT)
            assert getattr(last, "at_done", last.payload) == last.payload, f"offset {offset}: closed before the write"
        outcomes.append((offset, last.answer, chunk.reported_status))
        # The reference follows what was seen, which the checks above have bounded
        chunk.state, chunk.status = "closed", chunk.reported_status
    dut._log.info("abort race outcomes (offset, last answer, status): %s", outcomes)
    kinds = {(answer == (1, Nack.STALE), status) for _, answer, status in outcomes}
    assert {(True, Status.FAULT), (False, Status.FAULT), (False, Status.OK)} <= kinds, kinds
    bench.finish()
