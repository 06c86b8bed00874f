"""kh_tx unit tests: segmentation, payload placement, reads, served jobs, resends, faults, goodput."""

from types import SimpleNamespace

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import tx_models as m
from tx_bench import Bench

DESC_BASE = 0x10_0000
LOG2 = 4
PDID = {0: 0x111, 1: 0x222, 2: 0x333, 5: 0x555}
ASID = {0: 7, 1: 8, 2: 9, 5: 10}


class Ring:
    def __init__(self, bench, vi):
        self.bench = bench
        self.vi = vi
        self.base = DESC_BASE + vi * 0x1000
        self.tail = 0
        self.posted = []
        bench.context(vi, PDID[vi], ASID[vi], self.base, LOG2)

    def post(self, opcode, length, local, remote, node=9, rvi=3, ring=True):
        cookie = (self.vi << 32) | (len(self.posted) + 1)
        self.bench.put_desc(self.base, LOG2, self.tail, opcode, length, local, remote, node, rvi, cookie)
        self.posted.append(dict(vi=self.vi, index=self.tail, opcode=opcode, len=length, local=local,
                                remote=remote, node=node, rvi=rvi, cookie=cookie))
        self.tail += 1
        if ring:
            self.bench.tail(self.vi, self.tail)


def expect_status(d, num_vi=32):
    if d["opcode"] not in (1, 2) or d["rvi"] >= num_vi or d["node"] == 0xFFFF:
        return m.ST_BAD_DESC
    return m.ST_OK


def check_write_packets(bench, posted):
    """Every WRITE message is sent as destination 1 KiB pieces with the source bytes in place."""
    groups = {}
    for pkt in bench.packets:
        if pkt.desc["opcode"] == m.OP_WRITE and not pkt.desc["retransmit"]:
            groups.setdefault((pkt.owner["slot"], pkt.desc["msg_gen"]), []).append(pkt)
    by_key = {(d["vi"], d["remote"]): d for d in posted if d["opcode"] == 1 and d["len"] > 0
              and expect_status(d) == m.ST_OK}
    seen = set()
    for key, pkts in groups.items():
        pkts.sort(key=lambda p: p.owner["number"])
        first = pkts[0].desc
        d = by_key.get((first["src_vi"], first["va"]))
        assert d is not None, f"packet group {key} matches no descriptor: {first}"
        seen.add((d["vi"], d["remote"]))
        pieces = m.split(d["remote"], d["len"], 1024)
        assert len(pieces) == len(pkts), f"{len(pkts)} packets for {len(pieces)} pieces"
        for number, (pkt, (offset, size)) in enumerate(zip(pkts, pieces)):
            check_packet(bench, pkt, number, d["remote"] + offset, size, d["local"] + offset)
            assert pkt.desc["dst_node"] == d["node"] and pkt.desc["dst_vi"] == d["rvi"]
            assert pkt.desc["pdid"] == PDID[d["vi"]] and pkt.owner["kind"] == m.OWN_MSG
    assert seen == set(by_key), f"messages not sent: {set(by_key) - seen}"


def check_packet(bench, pkt, number, va, size, src):
    assert pkt.owner["number"] == number, f"packet number {pkt.owner} vs {number}"
    assert pkt.desc["va"] == va and pkt.desc["len"] == size, f"geometry {pkt.desc['va']:#x}/{pkt.desc['len']} vs {va:#x}/{size}"
    assert len(pkt.beats) == pkt.need
    payload, raw = pkt.payload()
    want = bytes(bench.mem.byte(src + i) for i in range(size))
    assert payload == want, f"payload of packet at {va:#x}"
    low = va % 64
    assert raw[:low] == bytes(low) and raw[low + size:] == bytes(len(raw) - low - size), "pad bytes"


def check_records(bench, posted, status=None):
    recs = {(r["vi"], r["desc_index"]): r for r in bench.recs}
    assert len(recs) == len(bench.recs), "duplicate CQ record"
    for d in posted:
        r = recs.get((d["vi"], d["index"]))
        assert r is not None, f"no CQ record for {d}"
        want = (status or {}).get((d["vi"], d["index"]), expect_status(d))
        assert r["status"] == want, f"status {r['status']} vs {want} for {d}"
        assert r["cookie"] == d["cookie"] and r["len"] == d["len"] and r["opcode"] == d["opcode"]


async def setup(dut, seed=1, latency=40):
    bench = Bench(dut, seed, latency)
    await bench.start()
    return bench


