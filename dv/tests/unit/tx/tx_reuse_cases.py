"""kh_tx cases of reused slots: a ring slot rewritten behind DB_HEAD, resends of a packet whose
table entry or read-table index has a new owner, and faulted descriptor reads."""

import cocotb

import tx_models as m
from tx_bench import Bench
from tx_cases import PDID, Ring, check_packet, check_records, check_write_packets, setup
from tx_db_cases import read_pointers
from tx_src_cases import resend

RING_BASE = 0x60_0000


def sent_of(bench, slot, gen, opcode):
    return sorted((p for p in bench.packets if p.owner["slot"] == slot and p.desc["msg_gen"] == gen
                   and p.desc["opcode"] == opcode and not p.desc["retransmit"]),
                  key=lambda p: p.owner["number"])


def release(bench, pkt):
    """kh_rel's done for the message or job of a packet, held back by the case."""
    bench.done_queue.append((bench.cycle, m.MSG_DONE.pack(slot=pkt.owner["slot"], gen=pkt.desc["msg_gen"],
                                                          status=0)))


async def expect_cancel(bench, pkt, what):
    """The resend of pkt with attempt 1 is cancelled with its own tag, and no copy leaves."""
    count = len(bench.cancels)
    copies = lambda: [p for p in bench.packets if p.desc["retransmit"]]
    resend(bench, pkt, 1)
    await bench.wait(lambda: len(bench.cancels) > count or copies(), 2000, f"cancel of {what}")
    settled = bench.cycle
    await bench.wait(lambda: bench.cycle >= settled + 300, 400)
    fields = ("va", "aux_va", "len", "read_tag", "msg_gen")
    sent = {name: hex(copies()[0].desc[name]) for name in fields} if copies() else {}
    assert not copies(), (f"{what} sent again with {sent}, original {pkt.desc['va']:#x}/{pkt.desc['len']}"
                          f" read tag {pkt.desc['read_tag']:#x}")
    tag = dict(pkt.tag)
    tag["attempt"] = 1
    assert bench.cancels[count:] == [tag], f"cancels {bench.cancels[count:]} for {what} {tag}"


@cocotb.test()
async def ring_slot_rewrite(dut):
    """A one-descriptor ring at 170-cycle read latency. Software polls DB_HEAD until it passes
    descriptor 0, then writes descriptor 1 into the same slot. DB_HEAD passes descriptor 0 only
    once its read has returned, and each descriptor runs with its own fields and cookie."""
    bench = Bench(dut, 71, latency=170)
    await bench.start()
    bench.context(0, PDID[0], 7, RING_BASE, 0)
    posted = [dict(vi=0, index=0, opcode=1, len=200, local=0x20_0010, remote=0x80_0000, node=9, rvi=3,
                   cookie=0xC0C0_0000_0000_0001),
              dict(vi=0, index=1, opcode=1, len=300, local=0x30_0020, remote=0x90_0000, node=9, rvi=3,
                   cookie=0xC1C1_0000_0000_0002)]

    d = posted[0]
    bench.put_desc(RING_BASE, 0, 0, 1, d["len"], d["local"], d["remote"], 9, 3, d["cookie"])
    bench.tail(0, 1)
    polls = 0
    head = 0
    while head != 1:
        _tail, head = await read_pointers(bench, 0)
        polls += 1
        returned = [cycle for cycle, client, _addr in bench.mem.returned if client == "dr"]
        assert head == 0 or returned, f"DB_HEAD {head} at cycle {bench.cycle} with descriptor 0 still being read"
        assert polls < 200, "DB_HEAD never passed descriptor 0"
    dut._log.info("DB_HEAD passed descriptor 0 after %d polls, at cycle %d", polls, bench.cycle)

    d = posted[1]
    bench.put_desc(RING_BASE, 0, 1, 1, d["len"], d["local"], d["remote"], 9, 3, d["cookie"])
    bench.tail(0, 2)
    await bench.wait(lambda: len(bench.recs) == 2, 5000, "both records")
    assert len([r for r in bench.mem.returned if r[1] == "dr"]) == 2, "descriptor read count"
    check_records(bench, posted)
    check_write_packets(bench, posted)
    tail, head = await read_pointers(bench, 0)
    assert (tail, head) == (2, 2)


