"""kh_tx unit tests of the resend bound while one VC has no room in kh_fmt."""

from types import SimpleNamespace

import cocotb

import tx_models as m
from tx_bench import CANCEL
from tx_cases import Ring, check_packet, check_records, check_write_packets
from tx_vc_cases import VC1_OPS, RoomBench, served_job

CAP = 24  # resends kh_rel keeps out
LAG = 64  # request lag of the resend bound
NEAR = 32  # later resends still allowed ahead
STAGED = 64  # flits of the own VC allowed ahead
HOLD = 1500

# Failure texts the suite matches
LATE_OTHER = "resend late while the other VC was held"
LATE_HELD = "resend of the held VC late after its room returned"
LATE = "resend late"


def vc_of(pkt):
    return int(pkt.desc["opcode"] in VC1_OPS)


def flits(pkt):
    return 1 + pkt.need


class HoldBench(RoomBench):
    """Room bench with a kh_rel model that offers planned resends at their due cycle, at most CAP
    out at once, and records room, packet ends, copies and cancels."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed, latency=200)
        self.sr_limit = 28  # bulk share of the 32 reads of the memory port
        self.auto_done = False
        self.room_log = {}  # cycle -> i_vc_room
        self.holds = []  # (vc, first cycle, end cycle)
        self.resends = []
        self.by_tag = {}
        self.waiting = []  # planned resends not yet offered, in due order
        self.strays = []  # copies or cancels of no planned resend
        self.not_taken = []  # cycles with an offer left on the port
        self.capped = 0  # cycles an offer waited for the cap
        self.ended = 0
        self.seen_packets = 0
        self.seen_cancels = 0
        self.hooks.append(self.track)

    def hold(self, vc, first, cycles):
        self.holds.append((vc, first, first + cycles))

    def plan(self, pkt, due, src, cancel=None):
        """A resend of pkt due in cycle due. src is its source address (None when it reads nothing),
        cancel the page_fault bit of the cancel it must get, or None for a copy."""
        tag = dict(pkt.tag)
        tag["attempt"] += 1
        resend = SimpleNamespace(pkt=pkt, due=due, src=src, cancel=cancel, tag=tag, offered=None, copy=None,
                                 cancelled=None, vc=vc_of(pkt))
        self.resends.append(resend)
        self.by_tag[(tag["index"], tag["gen"], tag["attempt"])] = resend
        self.waiting.append(resend)
        self.waiting.sort(key=lambda r: r.due)
        return resend

    def outstanding(self):
        return sum(r.offered is not None and r.copy is None and r.cancelled is None for r in self.resends)

    def resolved(self):
        return all((r.copy is not None and r.copy.done) or r.cancelled is not None for r in self.resends)

    def track(self):
        d = self.dut
        self.room_log[self.cycle] = int(d.i_vc_room.value)
        for vc, first, end in self.holds:
            if self.cycle + 1 == first:
                self.vc_room &= ~(1 << vc)
            if self.cycle + 1 == end:
                self.vc_room |= 1 << vc

        # Packets finish in order on the one stream
        while self.ended < len(self.packets) and self.packets[self.ended].done:
            self.packets[self.ended].end = self.cycle
            self.ended += 1

        # Copies and cancels
        for pkt in self.packets[self.seen_packets:]:
            if pkt.desc["retransmit"]:
                resend = self.by_tag.get((pkt.tag["index"], pkt.tag["gen"], pkt.tag["attempt"]))
                if resend is None or resend.copy is not None or resend.cancelled is not None:
                    self.strays.append(("copy", self.cycle, pkt.tag))
                else:
                    resend.copy = pkt
        self.seen_packets = len(self.packets)
        for cycle, word in self.cancel_words[self.seen_cancels:]:
            cancel = CANCEL.unpack(word)
            tag = m.TAG.unpack(cancel["tag"])
            resend = self.by_tag.get((tag["index"], tag["gen"], tag["attempt"]))
            if resend is None or resend.copy is not None or resend.cancelled is not None:
                self.strays.append(("cancel", cycle, tag))
            else:
                resend.cancelled = (cycle, cancel["page_fault"])
        self.seen_cancels = len(self.cancel_words)

        # Offers of the next cycle
        if self.resend_queue:
            self.not_taken.append(self.cycle)
            return
        if self.waiting and self.waiting[0].due <= self.cycle + 1:
            if self.outstanding() >= CAP:
                self.capped += 1
                return
            resend = self.waiting.pop(0)
            resend.offered = self.cycle + 1
            self.resend_queue.append(m.RESEND.pack(owner=resend.pkt.desc["owner"], tag=m.TAG.pack(**resend.tag),
                                                   avoid_path=2))

    # BOUND
    def lines_of(self, resend):
        if resend.src is None:
            return set()
        first = resend.src & ~63
        return set(range(first, resend.src + resend.pkt.desc["len"], 64))

    def assign_bursts(self):
        """Gives every source burst to one resend: the earliest offered one that covers its lines and
        still needs them. Neighbouring packets share a line, so each reads it in a burst of its own."""
        self.own_bursts = {id(r): [] for r in self.resends}
        covered = {id(r): set() for r in self.resends}
        offered = sorted((r for r in self.resends if r.offered is not None), key=lambda r: r.offered)
        for (client, addr, beats), (_, ar, last_r) in zip(self.mem.reads, self.mem.spans):
            if client != "sr" or last_r is None:
                continue
            lines = set(range(addr, addr + 64 * beats, 64))
            for resend in offered:
                if resend.offered > ar:
                    break
                if lines <= self.lines_of(resend) and not lines <= covered[id(resend)]:
                    covered[id(resend)] |= lines
                    self.own_bursts[id(resend)].append((ar, last_r, lines))
                    break

    def own_read(self, resend, whole=True):
        """Cycles in which a source burst of the resend was out at the memory, from its AR to its
        last R beat. A gap between its bursts is a wait inside the unit and is not counted. None when
        whole is set and its lines were not all read again."""
        if not hasattr(self, "own_bursts"):
            self.assign_bursts()
        busy = set()
        read = set()
        for ar, last_r, lines in self.own_bursts[id(resend)]:
            busy.update(range(ar, last_r))
            read |= lines
        if whole and not self.lines_of(resend) <= read:
            return None
        resend.read = (min(busy, default=0), max(busy, default=-1) + 1)
        return len(busy)

    def room_off(self, vc, first, end):
        return sum(1 for cycle in range(first, end) if not (self.room_log.get(cycle, 0b11) >> vc) & 1)

    def copy_bound(self, resend):
        """Latest cycle for the last flit of the copy: due, request lag, own source read and flits,
        cycles without room on its VC, copies of its VC that fell due before it or less than NEAR
        cycles after it and left first, and at most STAGED flits of new packets of its VC."""
        pkt = resend.copy
        read = self.own_read(resend)
        assert read is not None, f"no source read found for the resend of tag {resend.tag}"
        room = self.room_off(resend.vc, resend.due, pkt.end)
        ahead = sum(flits(r.copy) for r in self.resends if r is not resend and r.copy is not None
                    and r.vc == resend.vc and r.due < resend.due + NEAR and resend.due <= r.copy.cycle < pkt.cycle)
        staged = sum(flits(p) for p in self.packets if not p.desc["retransmit"] and vc_of(p) == resend.vc
                     and resend.due <= p.cycle < pkt.cycle)
        return resend.due + LAG + read + flits(pkt) + room + ahead + min(STAGED, staged)

    def cancel_bound(self, resend):
        """Latest cycle for a cancel: due, request lag, its own source read if it made one, and the
        copies of either VC that fell due before it or less than NEAR cycles after it and launched
        first. Room is not among its waits, because a cancel pushes no descriptor."""
        cycle = resend.cancelled[0]
        read = self.own_read(resend, whole=False)
        ahead = sum(flits(r.copy) for r in self.resends if r.copy is not None
                    and r.due < resend.due + NEAR and resend.due <= r.copy.cycle < cycle)
        return resend.due + LAG + read + ahead


def first_copies(bench, opcode):
    return sorted((p for p in bench.packets if p.desc["opcode"] == opcode and not p.desc["retransmit"]),
                  key=lambda p: p.owner["number"])


def write_source(ring, pkt):
    posted = next(d for d in ring.posted if d["remote"] <= pkt.desc["va"] < d["remote"] + d["len"])
    return posted["local"] + pkt.desc["va"] - posted["remote"]


def job_source(job, pkt):
    return job["src_va"] + pkt.desc["va"] - job["dst_va"]


def check_handshakes(bench):
    assert not bench.strays, f"copies or cancels of no open resend: {bench.strays[:4]}"
    assert not bench.not_taken, f"resends not taken in the cycle offered, first at {bench.not_taken[0]}"


def check_copies(bench):
    """Fields and payload of every copy, and a cancel for exactly the resends that expect one."""
    for resend in bench.resends:
        pkt = resend.pkt
        if resend.cancel is not None:
            assert resend.copy is None and resend.cancelled is not None, f"tag {resend.tag}: copy instead of a cancel"
            assert resend.cancelled[1] == resend.cancel, f"tag {resend.tag}: cancel page_fault {resend.cancelled[1]}"
            continue
        copy = resend.copy
        assert copy is not None and resend.cancelled is None, f"tag {resend.tag}: cancelled instead of sent"
        assert copy.tag == resend.tag and copy.desc["avoid_valid"] and copy.desc["avoid_path"] == 2, copy.desc
        assert copy.desc["opcode"] == pkt.desc["opcode"] and copy.owner == pkt.owner, copy.desc
        if resend.src is None:
            same = ("va", "aux_va", "len", "read_tag", "dst_node", "dst_vi", "src_vi", "pdid")
            assert all(copy.desc[name] == pkt.desc[name] for name in same), f"{copy.desc} against {pkt.desc}"
            continue
        check_packet(bench, copy, pkt.owner["number"], pkt.desc["va"], pkt.desc["len"], resend.src)


def check_due_order(bench, vc):
    """Copies of a VC whose resends fell due at least NEAR cycles apart leave in due order."""
    copies = sorted((r for r in bench.resends if r.vc == vc and r.copy is not None), key=lambda r: r.due)
    for early, later in zip(copies, copies[1:]):
        if later.due - early.due >= NEAR:
            assert early.copy.cycle < later.copy.cycle, \
                f"VC{vc} resends out of due order: due {early.due} left {early.copy.cycle}, " \
                f"due {later.due} left {later.copy.cycle}"


def late_copies(bench, vc):
    late = []
    slack = None
    for resend in bench.resends:
        if resend.vc != vc or resend.copy is None:
            continue
        bound = bench.copy_bound(resend)
        bench.dut._log.info("VC%d resend of packet %d: due %d, offered %d, read %d to %d (%d), head %d, last flit %d, "
                            "bound %d", vc, resend.pkt.owner["number"], resend.due, resend.offered, *resend.read,
                            bench.own_read(resend), resend.copy.cycle, resend.copy.end, bound)
        slack = bound - resend.copy.end if slack is None else min(slack, bound - resend.copy.end)
        if resend.copy.end > bound:
            late.append((resend.pkt.owner["number"], resend.due, resend.copy.end, resend.copy.end - bound))
    return late, slack


def check_held(bench, vc):
    late, slack = late_copies(bench, vc)
    bench.dut._log.info("VC%d (held): %d copies, least slack %s cycles", vc, len(
        [r for r in bench.resends if r.vc == vc and r.copy is not None]), slack)
    assert not late, f"{len(late)} VC{vc} copies: {LATE_HELD} (number, due, last flit, late by): {late}"


def check_other(bench, vc):
    late, slack = late_copies(bench, vc)
    bench.dut._log.info("VC%d: %d copies, least slack %s cycles, %d cycles of offers held by the cap", vc, len(
        [r for r in bench.resends if r.vc == vc and r.copy is not None]), slack, bench.capped)
    assert not late, f"{len(late)} VC{vc} copies: {LATE_OTHER} (number, due, last flit, late by): {late}"


def check_cancels(bench):
    late = []
    for resend in bench.resends:
        if resend.cancelled is None:
            continue
        bound = bench.cancel_bound(resend)
        bench.dut._log.info("cancel of packet %d (page_fault %d): due %d, offered %d, read %d to %d, cancel %d, "
                            "bound %d", resend.pkt.owner["number"], resend.cancelled[1], resend.due, resend.offered,
                            *resend.read, resend.cancelled[0], bound)
        if resend.cancelled[0] > bound:
            late.append((resend.pkt.owner["number"], resend.due, resend.cancelled[0], resend.cancelled[0] - bound))
    assert not late, f"{len(late)} cancels of the held VC late (number, due, cancel, late by): {late}"


async def finish(bench, messages):
    """Done events for every final count, then one OK record per message."""
    bench.vc_room = 0b11
    bench.holds.clear()
    bench.auto_done = True
    bench.waiting_finals.extend(bench.finals)
    await bench.wait(lambda: len(bench.recs) == len(messages), 30000, "CQ records")
    check_records(bench, messages)


async def settle_cancels(bench, start, held, messages):
    """End of a case with cancels of the held VC: none of them may wait for its room."""
    await bench.wait(bench.resolved, 4 * HOLD, "every resend sent or cancelled")
    await bench.wait(lambda: all(p.done for p in bench.packets), 2000, "last payload")
    bench.mem.faults.clear()

    check_handshakes(bench)
    check_copies(bench)
    held_back = [r for r in bench.resends if r.cancelled and r.cancelled[0] >= start + HOLD]
    assert not held_back, f"{len(held_back)} cancels of the held VC waited for its room"
    check_cancels(bench)
    check_due_order(bench, held)
    check_held(bench, held)
    check_other(bench, 1 - held)
    await finish(bench, messages)
    check_write_packets(bench, messages)


async def hold_case(dut, seed, held):
    """Room of VC held off for HOLD cycles while 20 resends of that VC and 10 of the other fall due."""
    bench = HoldBench(dut, seed)
    await bench.start()
    writes = Ring(bench, 0)
    queued = Ring(bench, 1)
    Ring(bench, 5)
    count = {held: 20, 1 - held: 10}
    writes.post(1, count[0] * 1024, 0x20_0030, 0x80_0000)
    job = served_job(0, count[1] * 1024)
    bench.job_queue.append(m.JOB.pack(**job))
    total = count[0] + len(m.split(job["dst_va"], job["len"], 1024))
    await bench.wait(lambda: len(bench.packets) == total and all(p.done for p in bench.packets), 20000,
                     "first copies")
    lost = {0: first_copies(bench, m.OP_WRITE), 1: first_copies(bench, m.OP_READ_RESP)[:count[1]]}
    source = {0: lambda p: write_source(writes, p), 1: lambda p: job_source(job, p)}

    # New packets of the held VC wait at the queue head throughout
    start = bench.cycle + 10
    bench.hold(held, start, HOLD)
    news = []
    if held == 0:
        queued.post(1, 16 * 1024, 0x30_0010, 0xB0_0000)
    else:
        news.append(served_job(1, 8 * 1024))
        bench.job_queue.append(m.JOB.pack(**news[0]))

    # The held VC every 35 cycles from the start. The other VC every 138 cycles from 100 cycles in,
    # so that its last copy lands just after the room returns.
    for number, pkt in enumerate(lost[held]):
        bench.plan(pkt, start + 20 + 35 * number, source[held](pkt))
    for number, pkt in enumerate(lost[1 - held]):
        bench.plan(pkt, start + 100 + 138 * number, source[1 - held](pkt))
    await bench.wait(bench.resolved, 4 * HOLD, "every resend sent")
    await bench.wait(lambda: all(p.done for p in bench.packets), 2000, "last payload")

    check_handshakes(bench)
    check_copies(bench)
    check_due_order(bench, held)
    check_due_order(bench, 1 - held)
    check_held(bench, held)
    check_other(bench, 1 - held)

    await finish(bench, writes.posted + queued.posted)
    check_write_packets(bench, writes.posted + queued.posted)
    for one in [job] + news:
        pieces = m.split(one["dst_va"], one["len"], 1024)

        def sent():
            return sorted((p for p in bench.packets if p.desc["opcode"] == m.OP_READ_RESP and p.done
                           and not p.desc["retransmit"] and p.desc["read_tag"] == one["read_tag"]),
                          key=lambda p: p.owner["number"])

        await bench.wait(lambda: len(sent()) >= len(pieces), 5000, "READ_RESPs of the job")
        assert len(sent()) == len(pieces), f"{len(sent())} READ_RESPs for {len(pieces)} pieces"
        for number, (pkt, (offset, size)) in enumerate(zip(sent(), pieces)):
            check_packet(bench, pkt, number, one["dst_va"] + offset, size, one["src_va"] + offset)


@cocotb.test()
async def hold_vc0_resend_vc1(dut):
    """No VC0 room for 1,500 cycles while 20 WRITE resends and 10 READ_RESP resends fall due:
    every READ_RESP copy keeps the resend bound, every WRITE copy keeps it counted from the
    return of VC0 room, in due order."""
    await hold_case(dut, seed=61, held=0)


@cocotb.test()
async def hold_vc1_resend_vc0(dut):
    """No VC1 room for 1,500 cycles while 20 READ_RESP resends and 10 WRITE resends fall due."""
    await hold_case(dut, seed=62, held=1)


@cocotb.test()
async def burst_20_writes(dut):
    """Twenty 1 KiB WRITE resends due within 300 cycles at 200-cycle read latency, with new
    packets of a 64 KiB WRITE queued and both VCs open: every copy keeps the resend bound."""
    bench = HoldBench(dut, seed=63)
    await bench.start()
    lost = Ring(bench, 0)
    busy = Ring(bench, 1)
    lost.post(1, 20 * 1024, 0x20_0030, 0x80_0000)
    await bench.wait(lambda: sum(p.done for p in bench.packets) == 20, 20000, "first copies")
    busy.post(1, 65536, 0x30_0010, 0xA0_0000)
    await bench.wait(lambda: sum(p.desc["va"] >= 0xA0_0000 for p in bench.packets) >= 4, 5000, "new packets")

    start = bench.cycle + 2
    lost_copies = [p for p in first_copies(bench, m.OP_WRITE) if p.desc["va"] < 0xA0_0000]
    for number, pkt in enumerate(lost_copies):
        bench.plan(pkt, start + 15 * number + bench.rng.randint(0, 14), write_source(lost, pkt))
    assert max(r.due for r in bench.resends) - start < 300
    await bench.wait(bench.resolved, 4000, "every resend sent")

    check_handshakes(bench)
    check_copies(bench)
    late, slack = late_copies(bench, 0)
    dut._log.info("20 WRITE copies, least slack %s cycles, %d cycles of offers held by the cap", slack, bench.capped)
    assert not late, f"{len(late)} copies: {LATE} (number, due, last flit, late by): {late}"

    await finish(bench, lost.posted + busy.posted)
    check_write_packets(bench, lost.posted + busy.posted)


@cocotb.test()
async def hold_vc0_cancels(dut):
    """No VC0 room while WRITE resends fall due: 15 copies wait for room, five resends reading a
    faulting page and four of a stopped message are cancelled without it, and ten READ_RESP resends
    keep their bound."""
    bench = HoldBench(dut, seed=64)
    await bench.start()
    writes = Ring(bench, 0)
    stopped = Ring(bench, 2)
    Ring(bench, 5)
    writes.post(1, 20 * 1024, 0x20_0030, 0x80_0000)
    stopped.post(1, 4 * 1024, 0x50_0000, 0xC0_0000)
    job = served_job(0, 10 * 1024)
    bench.job_queue.append(m.JOB.pack(**job))
    total = 24 + len(m.split(job["dst_va"], job["len"], 1024))
    await bench.wait(lambda: len(bench.packets) == total and all(p.done for p in bench.packets), 20000,
                     "first copies")
    victims = [p for p in first_copies(bench, m.OP_WRITE) if p.desc["va"] >= 0xC0_0000]
    key = (victims[0].owner["slot"], victims[0].desc["msg_gen"])
    bench.stop_queue.append(m.MSG_REF.pack(slot=key[0], gen=key[1]))
    await bench.wait(lambda: any((f["slot"], f["gen"]) == key for f in bench.finals), 2000, "final of the stop")

    # Packets 3 to 7 read page 0x201000
    bench.mem.fault(0x20_1000, m.MFLT_PAGE)
    lost = [p for p in first_copies(bench, m.OP_WRITE) if p.desc["va"] < 0xC0_0000]
    faulting = {p.owner["number"] for p in lost
                if write_source(writes, p) >> 12 <= 0x201 <= (write_source(writes, p) + p.desc["len"] - 1) >> 12}
    assert len(faulting) == 5, faulting

    start = bench.cycle + 10
    bench.hold(0, start, HOLD)
    for number, pkt in enumerate(lost):
        bench.plan(pkt, start + 20 + 35 * number, write_source(writes, pkt),
                   cancel=1 if number in faulting else None)
    for number, pkt in enumerate(victims):
        bench.plan(pkt, start + 60 + 150 * number, write_source(stopped, pkt), cancel=0)
    for number, pkt in enumerate(first_copies(bench, m.OP_READ_RESP)):
        bench.plan(pkt, start + 100 + 120 * number, job_source(job, pkt))
    await settle_cancels(bench, start, 0, writes.posted + stopped.posted)


@cocotb.test()
async def hold_vc1_cancels(dut):
    """No VC1 room while READ_RESP resends fall due: 15 copies wait for room, five resends reading
    a faulting page are cancelled without it, and ten WRITE resends keep their bound."""
    bench = HoldBench(dut, seed=65)
    await bench.start()
    writes = Ring(bench, 0)
    Ring(bench, 5)
    writes.post(1, 10 * 1024, 0x20_0030, 0x80_0000)
    job = served_job(0, 20 * 1024)
    bench.job_queue.append(m.JOB.pack(**job))
    total = 10 + len(m.split(job["dst_va"], job["len"], 1024))
    await bench.wait(lambda: len(bench.packets) == total and all(p.done for p in bench.packets), 20000,
                     "first copies")

    # Pieces 4 to 8 read page 0x701000
    bench.mem.fault(0x70_1000, m.MFLT_PAGE)
    lost = first_copies(bench, m.OP_READ_RESP)[:20]
    faulting = {p.owner["number"] for p in lost
                if job_source(job, p) >> 12 <= 0x701 <= (job_source(job, p) + p.desc["len"] - 1) >> 12}
    assert len(faulting) == 5, faulting

    start = bench.cycle + 10
    bench.hold(1, start, HOLD)
    for number, pkt in enumerate(lost):
        bench.plan(pkt, start + 20 + 35 * number, job_source(job, pkt), cancel=1 if number in faulting else None)
    for number, pkt in enumerate(first_copies(bench, m.OP_WRITE)):
        bench.plan(pkt, start + 100 + 138 * number, write_source(writes, pkt))
    await settle_cancels(bench, start, 1, writes.posted)


@cocotb.test()
async def hold_vc0_read_req(dut):
    """No VC0 room while 16 READ_REQ resends fall due, which read nothing and wait only for room,
    and ten READ_RESP resends keep their bound."""
    bench = HoldBench(dut, seed=66)
    await bench.start()
    reads = Ring(bench, 1)
    Ring(bench, 5)
    reads.post(2, 16 * 65536, 0x100_0000, 0x4000_0000)
    job = served_job(0, 10 * 1024)
    bench.job_queue.append(m.JOB.pack(**job))
    total = 16 + len(m.split(job["dst_va"], job["len"], 1024))
    await bench.wait(lambda: len(bench.packets) == total and all(p.done for p in bench.packets), 20000,
                     "first copies")
    requests = sorted(first_copies(bench, m.OP_READ_REQ), key=lambda p: p.desc["aux_va"])
    assert len(requests) == 16

    start = bench.cycle + 10
    bench.hold(0, start, HOLD)
    for number, pkt in enumerate(requests):
        bench.plan(pkt, start + 20 + 35 * number, None)
    for number, pkt in enumerate(first_copies(bench, m.OP_READ_RESP)[:10]):
        bench.plan(pkt, start + 100 + 138 * number, job_source(job, pkt))
    await bench.wait(bench.resolved, 4 * HOLD, "every resend sent")
    await bench.wait(lambda: all(p.done for p in bench.packets), 2000, "last payload")

    check_handshakes(bench)
    check_copies(bench)
    check_due_order(bench, 0)
    check_due_order(bench, 1)
    check_held(bench, 0)
    check_other(bench, 1)
    await finish(bench, reads.posted)