@cocotb.test()
async def write_segments(dut):
    """WRITEs of 1 B to 5 KiB at mixed offsets, zero length, bad descriptors, backpressure, full CQ."""
    bench = await setup(dut, seed=11)
    bench.desc_ready_p = 0.7
    bench.data_ready_p = 0.8
    bench.tag_p = 0.8
    rings = [Ring(bench, vi) for vi in (0, 1, 2)]
    rng = bench.rng
    bench.rsv_full.add(2)
    for i in range(14):
        ring = rings[i % 3]
        length = rng.choice([1, 63, 64, 65, 1000, 1024, 1025, 3000, 5000, rng.randint(1, 5000)])
        local = 0x20_0000 + i * 0x4000 + rng.choice([0, 0x10, 0x30, 0x3C0, 0xFF1])
        remote = 0x80_0000 + i * 0x4000 + rng.choice([0, 0x8, 0x200, 0x3FF, 0xFC0])
        ring.post(1, length, local, remote)
    rings[0].post(1, 0, 0x1000, 0x90_0000)
    rings[1].post(7, 100, 0x1000, 0x91_0000)
    rings[1].post(1, 100, 0x1000, 0x92_0000, rvi=40)
    rings[2].post(1, 100, 0x1000, 0x93_0000, node=0xFFFF)
    posted = [d for r in rings for d in r.posted]
    await bench.wait(lambda: bench.cycle > 600)
    assert all(rec["vi"] != 2 for rec in bench.recs) and 2 not in bench.rsv
    bench.rsv_full.clear()
    await bench.wait(lambda: len(bench.recs) == len(posted), 30000)
    check_write_packets(bench, posted)
    check_records(bench, posted)
    assert not bench.cancels


@cocotb.test()
async def read_chunks(dut):
    """READ_REQ chunks cut at 64 KiB local boundaries, with one chunk opened per request."""
    bench = await setup(dut, seed=12)
    bench.chunk_p = 0.6
    ring = Ring(bench, 1)
    cases = []
    for local_off in (0x0, 0x10, 0x30, 0x200, 0x3C0):
        for length in (1, 1000, 65536, 65536 + 77, 200 * 1024):
            cases.append((local_off, length))
    for i, (local_off, length) in enumerate(cases[:15]):
        ring.post(2, length, 0x100_0000 + i * 0x10_0000 + local_off, 0x4000_0000 + i * 0x10_0000 + 0x30 * (i % 3))
    await bench.wait(lambda: len(bench.recs) == len(ring.posted), 30000)
    for i, (local_off, length) in enumerate(cases[15:]):
        ring.post(2, length, 0x300_0000 + i * 0x10_0000 + local_off, 0x5000_0000 + i * 0x10_0000)
    await bench.wait(lambda: len(bench.recs) == len(ring.posted), 30000)
    check_records(bench, ring.posted)
    reqs = [p for p in bench.packets if p.desc["opcode"] == m.OP_READ_REQ]
    assert len(reqs) == len(bench.opens)
    by_tag = {(o["gen"] << 8) | o["index"]: o for o in bench.opens}
    groups = {}
    for pkt in reqs:
        o = by_tag[pkt.desc["read_tag"]]
        assert pkt.owner["kind"] == m.OWN_CHUNK and pkt.desc["aux_va"] == o["va"] and pkt.desc["len"] == o["len"]
        assert o["msg_slot"] == pkt.owner["slot"] and o["msg_gen"] == pkt.desc["msg_gen"]
        assert o["vi"] == 1 and o["asid"] == ASID[1] and pkt.need == 0
        groups.setdefault((o["msg_slot"], o["msg_gen"]), []).append(pkt)
    for d in ring.posted:
        pieces = m.split(d["local"], d["len"], 65536)
        match = [g for g in groups.values() if min(p.desc["aux_va"] for p in g) == d["local"]]
        assert len(match) == 1, f"chunks of {d}"
        got = sorted((p.desc["aux_va"] - d["local"], p.desc["len"], p.desc["va"]) for p in match[0])
        want = [(off, size, d["remote"] + off) for off, size in pieces]
        assert got == want, f"chunking of {d}: {got[:3]} vs {want[:3]}"
        assert all(p.desc["dst_node"] == d["node"] and p.desc["dst_vi"] == d["rvi"] for p in match[0])