@cocotb.test()
async def ring_reads_out_of_order(dut):
    """Two descriptor reads of one VI whose answers the memory swaps, as it may across IDs.
    DB_HEAD passes neither descriptor before the read of descriptor 0 has returned, and both
    descriptors run in ring order with their own fields."""
    bench = Bench(dut, 77, latency=100)
    await bench.start()
    bench.context(0, PDID[0], 7, RING_BASE, 1)
    posted = [dict(vi=0, index=n, opcode=1, len=100 + n, local=0x20_0000 + n * 0x1000, remote=0x80_0000 + n * 0x1000,
                   node=9, rvi=3, cookie=0xD000 + n) for n in range(2)]
    for d in posted:
        bench.put_desc(RING_BASE, 1, d["index"], 1, d["len"], d["local"], d["remote"], 9, 3, d["cookie"])
    swapped = []

    def swap():
        reads = [i for i, entry in enumerate(bench.mem.pending) if entry[1] == "dr"]
        if not swapped and len(reads) == 2:
            first, second = (bench.mem.pending[i] for i in reads)
            first[0], second[0] = second[0], first[0]
            bench.mem.pending[reads[0]], bench.mem.pending[reads[1]] = second, first
            swapped.append(bench.cycle)

    bench.hooks.append(swap)
    bench.tail(0, 2)
    head = 0
    polls = 0
    while head != 2:
        _tail, head = await read_pointers(bench, 0)
        polls += 1
        landed = [addr for _cycle, client, addr in bench.mem.returned if client == "dr"]
        assert head == 0 or RING_BASE in landed, f"DB_HEAD {head} before descriptor 0's read returned"
        assert head < 2 or len(landed) == 2, f"DB_HEAD {head} with {len(landed)} reads returned"
        assert polls < 200, "DB_HEAD never passed descriptor 1"
    assert swapped, "the descriptor reads were never both out"
    order = [addr for _cycle, client, addr in bench.mem.returned if client == "dr"]
    assert order == [RING_BASE + 64, RING_BASE], f"descriptor reads returned as {order}"
    await bench.wait(lambda: len(bench.recs) == 2, 5000, "both records")
    check_records(bench, posted)
    check_write_packets(bench, posted)


@cocotb.test()
async def descriptor_read_fault(dut):
    """Descriptor reads answered with fault codes 1, 2 and 3 over a whole descriptor: each
    completes with SRC_FAULT, its index, and zero cookie, opcode and length, and sends nothing.
    A descriptor read that does not fault then runs as usual."""
    bench = await setup(dut, seed=72)
    ring = Ring(bench, 1)
    for n, code in enumerate((1, 2, 3)):
        bench.mem.fault(ring.base, code, count=1)
        ring.post(1, 500 + n, 0x20_0000 + n * 0x1000, 0x80_0000 + n * 0x1000)
        await bench.wait(lambda: len(bench.recs) == n + 1, 5000, f"record of descriptor {n}")
        rec = bench.recs[-1]
        want = dict(vi=1, desc_index=n, status=m.ST_SRC_FAULT, cookie=0, opcode=0, len=0)
        got = {name: rec[name] for name in want}
        assert got == want, f"fault code {code}: record {got}, expected {want}"
    ring.post(1, 700, 0x24_0000, 0x84_0000)
    await bench.wait(lambda: len(bench.recs) == 4, 5000, "record of descriptor 3")
    check_records(bench, ring.posted[3:])
    check_write_packets(bench, ring.posted[3:])


@cocotb.test()
async def write_resend_after_reuse(dut):
    """WRITE A completes and WRITE B takes its message entry. A resend of A's second packet is
    cancelled and no copy with B's fields leaves. B then completes whole."""
    bench = await setup(dut, seed=73)
    ring = Ring(bench, 0)
    ring.post(1, 3000, 0x20_0010, 0x80_0000)
    await bench.wait(lambda: len(bench.recs) == 1, 5000, "record of A")
    first = bench.packets[0]
    a_pkts = sent_of(bench, first.owner["slot"], first.desc["msg_gen"], m.OP_WRITE)
    bench.auto_done = False
    ring.post(1, 5000, 0x30_0020, 0x90_0000)
    await bench.wait(lambda: len(bench.finals) == 2, 5000, "final count of B")
    b_pkt = next(p for p in bench.packets if p.desc["va"] >= 0x90_0000)
    assert b_pkt.owner["slot"] == first.owner["slot"] and b_pkt.desc["msg_gen"] != first.desc["msg_gen"]

    await expect_cancel(bench, a_pkts[1], "WRITE A")
    release(bench, b_pkt)
    await bench.wait(lambda: len(bench.recs) == 2, 5000, "record of B")
    check_records(bench, ring.posted)
    check_write_packets(bench, ring.posted)


