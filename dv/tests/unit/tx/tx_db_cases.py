"""kh_tx unit tests: doorbell writes that meet fetches and teardowns, SECDED on the per-VI RAMs and tables."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import tx_models as m
from tx_bench import Bench

BASE = 0x40_0000


def ring_base(vi):
    return BASE + vi * 0x10000


def post(bench, vi, log2, index, length=0):
    """Writes descriptor `index` of the VI's ring (a WRITE) and returns its cookie."""
    cookie = (vi << 40) | (index + 1)
    bench.put_desc(ring_base(vi), log2, index, 1, length, 0x20_0000 + index * 64, 0x80_0000, 9, 3, cookie)
    return cookie


def records_of(bench, vi):
    return [r for r in bench.recs if r["vi"] == vi]


def check_ring(bench, vi, cookies):
    """Every descriptor fetched exactly once, none skipped, each with its own cookie."""
    recs = records_of(bench, vi)
    indexes = sorted(r["desc_index"] for r in recs)
    assert indexes == sorted(cookies), f"VI {vi}: records {indexes} for descriptors {sorted(cookies)}"
    for r in recs:
        assert r["cookie"] == cookies[r["desc_index"]] and r["status"] == m.ST_OK, f"record {r}"


def doorbell_answers(bench, vi):
    return [rsp for req, rsp in bench.rb_rsp if req["vi"] == vi]


async def read_pointers(bench, vi):
    """DB_TAIL and DB_HEAD of a VI as read over the register bus."""
    count = len(bench.rb_rsp)
    bench.read_doorbell(vi)
    await bench.wait(lambda: len(bench.rb_rsp) == count + 1, 50, "doorbell read")
    rdata = bench.rb_rsp[-1][1]["rdata"]
    return rdata & 0xFFFFFFFF, (rdata >> 64) & 0xFFFFFFFF