@cocotb.test()
async def served_jobs(dut):
    """Served jobs become READ_RESP packets at the initiator's alignment, a failed job one READ_ERR."""
    bench = await setup(dut, seed=13)
    bench.data_ready_p = 0.7
    Ring(bench, 5)
    await bench.wait(lambda: bench.cycle > 20)
    jobs = []
    for i, (src_off, dst_off, length) in enumerate([(0, 0, 4096), (0x10, 0x30, 3000), (0x3F, 0x200, 65536),
                                                    (0x21, 0x3C0, 1), (0x5, 0x7, 2049)]):
        job = dict(src_va=0x70_0000 + i * 0x2_0000 + src_off, dst_va=0xA0_0000 + i * 0x2_0000 + dst_off,
                   len=length, peer_node=44, peer_vi=6, vi=5, pdid=PDID[5], peer_inc=0x99,
                   read_tag=(i << 8) | 3, path=1)
        jobs.append(job)
        bench.job_queue.append(m.JOB.pack(**job))
    bench.auto_done = False
    await bench.wait(lambda: len(bench.finals) == len(jobs), 40000)
    for fin in bench.finals:
        status = m.ST_PROT if fin["slot"] == bench.finals[1]["slot"] else m.ST_OK
        bench.done_queue.append((bench.cycle, m.MSG_DONE.pack(slot=fin["slot"], gen=fin["gen"], status=status)))
    await bench.wait(lambda: not bench.done_queue and bench.cycle > 0, 2000)
    await bench.wait(lambda: any(p.desc["opcode"] == m.OP_READ_ERR for p in bench.packets), 2000)
    for job in jobs:
        pkts = sorted((p for p in bench.packets if p.desc["opcode"] == m.OP_READ_RESP
                       and p.desc["read_tag"] == job["read_tag"]), key=lambda p: p.owner["number"])
        pieces = m.split(job["dst_va"], job["len"], 1024)
        assert len(pkts) == len(pieces)
        for number, (pkt, (offset, size)) in enumerate(zip(pkts, pieces)):
            check_packet(bench, pkt, number, job["dst_va"] + offset, size, job["src_va"] + offset)
            assert pkt.desc["dst_node"] == 44 and pkt.desc["dst_vi"] == 6 and pkt.desc["src_vi"] == 5
            assert pkt.desc["peer_inc"] == 0x99 and pkt.owner["kind"] == m.OWN_SERVED
            assert pkt.owner["slot"] >= 32
        final = [f for f in bench.finals if f["slot"] == pkts[0].owner["slot"]]
        assert final[0]["count"] == len(pieces)
    errs = [p for p in bench.packets if p.desc["opcode"] == m.OP_READ_ERR]
    assert len(errs) == 1 and errs[0].desc["err_code"] == m.ST_PROT
    # An untracked READ_ERR carries no address, length, tag or packet number
    err = errs[0].desc
    assert err["va"] == 0 and err["len"] == 0 and err["tag"] == 0, err
    assert err["owner"] & 0xFFFFFF == 0 and err["owner"] >> 32 == m.OWN_SERVED, err
    assert errs[0].desc["read_tag"] == jobs[1]["read_tag"] and errs[0].desc["peer_inc"] == 0x99
    assert errs[0].desc["dst_node"] == 44 and errs[0].owner["kind"] == m.OWN_SERVED
    assert not bench.recs


@cocotb.test()
async def resend_and_stop(dut):
    """A resend re-reads its packet; a stop ends launching with the count so far; stopped resends cancel."""
    bench = await setup(dut, seed=14)
    bench.data_ready_p = 0.3
    ring = Ring(bench, 0)
    ring.post(1, 8192, 0x20_0010, 0x80_0000)
    ring.post(1, 40000, 0x30_0000, 0x90_0100)
    await bench.wait(lambda: len([p for p in bench.packets if p.desc["va"] >= 0x90_0000]) >= 3, 20000)
    victim = next(p for p in bench.packets if p.desc["va"] >= 0x90_0000)
    first = next(p for p in bench.packets if p.desc["va"] < 0x90_0000)
    tag = dict(first.tag)
    tag["attempt"] = 1
    bench.resend_queue.append(m.RESEND.pack(owner=first.desc["owner"], tag=m.TAG.pack(**tag), avoid_path=2,
                                            first_time=first.cycle + 77))
    bench.stop_queue.append(m.MSG_REF.pack(slot=victim.owner["slot"], gen=victim.desc["msg_gen"]))
    key = (victim.owner["slot"], victim.desc["msg_gen"])
    orig_done = bench.done_queue

    await bench.wait(lambda: any((f["slot"], f["gen"]) == key for f in bench.finals), 20000)
    fin = next(f for f in bench.finals if (f["slot"], f["gen"]) == key)
    sent = [p for p in bench.packets if (p.owner["slot"], p.desc["msg_gen"]) == key and not p.desc["retransmit"]]
    assert fin["count"] == len(sent) < 40
    # resend after the stop is cancelled
    tag2 = dict(victim.tag)
    tag2["attempt"] = 1
    bench.resend_queue.append(m.RESEND.pack(owner=victim.desc["owner"], tag=m.TAG.pack(**tag2)))
    await bench.wait(lambda: len(bench.cancels) == 1, 5000)
    assert bench.cancels[0] == tag2
    await bench.wait(lambda: len(bench.recs) == 2, 20000)
    await bench.wait(lambda: all(p.done for p in bench.packets), 2000)
    again = [p for p in bench.packets if p.desc["retransmit"]]
    assert len(again) == 1
    pkt = again[0]
    assert pkt.tag == tag and pkt.desc["avoid_valid"] == 1 and pkt.desc["avoid_path"] == 2
    assert pkt.desc["first_time"] == first.cycle + 77
    check_packet(bench, pkt, first.owner["number"], first.desc["va"], first.desc["len"],
                 0x20_0010 + first.desc["va"] - 0x80_0000)
    check_records(bench, ring.posted)