@cocotb.test()
async def job_resend_after_reuse(dut):
    """Served job J1 ends and job J2 takes its entry. A resend of J1's first READ_RESP is
    cancelled, and a resend of J2's first READ_RESP is sent with J2's fields and payload."""
    bench = await setup(dut, seed=74)
    Ring(bench, 5)
    await bench.wait(lambda: bench.cycle > 20)
    jobs = [dict(src_va=0x70_0000 + i * 0x2_0000, dst_va=0xA0_0000 + i * 0x2_0000 + 0x40 * i, len=3000 + i,
                 peer_node=44, peer_vi=6, vi=5, pdid=PDID[5], peer_inc=0x99, read_tag=(i << 8) | 3, path=1)
            for i in range(2)]
    bench.job_queue.append(m.JOB.pack(**jobs[0]))
    await bench.wait(lambda: len(bench.finals) == 1 and not bench.done_queue and bench.cycle > 0, 5000, "J1 done")
    await bench.wait(lambda: not int(dut.u_msg.u_ent.alloc_r.value), 100, "J1 freed")
    j1 = [p for p in bench.packets if p.desc["read_tag"] == jobs[0]["read_tag"]]
    bench.auto_done = False
    bench.job_queue.append(m.JOB.pack(**jobs[1]))
    await bench.wait(lambda: len(bench.finals) == 2, 5000, "J2 final count")
    j2 = sorted((p for p in bench.packets if p.desc["read_tag"] == jobs[1]["read_tag"]),
                key=lambda p: p.owner["number"])
    assert j2[0].owner["slot"] == j1[0].owner["slot"] and j2[0].desc["msg_gen"] != j1[0].desc["msg_gen"]

    await expect_cancel(bench, j1[0], "READ_RESP of J1")
    resend(bench, j2[0], 1)
    await bench.wait(lambda: any(p.desc["retransmit"] and p.done for p in bench.packets), 2000, "J2 resend")
    copy = next(p for p in bench.packets if p.desc["retransmit"])
    assert copy.tag == dict(j2[0].tag, attempt=1)
    for name in ("va", "len", "read_tag", "dst_node", "dst_vi", "src_vi", "pdid", "peer_inc", "owner", "msg_gen"):
        assert copy.desc[name] == j2[0].desc[name], f"resend {name} {copy.desc[name]:#x} vs {j2[0].desc[name]:#x}"
    check_packet(bench, copy, 0, jobs[1]["dst_va"], j2[0].desc["len"], jobs[1]["src_va"])


@cocotb.test()
async def read_req_resend_after_done(dut):
    """READ A completes on its data and READ B takes its message entry while B is open. A resend
    of A's READ_REQ is cancelled, and no READ_REQ with B's fields and A's tag leaves."""
    bench = await setup(dut, seed=75)
    ring = Ring(bench, 0)
    ring.post(2, 1434, 0x1_0000_00e1, 0x2_0000_055a)
    await bench.wait(lambda: len(bench.recs) == 1, 5000, "record of A")
    a_req = bench.packets[0]
    assert a_req.desc["opcode"] == m.OP_READ_REQ
    bench.auto_done = False
    ring.post(2, 1818, 0x1_0000_1266, 0x2_0000_1841)
    await bench.wait(lambda: len(bench.packets) == 2, 5000, "READ_REQ of B")
    b_req = bench.packets[1]
    assert b_req.owner["slot"] == a_req.owner["slot"] and b_req.desc["msg_gen"] != a_req.desc["msg_gen"]

    await expect_cancel(bench, a_req, "READ_REQ of A")
    release(bench, b_req)
    await bench.wait(lambda: len(bench.recs) == 2, 5000, "record of B")
    check_records(bench, ring.posted)