async def setup(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


async def idle(bench, cycles):
    for _ in range(cycles):
        await RisingEdge(bench.dut.i_clk)


def ecc_totals(bench, since=0):
    reports = [r for c, r in bench.ecc if c >= since]
    return sum(r["corrected"] for r in reports), [r for r in reports if r["uncorrected"]]


@cocotb.test()
async def doorbell_back_to_back(dut):
    """DB_TAIL writes of one VI in consecutive cycles, one refused and one with a partial strobe."""
    bench = await setup(dut, seed=31)
    vi, log2 = 2, 6
    model = m.DoorbellModel(log2)
    bench.context(vi, 0x333, 9, ring_base(vi), log2)
    cookies = {i: post(bench, vi, log2, i, length=64 * (i % 3)) for i in range(24)}
    writes = [(t, 0xF) for t in range(1, 9)] + [(200, 0xF), (0x0C, 0x1), (0x55, 0x0)] + \
        [(t, 0xF) for t in range(13, 21)] + [(0x18, 0x3)]
    expect = []
    for value, strb in writes:
        expect.append(model.write_tail(value, strb, range(0, model.tail + 1)))
        bench.tail(vi, value, strb)
    await bench.wait(lambda: len(bench.rb_rsp) == len(writes), 200, "doorbell answers")
    got = [rsp["err"] for rsp in doorbell_answers(bench, vi)]
    assert got == [int(e) for e in expect], f"refusals {got} vs {expect}"
    assert model.tail == 24
    await bench.wait(lambda: len(records_of(bench, vi)) == 24, 20000, "records")
    check_ring(bench, vi, cookies)
    assert await read_pointers(bench, vi) == (24, 24)


@cocotb.test()
async def doorbell_meets_fetch(dut):
    """DB_TAIL writes at random gaps, many in the cycle a fetch of the same VI reads its pointers."""
    bench = await setup(dut, seed=32)
    vi, log2, count = 1, 8, 90
    model = m.DoorbellModel(log2)
    bench.context(vi, 0x222, 8, ring_base(vi), log2)
    cookies = {i: post(bench, vi, log2, i) for i in range(count)}
    met = {"rsv": 0, "read": 0}

    def watch():
        d = bench.dut
        req = m.RB_REQ.unpack(bench.rb_now)
        if not (req["valid"] and req["write"] and req["region"] == m.RB_DOORBELL and req["vi"] == vi):
            return
        if int(d.o_rsv_valid.value) and int(d.o_rsv_vi.value) == vi:
            met["rsv"] += 1
        if int(d.o_dr_valid.value):
            met["read"] += 1

    bench.hooks.append(watch)
    for tail in range(1, count + 1):
        assert not model.write_tail(tail, 0xF, range(0, model.tail + 1))
        bench.tail(vi, tail)
        await bench.wait(lambda: not bench.rb_queue, 50, "beat sent")
        await idle(bench, bench.rng.randint(0, 4))
    await bench.wait(lambda: len(records_of(bench, vi)) == count, 20000, "records")
    assert not any(rsp["err"] for rsp in doorbell_answers(bench, vi))
    check_ring(bench, vi, cookies)
    assert await read_pointers(bench, vi) == (count, count)
    dut._log.info("DB_TAIL writes met a fetch reservation %d times, a descriptor read %d times",
                  met["rsv"], met["read"])
    assert met["rsv"] >= 3, "too few DB_TAIL writes met a fetch"


@cocotb.test()
async def teardown_meets_doorbell(dut):
    """A teardown pulse in the cycle of a DB_TAIL write, around fetches of the same VI."""
    bench = await setup(dut, seed=33)
    vi, log2 = 3, 8
    bench.data_ready_p = 0.6
    fetch_cycles = set()

    def watch():
        # Coverage only: the cycles in which a fetch of the VI is in its read stage
        if int(dut.u_db.s1_fetch.value) and int(dut.u_db.s1_vi_r.value) == vi:
            fetch_cycles.add(bench.cycle)

    bench.hooks.append(watch)
    met = 0
    for round_ in range(10):
        model = m.DoorbellModel(log2)
        bench.context(vi, 0x444, 11, ring_base(vi), log2)
        for i in range(40):
            post(bench, vi, log2, i, length=100)
        gap = 1 + round_ % 3
        pulse_at = 4 + round_
        for tail in range(1, 21):
            assert not model.write_tail(tail, 0xF, range(0, model.tail + 1))
            if tail == pulse_at:
                bench.td_pending = vi
            bench.tail(vi, tail)
            await bench.wait(lambda: not bench.rb_queue, 50, "beat sent")
            await idle(bench, gap - 1)
        pulse = bench.td_cycles[-1]
        await bench.wait(lambda: int(dut.o_td_busy.value) == 0, 20000, "teardown busy")
        busy_end = bench.cycle
        await idle(bench, 200)
        # Nothing of the VI after the pulse, and no descriptor read once busy fell
        late = [r for r in records_of(bench, vi) if r["cycle"] > pulse]
        assert not late, f"records after the teardown: {late}"
        reads = [c for c, addr in bench.dr_cycles if ring_vi(addr) == vi and c > busy_end]
        assert not reads, f"descriptor reads after busy fell: {reads}"
        tail, head = await read_pointers(bench, vi)
        assert tail == model.tail and head <= tail
        met += pulse in fetch_cycles
        # Enabling again starts an empty ring that works
        bench.recs.clear()
        bench.context(vi, 0x444, 11, ring_base(vi), log2)
        assert await read_pointers(bench, vi) == (0, 0)
        fresh = {i: post(bench, vi, log2, i) for i in range(2)}
        bench.tail(vi, 2)
        await bench.wait(lambda: len(records_of(bench, vi)) == 2, 5000, "records after enable")
        check_ring(bench, vi, fresh)
        bench.recs.clear()
    dut._log.info("teardown pulse met a DB_TAIL write and a fetch read stage in %d of 10 rounds", met)
    assert met >= 1, "no round put the pulse, a DB_TAIL write and a fetch in one cycle"


def ring_vi(addr):
    return (addr - BASE) >> 16


@cocotb.test()
async def ecc_context_word(dut):
    """Context word: one flipped bit is corrected and counted, two end the VI's fetches."""
    bench = await setup(dut, seed=34)
    array = dut.u_db.u_ctx_ram.u_ram.g_behav.mem_r
    log2 = 4
    for vi in (0, 1):
        bench.context(vi, 0x100 + vi, 7 + vi, ring_base(vi), log2)
    await bench.wait(lambda: not bench.rb_queue, 50, "context written")
    await idle(bench, 4)
    width = len(array[0].value)

    # Single bit: one DB_TAIL write and three fetches read the word
    await FallingEdge(dut.i_clk)
    m.flip(array, 0, [bench.rng.randrange(width)])
    since = bench.cycle
    cookies = {i: post(bench, 0, log2, i, length=200) for i in range(3)}
    bench.tail(0, 3)
    await bench.wait(lambda: len(records_of(bench, 0)) == 3, 20000, "records")
    check_ring(bench, 0, cookies)
    corrected, uncorrected = ecc_totals(bench, since)
    assert corrected == 4 and not uncorrected, f"{corrected} corrected, {uncorrected}"
    check_sent(bench, 0)

    # Two bits: the DB_TAIL write reads the bad word, the VI is disabled and nothing is fetched
    await FallingEdge(dut.i_clk)
    m.flip(array, 1, bench.rng.sample(range(width), 2))
    since = bench.cycle
    post(bench, 1, log2, 0)
    bench.tail(1, 1)
    await idle(bench, 300)
    corrected, uncorrected = ecc_totals(bench, since)
    assert corrected == 0 and len(uncorrected) == 1, f"reports {bench.ecc}"
    rpt = uncorrected[0]
    assert (rpt["uncorrected"], rpt["ram"], rpt["index"], rpt["disable_vi"]) == (1, m.ECC_RAM_TX_CTX, 1, 1)
    assert not doorbell_answers(bench, 1)[-1]["err"]
    assert 1 not in bench.rsv and not records_of(bench, 1)
    assert await read_pointers(bench, 1) == (0, 0)

    # The ECC teardown, then the whole line written again
    bench.td_ecc = 1
    bench.td_pending = 1
    await idle(bench, 2)
    bench.td_ecc = 0
    await bench.wait(lambda: int(dut.o_td_busy.value) == 0, 2000, "teardown busy")
    since = bench.cycle
    bench.context_line(1, 0x101, 8, ring_base(1), log2)
    cookies = {0: post(bench, 1, log2, 0)}
    bench.tail(1, 1)
    await bench.wait(lambda: len(records_of(bench, 1)) == 1, 5000, "record after enable")
    check_ring(bench, 1, cookies)
    corrected, uncorrected = ecc_totals(bench, since)
    assert corrected == 0 and len(uncorrected) == 1 and uncorrected[0]["disable_vi"] == 0, f"{bench.ecc}"


@cocotb.test()
async def ecc_pointer_word(dut):
    """Pointer word: one flipped bit is corrected until rewritten, two end the VI's fetches."""
    bench = await setup(dut, seed=35)
    array = dut.u_db.u_ptr_ram.u_ram.g_behav.mem_r
    log2 = 4
    for vi in (0, 2):
        bench.context(vi, 0x100 + vi, 7 + vi, ring_base(vi), log2)
    cookies = {i: post(bench, 0, log2, i) for i in range(2)}
    bench.tail(0, 2)
    await bench.wait(lambda: len(records_of(bench, 0)) == 2, 5000, "records")
    await idle(bench, 10)
    width = len(array[0].value)

    # Single bit: two reads and a DB_TAIL write see it, the write leaves a clean word
    await FallingEdge(dut.i_clk)
    m.flip(array, 0, [bench.rng.randrange(width)])
    since = bench.cycle
    assert await read_pointers(bench, 0) == (2, 2)
    assert await read_pointers(bench, 0) == (2, 2)
    cookies.update({i: post(bench, 0, log2, i) for i in range(2, 4)})
    bench.tail(0, 4)
    await bench.wait(lambda: len(records_of(bench, 0)) == 4, 5000, "records")
    check_ring(bench, 0, cookies)
    assert await read_pointers(bench, 0) == (4, 4)
    corrected, uncorrected = ecc_totals(bench, since)
    assert corrected == 3 and not uncorrected, f"{corrected} corrected, {uncorrected}"

    # Two bits while the fetch keeps retrying a full CQ: one report, then no fetch of the VI
    bench.rsv_full.add(2)
    post(bench, 2, log2, 0)
    bench.tail(2, 1)
    await idle(bench, 40)
    await FallingEdge(dut.i_clk)
    since = bench.cycle
    m.flip(array, 2, bench.rng.sample(range(width), 2))
    await idle(bench, 20)
    bench.rsv_full.clear()
    rsv_before = len(bench.rsv)
    await idle(bench, 300)
    corrected, uncorrected = ecc_totals(bench, since)
    assert corrected == 0 and len(uncorrected) == 1, f"reports {bench.ecc}"
    rpt = uncorrected[0]
    assert (rpt["uncorrected"], rpt["ram"], rpt["index"], rpt["disable_vi"]) == (1, m.ECC_RAM_TX_CTX, 2, 1)
    assert len(bench.rsv) == rsv_before and not records_of(bench, 2)


def check_sent(bench, vi):
    """Packets of the VI carry its PDID and read the source with its ASID."""
    for pkt in bench.packets:
        assert pkt.desc["src_vi"] == vi and pkt.desc["pdid"] == 0x100 + vi
    assert bench.sr_asids and all(asid == 7 + vi for _, asid in bench.sr_asids)


@cocotb.test()
async def ecc_message_table(dut):
    """Message table: one flipped bit leaves the record intact, two stop the message with ECC."""
    bench = await setup(dut, seed=36)
    array = dut.u_msg.u_table.u_ram.g_behav.mem_r
    log2 = 4
    bench.context(0, 0x100, 7, ring_base(0), log2)

    # Single bit in a finished message, read once by its CQ record
    bench.auto_done = False
    cookie = post(bench, 0, log2, 0, length=3000)
    bench.tail(0, 1)
    await bench.wait(lambda: bench.finals and bench.tagged.get((bench.finals[0]["slot"], bench.finals[0]["gen"]))
                     == bench.finals[0]["count"], 5000, "final count")
    fin = bench.finals[0]
    width = len(array[fin["slot"]].value)
    await FallingEdge(dut.i_clk)
    m.flip(array, fin["slot"], [bench.rng.randrange(width)])
    since = bench.cycle
    bench.done_queue.append((bench.cycle + 2, m.MSG_DONE.pack(slot=fin["slot"], gen=fin["gen"], status=0)))
    await bench.wait(lambda: len(records_of(bench, 0)) == 1, 2000, "record")
    rec = records_of(bench, 0)[0]
    assert (rec["cookie"], rec["desc_index"], rec["len"], rec["status"]) == (cookie, 0, 3000, m.ST_OK)
    corrected, uncorrected = ecc_totals(bench, since)
    assert corrected == 1 and not uncorrected, f"{corrected} corrected, {uncorrected}"

    # Two bits in a long WRITE while its packets are still being scheduled
    bench.auto_done = True
    bench.tag_p = 0.1
    post(bench, 0, log2, 1, length=65536)
    bench.tail(0, 2)
    await bench.wait(lambda: sum(1 for p in bench.packets if p.cycle > since) >= 4, 20000, "first packets")
    slot = [p for p in bench.packets if p.cycle > since][0].owner["slot"]
    await FallingEdge(dut.i_clk)
    m.flip(array, slot, bench.rng.sample(range(width), 2))
    since = bench.cycle
    bench.tag_p = 1.0
    await bench.wait(lambda: len(records_of(bench, 0)) == 2, 20000, "record")
    rec = records_of(bench, 0)[1]
    assert (rec["vi"], rec["cookie"], rec["desc_index"], rec["len"], rec["opcode"], rec["status"]) == \
        (0, 0, 0, 0, 1, m.ST_ECC), f"record {rec}"
    sent = [p for p in bench.packets if p.owner["slot"] == slot and not p.desc["retransmit"]]
    assert len(sent) < 64, "the message was not stopped"
    corrected, uncorrected = ecc_totals(bench, since)
    assert corrected == 0 and len(uncorrected) == 1, f"reports {bench.ecc}"
    rpt = uncorrected[0]
    assert (rpt["uncorrected"], rpt["ram"], rpt["index"], rpt["disable_vi"]) == (1, m.ECC_RAM_TX_MSG, slot, 0)


NUM_MSG = 32
NUM_SERVED = 16


def job_fields(index, src_va, length, vi=5):
    return dict(src_va=src_va, dst_va=0xA0_0000 + index * 0x2_0000 + (index * 0x44) % 0x400, len=length,
                peer_node=0x300 + index, peer_vi=(index * 7) % 32, vi=vi, pdid=0x100 + vi,
                peer_inc=0x50 + index, read_tag=(index << 8) | (index % 16), path=index % 4)


def job_packets(bench, job):
    return [p for p in bench.packets if p.desc["opcode"] == m.OP_READ_RESP and p.desc["read_tag"] == job["read_tag"]
            and p.desc["dst_node"] == job["peer_node"]]


def check_responses(bench, model, job, pkts, whole=True):
    """READ_RESP packets of a job against the model, all of them or a prefix-free subset."""
    want = {r["number"]: r for r in model.responses(job, bench.mem)}
    numbers = [p.owner["number"] for p in pkts]
    assert len(set(numbers)) == len(numbers), "packet sent twice"
    if whole:
        assert sorted(numbers) == sorted(want), f"packets {sorted(numbers)} of {len(want)}"
    for pkt in pkts:
        ref = want[pkt.owner["number"]]
        assert (pkt.desc["va"], pkt.desc["len"]) == (ref["va"], ref["len"]), f"geometry {pkt.desc}"
        assert pkt.payload()[0] == ref["payload"], f"payload of packet {ref['number']}"
        for name, value in model.head(job).items():
            assert pkt.desc[name] == value, f"{name} {pkt.desc[name]:#x} vs {value:#x}"
        assert pkt.owner["kind"] == m.OWN_SERVED


@cocotb.test()
async def ecc_job_table(dut):
    """Served jobs: one flipped bit is corrected on every read, two end the job with READ_ERR ECC."""
    bench = await setup(dut, seed=37)
    bench.mem.latency = 150
    model = m.ServedJobModel(NUM_MSG)
    array = dut.u_msg.u_table.u_ram.g_behav.mem_r
    width = len(array[NUM_MSG].value)
    assert width == m.secded_width(m.TABLE_ENTRY.width)
    log2 = 4
    bench.context(0, 0x100, 7, ring_base(0), log2)
    bench.context(5, 0x105, 12, ring_base(5), log2)

    # Single bit in every job word, while no tag is given out and a long WRITE fills the queues, so every
    # table read of the job comes after the flip
    bench.tag_p = 0.0
    post(bench, 0, log2, 0, length=65536)
    bench.tail(0, 1)
    await idle(bench, 600)
    job = job_fields(0, 0x70_0013, 5000)
    bench.job_queue.append(m.JOB.pack(**job))
    await bench.wait(lambda: bench.jobs_taken, 200, "job taken")
    await idle(bench, 20)
    await FallingEdge(dut.i_clk)
    bit = bench.rng.randrange(width)
    for entry in range(NUM_MSG, NUM_MSG + NUM_SERVED):
        m.flip(array, entry, [bit])
    since = bench.cycle
    bench.tag_p = 1.0
    want = model.responses(job, bench.mem)
    await bench.wait(lambda: len(job_packets(bench, job)) == len(want) and all(p.done for p in bench.packets),
                     20000, "READ_RESP packets")
    check_responses(bench, model, job, job_packets(bench, job))
    corrected, uncorrected = ecc_totals(bench, since)
    assert corrected == len(want) and not uncorrected, f"{corrected} corrected for {len(want)} packets"
    await bench.wait(lambda: len(records_of(bench, 0)) == 1, 40000, "WRITE record")

    # Two bits in a long job with source reads in flight. Every job slot is busy and one more job waits,
    # so the bad job's slot is taken again as soon as it is freed.
    jobs = [job_fields(1, 0x60_0000 + 0x31, 65536)]
    jobs += [job_fields(2 + i, 0x80_0000 + i * 0x1_0000 + i, 12288) for i in range(NUM_SERVED - 1)]
    late = job_fields(20, 0xF0_0000 + 0x9, 3000)
    for item in jobs + [late]:
        bench.job_queue.append(m.JOB.pack(**item))
    bad = jobs[0]
    await bench.wait(lambda: len(job_packets(bench, bad)) >= 3, 20000, "first packets")
    first = job_packets(bench, bad)[0]
    slot, gen = first.owner["slot"], first.desc["msg_gen"]
    await FallingEdge(dut.i_clk)
    # Both bits hit the read tag, which a READ_ERR built from this word would carry wrong
    m.flip(array, slot, bench.rng.sample(m.TABLE_ENTRY.bits("read_tag"), 2))
    since = bench.cycle
    await bench.wait(lambda: any(p.desc["opcode"] == m.OP_READ_ERR for p in bench.packets), 20000, "READ_ERR")
    counts = [(item, len(model.responses(item, bench.mem))) for item in jobs[1:] + [late]]
    await bench.wait(lambda: all(len(job_packets(bench, item)) == count for item, count in counts)
                     and all(p.done for p in bench.packets), 40000, "remaining jobs")

    # Report and READ_ERR
    corrected, uncorrected = ecc_totals(bench, since)
    assert corrected == 0 and len(uncorrected) == 1, f"reports {bench.ecc}"
    rpt = uncorrected[0]
    assert {k: rpt[k] for k in ("uncorrected", "ram", "index", "disable_vi")} == model.ecc_report(slot), rpt
    errs = [p for p in bench.packets if p.desc["opcode"] == m.OP_READ_ERR]
    assert len(errs) == 1, f"{len(errs)} READ_ERR"
    for name, value in model.read_err(bad, m.ST_ECC).items():
        assert errs[0].desc[name] == value, f"READ_ERR {name} {errs[0].desc[name]:#x} vs {value:#x}"
    assert (errs[0].owner["kind"], errs[0].owner["slot"], errs[0].desc["msg_gen"]) == (m.OWN_SERVED, slot, gen)

    # The bad job stopped early, and what it sent and every other job are intact
    sent = job_packets(bench, bad)
    assert len(sent) < len(model.responses(bad, bench.mem)), "the job was not halted"
    check_responses(bench, model, bad, sent, whole=False)
    for item in jobs[1:] + [late]:
        check_responses(bench, model, item, job_packets(bench, item))
    fin = [f for f in bench.finals if (f["slot"], f["gen"]) == (slot, gen)]
    assert len(fin) == 1 and fin[0]["count"] == len(sent), f"final {fin} for {len(sent)} packets"

    # The slot is taken again only after the last source beat of the bad job has returned
    lines = set(model.source_lines(bad))
    returned = [c for c, client, addr in bench.mem.returned if client == "sr" and addr in lines]
    assert max(returned) > since, "no source read of the job was in flight at the error"
    reuse = [p for p in bench.packets if p.owner["slot"] == slot and p.desc["msg_gen"] != gen and p.cycle > since]
    assert reuse, "the slot was not taken again"
    assert min(p.cycle for p in reuse) > max(returned), "slot reused before the job's reads returned"
    assert bench.final_seen[(slot, gen)] > max(returned)
    assert all(p.desc["read_tag"] == late["read_tag"] for p in reuse)

    # Two bits in the reply word of a finished job that kh_rel fails: the READ_ERR comes from the table word
    replies = dut.u_msg.u_job.u_reply.u_ram.g_behav.mem_r
    assert len(replies[0].value) == m.secded_width(m.REPLY_WORD.width)
    bench.auto_done = False
    failed = job_fields(21, 0x50_0000 + 0x3, 2000)
    bench.job_queue.append(m.JOB.pack(**failed))
    count = len(model.responses(failed, bench.mem))
    await bench.wait(lambda: len(job_packets(bench, failed)) == count and all(p.done for p in bench.packets),
                     5000, "READ_RESP packets")
    pkt = job_packets(bench, failed)[0]
    slot, gen = pkt.owner["slot"], pkt.desc["msg_gen"]
    await bench.wait(lambda: (slot, gen) in bench.final_seen, 2000, "final count")
    await FallingEdge(dut.i_clk)
    m.flip(replies, slot - NUM_MSG, bench.rng.sample(m.REPLY_WORD.bits("read_tag"), 2))
    since = bench.cycle
    bench.done_queue.append((bench.cycle + 2, m.MSG_DONE.pack(slot=slot, gen=gen, status=m.ST_PROT)))
    await bench.wait(lambda: len([p for p in bench.packets if p.desc["opcode"] == m.OP_READ_ERR]) == 2, 2000,
                     "second READ_ERR")
    err = [p for p in bench.packets if p.desc["opcode"] == m.OP_READ_ERR][1]
    for name, value in model.read_err(failed, m.ST_PROT).items():
        assert err.desc[name] == value, f"READ_ERR {name} {err.desc[name]:#x} vs {value:#x}"
    corrected, uncorrected = ecc_totals(bench, since)
    assert corrected == 0 and len(uncorrected) == 1, f"reports {bench.ecc}"
    rpt = uncorrected[0]
    assert {k: rpt[k] for k in ("uncorrected", "ram", "index", "disable_vi")} == model.ecc_report(slot), rpt