@cocotb.test()
async def dead_record_stop(dut):
    """A stop that carries the dead record bit and the previous generation of the slot halts the
    WRITE open on it and marks it ECC, so kh_rel's done with OK gives a CQ record of ECC. The same
    stop on a free slot is dropped, and a later message ends OK."""
    bench = await setup(dut, seed=31)
    bench.data_ready_p = 0.3
    ring = Ring(bench, 0)
    ring.post(1, 40000, 0x30_0000, 0x90_0100)
    await bench.wait(lambda: len(bench.packets) >= 3, 20000)
    victim = bench.packets[0]
    key = (victim.owner["slot"], victim.desc["msg_gen"])
    bench.stop_queue.append(m.MSG_REF.pack(slot=key[0], gen=(key[1] - 1) & 0xFFFF, dead=1))
    await bench.wait(lambda: len(bench.recs) == 1, 20000)
    fin = [f for f in bench.finals if (f["slot"], f["gen"]) == key]
    sent = [p for p in bench.packets if (p.owner["slot"], p.desc["msg_gen"]) == key]
    assert len(fin) == 1 and fin[0]["count"] == len(sent) < 40, f"final {fin}, {len(sent)} sent"
    assert bench.done_status.get(key, 0) == m.ST_OK
    rec = bench.recs[0]
    assert (rec["vi"], rec["opcode"], rec["status"]) == (0, 1, m.ST_ECC), f"record {rec}"

    # Free slot
    bench.stop_queue.append(m.MSG_REF.pack(slot=key[0], gen=key[1], dead=1))
    await bench.wait(lambda: not bench.stop_queue, 200)
    start = bench.cycle
    await bench.wait(lambda: bench.cycle >= start + 20, 50)
    ring.post(1, 3000, 0x20_0010, 0x80_0000)
    await bench.wait(lambda: len(bench.recs) == 2, 20000)
    rec = bench.recs[1]
    assert (rec["cookie"], rec["status"]) == (ring.posted[1]["cookie"], m.ST_OK), f"record {rec}"


@cocotb.test()
async def resend_passes_queue(dut):
    """Resends of a READ_REQ and of a WRITE pass the new packets queued for a slow port."""
    bench = await setup(dut, seed=19)
    bench.data_ready_p = 0.5
    # Messages stay open until both resends are out, so neither resend meets a freed entry
    bench.auto_done = False
    writes = Ring(bench, 0)
    reads = Ring(bench, 1)
    reads.post(2, 3 * 65536, 0x40_0000, 0xA0_0000)
    writes.post(1, 65536, 0x20_0040, 0x80_0000)
    await bench.wait(lambda: sum(p.desc["opcode"] == m.OP_WRITE for p in bench.packets) >= 4, 20000)
    # Let the source reads of the backlog land, so the queue is full of packets ready to go
    start = bench.cycle
    await bench.wait(lambda: bench.cycle >= start + 400, 500)
    req = next(p for p in bench.packets if p.desc["opcode"] == m.OP_READ_REQ)
    wr = next(p for p in bench.packets if p.desc["opcode"] == m.OP_WRITE)
    before = len(bench.packets)
    for pkt, avoid in ((req, 1), (wr, 3)):
        tag = dict(pkt.tag)
        tag["attempt"] = 1
        bench.resend_queue.append(m.RESEND.pack(owner=pkt.desc["owner"], tag=m.TAG.pack(**tag), avoid_path=avoid))
    offered = bench.cycle
    await bench.wait(lambda: sum(p.desc["retransmit"] for p in bench.packets) == 2, 5000)
    later = bench.packets[before:]
    for n, pkt in enumerate(later):
        if not pkt.desc["retransmit"]:
            continue
        passed = sum(not p.desc["retransmit"] for p in later[:n])
        dut._log.info("%s resend left %d cycles after it was offered, %d new packets first",
                      "READ_REQ" if pkt.desc["opcode"] == m.OP_READ_REQ else "WRITE", pkt.cycle - offered, passed)
        # Two descriptors can already wait for the port, and the WRITE resend also reads its source
        limit = 3 if pkt.desc["opcode"] == m.OP_READ_REQ else 6
        assert passed <= limit, f"resend behind {passed} new packets"
        assert pkt.desc["avoid_valid"] == 1
    resent_write = next(p for p in later if p.desc["retransmit"] and p.desc["opcode"] == m.OP_WRITE)
    await bench.wait(lambda: resent_write.done, 2000)
    assert resent_write.tag["index"] == wr.tag["index"] and resent_write.desc["avoid_path"] == 3
    check_packet(bench, resent_write, wr.owner["number"], wr.desc["va"], wr.desc["len"],
                 0x20_0040 + wr.desc["va"] - 0x80_0000)
    resent_read = next(p for p in later if p.desc["retransmit"] and p.desc["opcode"] == m.OP_READ_REQ)
    assert resent_read.desc["read_tag"] == req.desc["read_tag"] and resent_read.desc["aux_va"] == req.desc["aux_va"]
    bench.auto_done = True
    bench.waiting_finals.extend(bench.finals)
    await bench.wait(lambda: len(bench.recs) == 2, 30000)
    check_records(bench, writes.posted + reads.posted)
    assert not bench.cancels