@cocotb.test()
async def read_req_resend_after_chunk_reuse(dut):
    """READ A of two chunks stays open while 15 one-chunk READs take the other read-table
    indexes, so the last of them opens chunk 0's index again. A resend of A's chunk 0 READ_REQ is
    cancelled instead of carrying that READ's read tag, and a resend of A's chunk 1 READ_REQ
    leaves with its own fields."""
    bench = await setup(dut, seed=76)
    bench.auto_done = False
    ring = Ring(bench, 0)
    ring.post(2, 2 * 65536, 0x100_0000, 0x4000_0000)
    await bench.wait(lambda: len(bench.packets) == 2, 5000, "READ_REQs of A")
    a_reqs = sorted(bench.packets, key=lambda p: p.desc["aux_va"])
    for n in range(15):
        ring.post(2, 4096, 0x200_0000 + n * 0x1_0000, 0x5000_0000 + n * 0x1_0000)
    await bench.wait(lambda: len(bench.packets) == 17, 5000, "READ_REQs of the others")
    index = lambda p: p.desc["read_tag"] & 0xFF
    reuse = bench.packets[-1]
    assert index(reuse) == index(a_reqs[0]) and reuse.owner["slot"] != a_reqs[0].owner["slot"]
    assert index(a_reqs[1]) not in [index(p) for p in bench.packets[2:]]

    await expect_cancel(bench, a_reqs[0], "READ_REQ of A's chunk 0")
    resend(bench, a_reqs[1], 1)
    await bench.wait(lambda: any(p.desc["retransmit"] for p in bench.packets), 2000, "chunk 1 resend")
    copy = next(p for p in bench.packets if p.desc["retransmit"])
    assert copy.tag == dict(a_reqs[1].tag, attempt=1)
    for name in ("va", "aux_va", "len", "read_tag", "dst_node", "dst_vi", "pdid", "owner", "msg_gen"):
        assert copy.desc[name] == a_reqs[1].desc[name], \
            f"resend {name} {copy.desc[name]:#x} vs {a_reqs[1].desc[name]:#x}"
    for pkt in [a_reqs[0]] + bench.packets[2:17]:
        release(bench, pkt)
    await bench.wait(lambda: len(bench.recs) == 16, 5000, "records of the READs")
    check_records(bench, ring.posted)


@cocotb.test()
async def read_req_resend_after_own_chunk_reuse(dut):
    """READ A of 17 chunks opens its last chunk on the read-table index of its first, once the
    first has closed. A resend of the first chunk's READ_REQ is cancelled instead of carrying the
    last chunk's range and read tag, and a resend of the last chunk's READ_REQ leaves with its
    own fields."""
    bench = await setup(dut, seed=78)
    bench.auto_done = False
    ring = Ring(bench, 0)
    ring.post(2, 17 * 65536, 0x100_0000, 0x4000_0000)
    await bench.wait(lambda: len(bench.packets) == 17, 8000, "READ_REQs of A")
    reqs = sorted(bench.packets, key=lambda p: p.desc["aux_va"])
    index = lambda p: p.desc["read_tag"] & 0xFF
    first, last = reqs[0], reqs[-1]
    assert index(first) == index(last) and first.desc["read_tag"] != last.desc["read_tag"]
    assert first.owner["slot"] == last.owner["slot"] and first.desc["msg_gen"] == last.desc["msg_gen"]

    await expect_cancel(bench, first, "READ_REQ of A's first chunk")
    resend(bench, last, 1)
    await bench.wait(lambda: any(p.desc["retransmit"] for p in bench.packets), 2000, "last chunk resend")
    copy = next(p for p in bench.packets if p.desc["retransmit"])
    assert copy.tag == dict(last.tag, attempt=1)
    for name in ("va", "aux_va", "len", "read_tag", "dst_node", "dst_vi", "pdid", "owner", "msg_gen"):
        assert copy.desc[name] == last.desc[name], f"resend {name} {copy.desc[name]:#x} vs {last.desc[name]:#x}"
    release(bench, first)
    await bench.wait(lambda: len(bench.recs) == 1, 5000, "record of A")
    check_records(bench, ring.posted)
