"""kh_tx unit tests of the landing buffer and of source faults on resends."""

import cocotb

import tx_models as m
from tx_bench import CANCEL
from tx_cases import Ring, check_packet, check_records, check_write_packets, setup


def resend(bench, pkt, attempt, avoid=2):
    tag = dict(pkt.tag)
    tag["attempt"] = attempt
    bench.resend_queue.append(m.RESEND.pack(owner=pkt.desc["owner"], tag=m.TAG.pack(**tag), avoid_path=avoid))


def resends_done(bench):
    return sum(p.desc["retransmit"] and p.done for p in bench.packets)


@cocotb.test()
async def landing_held_head(dut):
    """New packets held at the queue head for want of a tag while 36 resends land and leave:
    the held packets keep their landed bytes."""
    bench = await setup(dut, seed=43)
    bench.auto_done = False
    lost = Ring(bench, 0)
    held = Ring(bench, 1)
    lost.post(1, 20 * 1024, 0x20_0030, 0x80_0000)
    await bench.wait(lambda: sum(p.done for p in bench.packets) == 20, 20000)
    first = sorted(bench.packets, key=lambda p: p.owner["number"])

    # Hold the tags and let the four new packets land
    gate = {"open": False}
    bench.tag_gate = lambda cycle: gate["open"]
    held.post(1, 4096, 0x30_0010, 0xA0_0000)
    await bench.wait(lambda: sum(client == "sr" and addr >> 16 == 0x30 for _, client, addr in bench.mem.returned) == 68,
                     5000, "held packets landed")

    # 36 resends, at most six out at once, pass through more lines than the buffer holds
    for n in range(36):
        await bench.wait(lambda: n - resends_done(bench) < 6, 5000, "resend departures")
        resend(bench, first[n % 20], 1 + n // 20)
    await bench.wait(lambda: resends_done(bench) == 36, 5000, "last resend")
    assert not [p for p in bench.packets if p.desc["va"] >= 0xA0_0000], "a held packet left without a tag"

    gate["open"] = True
    await bench.wait(lambda: sum(p.done and p.desc["va"] >= 0xA0_0000 for p in bench.packets) == 4, 5000)
    for pkt in bench.packets:
        if pkt.desc["retransmit"]:
            check_packet(bench, pkt, pkt.owner["number"], pkt.desc["va"], pkt.desc["len"],
                         0x20_0030 + pkt.desc["va"] - 0x80_0000)
    bench.auto_done = True
    bench.waiting_finals.extend(bench.finals)
    await bench.wait(lambda: len(bench.recs) == 2, 20000)
    check_write_packets(bench, lost.posted + held.posted)
    check_records(bench, lost.posted + held.posted)
    assert not bench.cancels


@cocotb.test()
async def resend_page_fault(dut):
    """Twenty WRITE resends at 200-cycle read latency, five of them reading a source page that
    faults: those five are cancelled with the page-fault bit within the resend bound, the others
    leave within it, and the message keeps its OK status."""
    bench = await setup(dut, seed=47, latency=200)
    bench.sr_limit = 28
    bench.auto_done = False
    lost = Ring(bench, 0)
    busy = Ring(bench, 1)
    lost.post(1, 20 * 1024, 0x20_0030, 0x80_0000)
    await bench.wait(lambda: sum(p.done for p in bench.packets) == 20, 20000)
    busy.post(1, 65536, 0x30_0010, 0xA0_0000)
    await bench.wait(lambda: sum(p.desc["va"] >= 0xA0_0000 for p in bench.packets) >= 4, 5000)

    # Packets 8 to 10 read only page 0x202000, and packets 7 and 11 also read a page beside it
    bench.mem.fault(0x20_2000, m.MFLT_PAGE)
    first = sorted((p for p in bench.packets if p.desc["va"] < 0xA0_0000), key=lambda p: p.owner["number"])
    faulting = {n for n, p in enumerate(first)
                if (0x20_0030 + p.desc["va"] - 0x80_0000) >> 12 <= 0x202
                and (0x20_0030 + p.desc["va"] - 0x80_0000 + p.desc["len"] - 1) >> 12 >= 0x202}
    offers = {bench.cycle + 2 + 15 * n + bench.rng.randint(0, 14): pkt for n, pkt in enumerate(first)}
    offered = {}

    def offer():
        pkt = offers.pop(bench.cycle + 1, None)
        if pkt is not None:
            resend(bench, pkt, 1)
            offered[pkt.owner["number"]] = bench.cycle + 1

    bench.hooks.append(offer)
    before = len(bench.packets)
    good = 20 - len(faulting)
    await bench.wait(lambda: resends_done(bench) == good and len(bench.cancels) == len(faulting), 4000,
                     "resends and cancels")
    assert not bench.resend_queue, "a resend was not taken in the cycle it was offered"

    # Cancels: the page-fault bit, the resend's tag, and no copy of the packet
    cancelled = {}
    for cycle, word in bench.cancel_words:
        cancel = CANCEL.unpack(word)
        tag = m.TAG.unpack(cancel["tag"])
        number = next(n for n, p in enumerate(first) if p.tag["index"] == tag["index"])
        assert cancel["page_fault"] == 1 and tag["attempt"] == 1, f"cancel {cancel} of packet {number}"
        cancelled[number] = cycle
    assert set(cancelled) == faulting, f"cancelled {sorted(cancelled)}, faulting {sorted(faulting)}"
    later = bench.packets[before:]
    assert not [p for p in later if p.desc["retransmit"] and p.owner["number"] in faulting]

    # Bound of resend_burst_bound, for a copy or a cancel alike
    leave = {p.owner["number"]: (n, p.cycle) for n, p in enumerate(later) if p.desc["retransmit"]}
    worst = None
    late = []
    for number, request in offered.items():
        if number in faulting:
            position = sum(p.cycle <= cancelled[number] for p in later)
            cycle = cancelled[number]
        else:
            position, cycle = leave[number]
        near = sum(1 for other, when in offered.items() if other != number and abs(when - request) <= 31)
        reads = [end - begin for client, begin, end in bench.mem.spans
                 if client == "sr" and end is not None and begin >= request and end < cycle]
        others = sum(p.need + 1 for p in later[:position] if p.cycle >= request)
        bound = request + 64 + 18 * near + max(reads, default=0) + min(64, others)
        worst = bound - cycle if worst is None else min(worst, bound - cycle)
        if cycle > bound:
            late.append((number, cycle - bound))
    dut._log.info("%d cancels and %d copies, least slack %d cycles", len(cancelled), good, worst)
    assert not late, f"{len(late)} resends or cancels past the bound (packet, cycles): {late}"
    for pkt in later:
        if pkt.desc["retransmit"]:
            check_packet(bench, pkt, pkt.owner["number"], pkt.desc["va"], pkt.desc["len"],
                         0x20_0030 + pkt.desc["va"] - 0x80_0000)

    # No fault reached the message, so both records are OK
    bench.auto_done = True
    bench.waiting_finals.extend(bench.finals)
    await bench.wait(lambda: len(bench.recs) == 2, 30000)
    check_write_packets(bench, lost.posted + busy.posted)
    check_records(bench, lost.posted + busy.posted)


@cocotb.test()
async def retry_queue_full(dut):
    """Eight packets of a 20 KiB WRITE read two pages that always fault, so the retry queue fills
    while later packets fill the landing region: retries still load, the message ends with
    SRC_FAULT, and every packet sent is whole."""
    bench = await setup(dut, seed=53)
    ring = Ring(bench, 2)
    bench.mem.fault(0x40_0000, m.MFLT_PAGE)
    bench.mem.fault(0x40_1000, m.MFLT_PAGE)
    ring.post(1, 20 * 1024, 0x40_0030, 0xB0_0000)
    await bench.wait(lambda: len(bench.recs) == 1, 20000, "record of the faulting WRITE")
    check_records(bench, ring.posted, {(2, 0): m.ST_SRC_FAULT})
    sent = [p for p in bench.packets if not p.desc["retransmit"]]
    assert all(p.owner["number"] >= 8 for p in sent), "a packet of a faulting page was sent"
    for pkt in sent:
        check_packet(bench, pkt, pkt.owner["number"], pkt.desc["va"], pkt.desc["len"],
                     0x40_0030 + pkt.desc["va"] - 0xB0_0000)
    retried = [addr for client, addr, _ in bench.mem.reads if client == "sr" and addr >> 12 in (0x400, 0x401)]
    dut._log.info("%d packets sent, %d source bursts on the faulting pages", len(sent), len(retried))