@cocotb.test()
async def resend_burst_bound(dut):
    """Twenty WRITE resends offered within 300 cycles at 200-cycle read latency, each held to the
    resend bound of the specification, while a 64 KiB WRITE keeps new packets queued."""
    bench = await setup(dut, seed=31, latency=200)
    bench.sr_limit = 28  # bulk share of the 32 reads of the memory port
    bench.auto_done = False
    lost = Ring(bench, 0)
    busy = Ring(bench, 1)
    lost.post(1, 20 * 1024, 0x20_0030, 0x80_0000)
    await bench.wait(lambda: sum(p.done for p in bench.packets) == 20, 20000)
    busy.post(1, 65536, 0x30_0010, 0xA0_0000)
    await bench.wait(lambda: sum(p.desc["va"] >= 0xA0_0000 for p in bench.packets) >= 4, 5000)
    start = bench.cycle
    await bench.wait(lambda: bench.cycle >= start + 300, 400)

    first = sorted((p for p in bench.packets if p.desc["va"] < 0xA0_0000), key=lambda p: p.owner["number"])
    offers = {bench.cycle + 2 + 15 * n + bench.rng.randint(0, 14): pkt for n, pkt in enumerate(first)}
    offered = {}  # packet number -> cycle the resend was taken

    def offer():
        pkt = offers.pop(bench.cycle + 1, None)
        if pkt is not None:
            tag = dict(pkt.tag)
            tag["attempt"] = 1
            bench.resend_queue.append(m.RESEND.pack(owner=pkt.desc["owner"], tag=m.TAG.pack(**tag), avoid_path=2))
            offered[pkt.owner["number"]] = bench.cycle + 1

    bench.hooks.append(offer)
    before = len(bench.packets)
    await bench.wait(lambda: sum(p.desc["retransmit"] and p.done for p in bench.packets) == 20, 4000)
    assert max(offered.values()) - min(offered.values()) < 300
    assert not bench.resend_queue, "a resend was not taken in the cycle it was offered"

    # Bound: the request, 64 cycles, 18 for each other resend offered within 31 cycles, the longest
    # source read that started after the request and ended before the copy left, and at most 64
    # flits of other packets at the port.
    later = bench.packets[before:]
    worst = None
    late = []
    for n, pkt in enumerate(later):
        if not pkt.desc["retransmit"]:
            continue
        number = pkt.owner["number"]
        request = offered[number]
        near = sum(1 for other, cycle in offered.items() if other != number and abs(cycle - request) <= 31)
        reads = [end - begin for client, begin, end in bench.mem.spans
                 if client == "sr" and end is not None and begin >= request and end < pkt.cycle]
        others = sum(p.need + 1 for p in later[:n] if p.cycle >= request)
        bound = request + 64 + 18 * near + max(reads, default=0) + min(64, others)
        slack = bound - pkt.cycle
        worst = slack if worst is None else min(worst, slack)
        if pkt.cycle > bound:
            late.append((number, pkt.cycle - bound))
        check_packet(bench, pkt, number, pkt.desc["va"], pkt.desc["len"], 0x20_0030 + pkt.desc["va"] - 0x80_0000)
        assert pkt.desc["avoid_valid"] == 1 and pkt.desc["avoid_path"] == 2
    spans = [end - begin for client, begin, end in bench.mem.spans if client == "sr" and end is not None]
    dut._log.info("20 resends from %d to %d cycles, last left at %d, least slack %d cycles, longest read %d",
                  min(offered.values()), max(offered.values()), max(p.cycle for p in later if p.desc["retransmit"]),
                  worst, max(spans))
    assert not late, f"{len(late)} resends past the bound (packet, cycles): {late}"

    # New packets go on after the burst
    bench.auto_done = True
    bench.waiting_finals.extend(bench.finals)
    await bench.wait(lambda: len(bench.recs) == 2, 30000)
    check_write_packets(bench, lost.posted + busy.posted)
    check_records(bench, lost.posted + busy.posted)
    assert not bench.cancels


@cocotb.test()
async def source_faults(dut):
    """A page fault is retried and the data still arrives; a permission fault ends with SRC_FAULT."""
    bench = await setup(dut, seed=15)
    ring = Ring(bench, 2)
    bench.mem.fault(0x40_1000, m.MFLT_PAGE, count=1)
    bench.mem.fault(0x50_2000, m.MFLT_PERM)
    bench.mem.fault(0x60_0000, m.MFLT_PAGE)
    ring.post(1, 6000, 0x40_0400, 0xB0_0000)
    ring.post(1, 9000, 0x50_0000, 0xC0_0000)
    ring.post(1, 3000, 0x60_0000, 0xD0_0000)
    await bench.wait(lambda: len(bench.recs) == 3, 30000)
    status = {(2, 1): m.ST_SRC_FAULT, (2, 2): m.ST_SRC_FAULT}
    check_records(bench, ring.posted, status)
    good = [p for p in bench.packets if p.desc["va"] >= 0xB0_0000 and p.desc["va"] < 0xC0_0000]
    pieces = m.split(0xB0_0000, 6000, 1024)
    assert len(good) == len(pieces)
    for pkt in good:
        offset = pkt.desc["va"] - 0xB0_0000
        check_packet(bench, pkt, pkt.owner["number"], pkt.desc["va"], pkt.desc["len"], 0x40_0400 + offset)
    bad = [p for p in bench.packets if 0xC0_0000 <= p.desc["va"] < 0xD0_0000]
    fin = [f for f in bench.finals if bad and f["slot"] == bad[0].owner["slot"]]
    assert len(bad) == 8 and fin and fin[0]["count"] == 8
    assert not [p for p in bench.packets if p.desc["va"] >= 0xD0_0000]
    assert len(bench.logs) >= 2


@cocotb.test()
async def doorbell_registers(dut):
    """DB_TAIL beyond the ring size is refused; DB_HEAD follows the fetches."""
    bench = await setup(dut, seed=16)
    ring = Ring(bench, 0)
    bench.tail(0, 17)
    bench.tail(0, 16)
    bench.read_doorbell(0)
    await bench.wait(lambda: len(bench.rb_rsp) == 3, 200)
    assert bench.rb_rsp[0][1]["err"] == 1 and bench.rb_rsp[1][1]["err"] == 0
    assert bench.rb_rsp[2][1]["rdata"] & 0xFFFFFFFF == 16
    await bench.wait(lambda: len(bench.recs) == 16, 20000)
    bench.read_doorbell(0)
    await bench.wait(lambda: len(bench.rb_rsp) == 4, 200)
    assert bench.rb_rsp[3][1]["rdata"] == 16 | (16 << 64)


@cocotb.test()
async def goodput(dut):
    """A 64 KiB WRITE at 200-cycle read latency keeps the payload stream near line rate."""
    bench = await setup(dut, seed=17, latency=200)
    ring = Ring(bench, 0)
    ring.post(1, 65536, 0x20_0010, 0x80_0000)
    await bench.wait(lambda: len(bench.recs) == 1, 20000)
    check_write_packets(bench, ring.posted)
    cycles = bench.data_cycles
    span = cycles[-1] - cycles[0] + 1
    ratio = len(cycles) / span
    dut._log.info("goodput: %d payload beats in %d cycles, %.1f%% of the port", len(cycles), span, 100 * ratio)
    assert ratio >= 16 / 18, f"payload beats per cycle {ratio:.3f}"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset while a long WRITE streams, nothing valid or ready in reset, then a new ring works."""
    bench = await setup(dut, seed=18)
    bench.data_ready_p = 0.9
    ring = Ring(bench, 0)
    ring.post(1, 30000, 0x20_0000, 0x80_0000)
    await bench.wait(lambda: len(bench.packets) >= 5, 20000)
    bench.reset_probe = True
    await bench.reset(cycles=5)
    assert bench.reset_checks == 4
    bench.packets.clear()
    bench.recs.clear()
    bench.tagged.clear()
    bench.done_queue.clear()
    assert int(dut.o_desc_valid.value) == 0
    ring = Ring(bench, 1)
    ring.post(1, 2500, 0x21_0030, 0x81_0000)
    await bench.wait(lambda: len(bench.recs) == 1, 20000)
    check_write_packets(bench, ring.posted)
    check_records(bench, ring.posted)


def only_vi(bench, vi, after=0):
    """A view of the bench with only the packets of one VI sent from a given cycle."""
    packets = [p for p in bench.packets if p.desc["src_vi"] == vi and p.cycle >= after]
    return SimpleNamespace(packets=packets, mem=bench.mem)


def message_packets(bench, key):
    return [p for p in bench.packets if (p.owner["slot"], p.desc["msg_gen"]) == key and not p.desc["retransmit"]]


@cocotb.test()
async def stop_around_tag(dut):
    """A stop in each cycle around a tag assignment: the final count follows the stop and counts every tag."""
    bench = await setup(dut, seed=19)
    bench.open_p = 1.0
    bench.chunk_p = 1.0
    gate = {"open": True, "first": None, "from": None}

    def tag_gate(cycle):
        if gate["from"] is not None:
            return cycle >= gate["from"]
        return gate["open"]

    def close_after_first():
        # One tag for the first packet shows the message's slot and generation, then tags are held back
        if gate["first"] is None and gate["from"] is None and bench.tag_cycles:
            gate["first"] = max(bench.tag_cycles.values())
            gate["open"] = False

    bench.tag_gate = tag_gate
    bench.hooks.append(close_after_first)
    ring = Ring(bench, 0)
    outcomes = []
    for opcode, length in ((1, 8192), (2, 16 * 65536)):
        for offset in range(-3, 8):
            bench.tag_cycles.clear()
            gate.update(open=True, first=None)
            gate["from"] = None
            number = len(ring.posted)
            ring.post(opcode, length, 0x100_0000 + number * 0x20_0000, 0x4000_0000 + number * 0x20_0000)
            await bench.wait(lambda: gate["first"] is not None, 5000)
            await bench.wait(lambda: any(p.cycle > gate["first"] for p in bench.packets[-1:]), 200)
            key = (bench.packets[-1].owner["slot"], bench.packets[-1].desc["msg_gen"])
            # The rest of the message lands and waits at the queue head for a tag
            await bench.wait(lambda: bench.cycle > gate["first"] + 400, 1000)
            release = bench.cycle + 6
            stop = release + offset
            gate["from"] = release
            bench.stop_at[stop] = m.MSG_REF.pack(slot=key[0], gen=key[1])
            await bench.wait(lambda: len(bench.recs) == len(ring.posted), 20000)
            pkts = message_packets(bench, key)
            fin = [f for f in bench.finals if (f["slot"], f["gen"]) == key]
            assert len(fin) == 1, f"finals {fin}"
            tag_cycles = sorted(bench.tag_cycles[(p.tag["index"], p.tag["gen"])] for p in pkts)
            assert len(tag_cycles) == len(bench.tag_cycles), "a tag was taken without a packet"
            assert fin[0]["count"] == len(pkts), f"stop at {offset}: count {fin[0]['count']}, tags {len(pkts)}"
            assert bench.final_seen[key] >= stop + 1, f"stop at {offset}: final in the cycle of the stop or before"
            assert all(cycle <= stop for cycle in tag_cycles), f"stop at {offset}: tag after the stop"
            if offset >= 0:
                assert release in tag_cycles, f"stop at {offset}: no tag at the release, the case was missed"
            assert bench.recs[-1]["status"] == m.ST_OK
            outcomes.append((opcode, offset, [c - release for c in tag_cycles if c >= release]))
    dut._log.info("tags taken from the release, by stop offset: %s", outcomes)
    assert not bench.stop_at


@cocotb.test()
async def teardown_in_flight(dut):
    """Teardown with messages in flight, fetches pending and a served job, which ends with READ_ERR PROT."""
    bench = await setup(dut, seed=20)
    bench.desc_ready_p = 0.7
    bench.data_ready_p = 0.7
    bench.tag_p = 0.9
    victim_vi, other_vi = 1, 0
    victim = Ring(bench, victim_vi)
    other = Ring(bench, other_vi)
    victim_src = (0x100_0000, 0x200_0000)
    ring_lines = (victim.base, victim.base + 0x1000)

    def victim_addr(addr):
        return victim_src[0] <= addr < victim_src[1] or ring_lines[0] <= addr < ring_lines[1]

    def victim_reads():
        pending = list(bench.mem.pending) + ([bench.mem.busy] if bench.mem.busy else [])
        return [entry for entry in pending if victim_addr(entry[3])]

    for i in range(4):
        victim.post(1, 20000, 0x100_0000 + i * 0x10_0000 + 0x10, 0x800_0000 + i * 0x10_0000)
    for i in range(3):
        other.post(1, 9000, 0x300_0000 + i * 0x10_0000, 0x900_0000 + i * 0x10_0000 + 0x40)
    other.post(2, 3 * 65536, 0x400_0000, 0xA00_0000)
    jobs = [dict(src_va=0x180_0000 + 0x30, dst_va=0xB00_0000, len=30000, peer_node=44, peer_vi=6, vi=victim_vi,
                 pdid=PDID[victim_vi], peer_inc=0x99, read_tag=0x101, path=1),
            dict(src_va=0x500_0000, dst_va=0xC00_0000 + 0x200, len=5000, peer_node=44, peer_vi=6, vi=other_vi,
                 pdid=PDID[other_vi], peer_inc=0x99, read_tag=0x202, path=1)]
    # Jobs only come for enabled VIs
    await bench.wait(lambda: not bench.rb_queue, 100, "context writes")
    for job in jobs:
        bench.job_queue.append(m.JOB.pack(**job))

    def victim_sent(opcode):
        return [p for p in bench.packets if p.desc["src_vi"] == victim_vi and p.desc["opcode"] == opcode]

    await bench.wait(lambda: len(victim_sent(m.OP_WRITE)) >= 6 and len(victim_sent(m.OP_READ_RESP)) >= 2, 20000,
                     "traffic of the VI")
    # More descriptors, so that their fetches are in flight at the teardown
    for i in range(6):
        victim.post(1, 3000, 0x1A0_0000 + i * 0x1_0000, 0x880_0000 + i * 0x1_0000, ring=False)
    bench.tail(victim_vi, victim.tail)
    state = {"td": None, "busy_end": None}

    def arm():
        if state["td"] is None and bench.td_pending is None and any(e[1] == "dr" for e in victim_reads()):
            bench.td_pending = victim_vi
            state["td"] = bench.cycle + 1

    def watch():
        d = dut
        cycle = bench.cycle
        td = state["td"]
        if td is None or cycle <= td:
            return
        busy = int(d.o_td_busy.value)
        if state["busy_end"] is None:
            if busy:
                return
            state["busy_end"] = cycle
            # Nothing of the VI is left when busy falls
            assert not victim_reads(), f"source or descriptor reads of the VI outstanding: {victim_reads()}"
            waiting = int(d.o_desc_valid.value) and m.DESC.unpack(int(d.o_desc.value))["src_vi"] == victim_vi
            streaming = bench.cur is not None and bench.cur.desc["src_vi"] == victim_vi and \
                len(bench.cur.beats) < bench.cur.need
            assert not waiting and not streaming, "a packet of the VI is still inside kh_tx"
        else:
            assert not busy, "o_td_busy rose again"

    def after_teardown():
        if state.get("done"):
            return
        if state["td"] is not None and bench.cycle > state["td"]:
            if int(dut.o_rec_valid.value) and int(dut.i_rec_ready.value):
                assert m.CQ_REC.unpack(int(dut.o_rec.value))["vi"] != victim_vi, "CQ record of the VI after teardown"
        watch()

    bench.hooks += [arm, after_teardown]
    await bench.wait(lambda: state["td"] is not None, 2000, "descriptor fetch of the VI")
    td = state["td"]
    await bench.wait(lambda: bench.cycle > td + 1, 10)
    assert int(dut.o_td_busy.value) == 1
    # The messages and the served job of the VI were part way out
    assert len(victim_sent(m.OP_WRITE)) < 4 * len(m.split(0x800_0000, 20000, 1024))
    assert len(victim_sent(m.OP_READ_RESP)) < len(m.split(jobs[0]["dst_va"], jobs[0]["len"], 1024))
    await bench.wait(lambda: state["busy_end"] is not None, 20000, "teardown end")
    dut._log.info("teardown at %d, busy until %d", td, state["busy_end"])
    records_before = [r for r in bench.recs if r["vi"] == victim_vi]

    # Other VI: every operation completes with the right packets and records
    await bench.wait(lambda: len([r for r in bench.recs if r["vi"] == other_vi]) == len(other.posted), 30000,
                     "records of the other VI")
    pieces = m.split(jobs[1]["dst_va"], jobs[1]["len"], 1024)

    def served():
        return sorted((p for p in bench.packets if p.desc["read_tag"] == 0x202 and p.desc["opcode"] == m.OP_READ_RESP
                       and p.done), key=lambda p: p.owner["number"])

    await bench.wait(lambda: len(served()) == len(pieces), 5000)
    check_write_packets(only_vi(bench, other_vi), [d for d in other.posted if d["opcode"] == 1])
    check_records(bench, other.posted)
    resp = served()
    for number, (pkt, (offset, size)) in enumerate(zip(resp, pieces)):
        check_packet(bench, pkt, number, jobs[1]["dst_va"] + offset, size, jobs[1]["src_va"] + offset)

    # Nothing more of the torn-down VI leaves after busy fell
    end = state["busy_end"]
    assert not [p for p in bench.packets if p.desc["src_vi"] == victim_vi and p.cycle >= end]
    # The served job of the VI ends with one READ_ERR PROT to its initiator, before busy fell
    errs = [p for p in bench.packets if p.desc["read_tag"] == 0x101 and p.desc["opcode"] == m.OP_READ_ERR]
    assert len(errs) == 1 and errs[0].desc["err_code"] == m.ST_PROT and errs[0].cycle < end
    assert errs[0].desc["dst_node"] == 44 and errs[0].desc["dst_vi"] == 6 and errs[0].desc["peer_inc"] == 0x99
    assert errs[0].owner["kind"] == m.OWN_SERVED and errs[0].cycle > td
    assert not [p for p in bench.packets if p.desc["read_tag"] == 0x202 and p.desc["opcode"] == m.OP_READ_ERR]
    assert [r for r in bench.recs if r["vi"] == victim_vi] == records_before
    assert len(records_before) < len(victim.posted)

    # The VI comes back after it is enabled again
    state["done"] = True
    again = Ring(bench, victim_vi)
    again.post(1, 2500, 0x1F0_0030, 0x8F0_0000)
    await bench.wait(lambda: len([r for r in bench.recs if r["vi"] == victim_vi]) == len(records_before) + 1, 20000)
    check_write_packets(only_vi(bench, victim_vi, after=end), again.posted)
    assert bench.recs[-1]["vi"] == victim_vi and bench.recs[-1]["status"] == m.ST_OK


@cocotb.test()
async def teardown_after_launch(dut):
    """Teardown just after a packet of the VI took its tag: busy holds until its payload has left."""
    bench = await setup(dut, seed=21)
    bench.data_ready_p = 0.2
    ring = Ring(bench, 2)
    ring.post(1, 16384, 0x60_0000, 0xD0_0000)
    state = {"td": None, "end": None}

    def arm():
        if state["td"] is None and len(bench.tag_cycles) == 15:
            bench.td_pending = 2
            state["td"] = bench.cycle + 1

    def watch():
        if state["td"] is None or bench.cycle <= state["td"] or state["end"] is not None:
            return
        if not int(dut.o_td_busy.value):
            state["end"] = bench.cycle
            waiting = int(dut.o_desc_valid.value)
            streaming = bench.cur is not None and len(bench.cur.beats) < bench.cur.need
            state["left"] = (waiting, streaming)

    bench.hooks += [arm, watch]
    await bench.wait(lambda: state["end"] is not None, 20000, "teardown end")
    await bench.wait(lambda: bench.cycle > state["end"] + 300, 400, "quiet time")
    dut._log.info("teardown at %d, busy until %d, packets %s", state["td"], state["end"],
                  [(p.cycle, len(p.beats), p.need) for p in bench.packets])
    assert state["left"] == (0, 0), f"packet of the VI still inside when busy fell: {state['left']}"
    assert all(p.cycle < state["end"] for p in bench.packets)
    assert not bench.recs and not bench.finals
