"""kh_tx unit tests of the launch by kh_fmt ring room: room claims, a VC0 launch past a full VC1."""

from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

import tx_models as m
from tx_bench import Bench
from tx_cases import PDID, Ring, check_packet, check_write_packets

VC1_OPS = (m.OP_READ_RESP, m.OP_READ_ERR)


class RoomBench(Bench):
    """Bench whose kh_fmt model shows a room flag per VC and checks every claim against the packets."""

    def __init__(self, dut, seed, latency=40):
        super().__init__(dut, seed, latency)
        self.vc_room = 0b11
        self.claims = deque()  # (cycle, vc, flits) not yet matched by a descriptor
        self.claimed = []  # every claim, in order
        self.matched = 0  # packets compared with their claim
        self.hooks.append(self.check_claims)

    def idle_inputs(self):
        super().idle_inputs()
        self.dut.i_vc_room.value = 0

    async def start(self):
        await super().start()
        cocotb.start_soon(self.drive_room())

    async def drive_room(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            self.dut.i_vc_room.value = 0 if self.reset_left else self.vc_room

    def check_claims(self):
        d = self.dut
        if int(d.o_claim_valid.value):
            vc = int(d.o_claim_vc.value)
            assert (int(d.i_vc_room.value) >> vc) & 1, f"claim on VC{vc} without room"
            claim = (self.cycle, vc, int(d.o_claim_flits.value))
            self.claims.append(claim)
            self.claimed.append(claim)
        # Descriptors leave in claim order, each with the flits it claimed
        while self.matched < len(self.packets):
            pkt = self.packets[self.matched]
            assert self.claims, f"descriptor without a claim: {pkt.desc}"
            cycle, vc, flits = self.claims.popleft()
            want = (int(pkt.desc["opcode"] in VC1_OPS), 1 + pkt.need)
            assert (vc, flits) == want, f"claim {(vc, flits)} at cycle {cycle} for a packet of {want}"
            assert cycle < pkt.cycle, "descriptor in the cycle of its claim"
            self.matched += 1


def served_job(index, length):
    return dict(src_va=0x70_0000 + index * 0x2_0000 + 0x10, dst_va=0xA0_0000 + index * 0x2_0000 + 0x30,
                len=length, peer_node=44, peer_vi=6, vi=5, pdid=PDID[5], peer_inc=0x99,
                read_tag=(index << 8) | 3, path=1)


def check_job_packets(bench, job):
    pkts = sorted((p for p in bench.packets if p.desc["opcode"] == m.OP_READ_RESP
                   and p.desc["read_tag"] == job["read_tag"]), key=lambda p: p.owner["number"])
    pieces = m.split(job["dst_va"], job["len"], 1024)
    assert len(pkts) == len(pieces), f"{len(pkts)} READ_RESPs for {len(pieces)} pieces"
    for number, (pkt, (offset, size)) in enumerate(zip(pkts, pieces)):
        check_packet(bench, pkt, number, job["dst_va"] + offset, size, job["src_va"] + offset)


def vc1_sent(bench):
    return [p for p in bench.packets if p.desc["opcode"] in VC1_OPS]


@cocotb.test()
async def vc0_launch_past_full_vc1(dut):
    """With no VC1 room, the packets of a WRITE message launch and leave past a landed READ_RESP
    resend, which leaves once VC1 has room again."""
    bench = RoomBench(dut, seed=41)
    await bench.start()
    bench.auto_done = False
    writes = Ring(bench, 0)
    Ring(bench, 5)
    job = served_job(0, 900)
    bench.job_queue.append(m.JOB.pack(**job))
    await bench.wait(lambda: bench.packets and bench.packets[0].done, 5000)
    resp = bench.packets[0]
    assert resp.desc["opcode"] == m.OP_READ_RESP

    bench.vc_room = 0b01
    tag = dict(resp.tag)
    tag["attempt"] = 1
    bench.resend_queue.append(m.RESEND.pack(owner=resp.desc["owner"], tag=m.TAG.pack(**tag), avoid_path=2))
    start = bench.cycle
    await bench.wait(lambda: bench.cycle > start + 300)
    writes.post(1, 4096, 0x20_0010, 0x80_0000)
    await bench.wait(lambda: len(bench.packets) == 5 and all(p.done for p in bench.packets), 20000)
    assert all(p.desc["opcode"] == m.OP_WRITE for p in bench.packets[1:])
    dut._log.info("four WRITE packets left while a READ_RESP resend waited for VC1 room")

    reopen = bench.cycle
    bench.vc_room = 0b11
    await bench.wait(lambda: len(bench.packets) == 6 and bench.packets[5].done, 2000)
    again = bench.packets[5]
    assert again.desc["retransmit"] and again.tag == tag
    check_packet(bench, again, 0, job["dst_va"], job["len"], job["src_va"])
    bench.auto_done = True
    bench.waiting_finals.extend(bench.finals)
    await bench.wait(lambda: len(bench.recs) == 1, 20000)
    check_write_packets(bench, writes.posted)
    assert all(vc == 0 for cycle, vc, _ in bench.claimed if start < cycle <= reopen), "VC1 claimed without room"


@cocotb.test()
async def resend_past_blocked_head(dut):
    """A WRITE resend launches past a READ_RESP at the queue head that has no VC1 room, and the
    READ_RESP follows once room returns."""
    bench = RoomBench(dut, seed=42)
    await bench.start()
    bench.auto_done = False
    writes = Ring(bench, 0)
    Ring(bench, 5)
    writes.post(1, 1024, 0x20_0000, 0x80_0000)
    await bench.wait(lambda: bench.packets and bench.packets[0].done, 5000)
    wr = bench.packets[0]

    bench.vc_room = 0b01
    job = served_job(1, 2048)
    bench.job_queue.append(m.JOB.pack(**job))
    start = bench.cycle
    await bench.wait(lambda: bench.cycle > start + 300)
    assert not vc1_sent(bench)
    tag = dict(wr.tag)
    tag["attempt"] = 1
    bench.resend_queue.append(m.RESEND.pack(owner=wr.desc["owner"], tag=m.TAG.pack(**tag), avoid_path=2))
    offered = bench.cycle
    await bench.wait(lambda: any(p.desc["retransmit"] for p in bench.packets), 2000)
    again = next(p for p in bench.packets if p.desc["retransmit"])
    await bench.wait(lambda: again.done, 2000)
    dut._log.info("WRITE resend left %d cycles after it was offered, no VC1 room", again.cycle - offered)
    assert not vc1_sent(bench)
    assert again.tag == tag
    check_packet(bench, again, wr.owner["number"], wr.desc["va"], wr.desc["len"], 0x20_0000)

    bench.vc_room = 0b11
    await bench.wait(lambda: len(vc1_sent(bench)) == 3 and all(p.done for p in bench.packets), 5000)
    check_job_packets(bench, job)
    bench.auto_done = True
    bench.waiting_finals.extend(bench.finals)
    await bench.wait(lambda: len(bench.recs) == 1, 20000)




def tag_key(tag):
    return tag["index"], tag["gen"]


async def offer_resends(bench, pkts, gap):
    """Offer one resend of each packet, gap cycles apart, and return the cycle each was taken."""
    taken = {}
    for pkt in pkts:
        tag = dict(pkt.tag)
        tag["attempt"] = 1
        bench.resend_queue.append(m.RESEND.pack(owner=pkt.desc["owner"], tag=m.TAG.pack(**tag), avoid_path=2))
        await bench.wait(lambda: not bench.resend_queue, 100, "resend taken")
        taken[tag_key(pkt.tag)] = bench.cycle
        start = bench.cycle
        await bench.wait(lambda: bench.cycle >= start + gap, gap + 1)
    return taken


async def resends_past_held_vc(dut, held, seed):
    """Eighteen resends of the held VC land and wait for room while six resends of the other VC fall
    due one by one. Each of the six leaves within the resend bound, and the held ones leave with
    their payload once room returns."""
    bench = RoomBench(dut, seed=seed, latency=200)
    await bench.start()
    bench.sr_limit = 28
    bench.auto_done = False
    writes = Ring(bench, 0)
    Ring(bench, 5)
    job = served_job(3, 18 * 1024)
    bench.job_queue.append(m.JOB.pack(**job))
    writes.post(1, 18 * 1024, 0x20_0030, 0x80_0000)
    await bench.wait(lambda: len(bench.packets) == 37 and all(p.done for p in bench.packets), 20000)
    by_vc = {0: [], 1: []}
    for pkt in bench.packets:
        by_vc[int(pkt.desc["opcode"] in VC1_OPS)].append(pkt)
    free = 1 - held

    # Resends of the held VC come first and take whatever the lane gives them
    bench.vc_room = 1 << free
    before = len(bench.packets)
    await offer_resends(bench, by_vc[held][:18], 8)
    start = bench.cycle
    await bench.wait(lambda: bench.cycle > start + 300)
    offered = await offer_resends(bench, by_vc[free][:6], 60)
    await bench.wait(lambda: sum(p.desc["retransmit"] and p.done for p in bench.packets) == 6, 2000,
                     f"six resends of VC{free}")
    later = bench.packets[before:]
    assert all(int(p.desc["opcode"] in VC1_OPS) == free for p in later), "a resend left without room"

    # Bound: the request, 64 cycles, the longest source read that started after the request and
    # ended before the copy left, and at most 64 flits of the same VC ahead of it
    late = []
    waits = []
    for n, pkt in enumerate(later):
        request = offered[tag_key(pkt.tag)]
        reads = [end - begin for client, begin, end in bench.mem.spans
                 if client == "sr" and end is not None and begin >= request and end < pkt.cycle]
        others = sum(p.need + 1 for p in later[:n] if p.cycle >= request)
        bound = request + 64 + max(reads, default=0) + min(64, others)
        waits.append(pkt.cycle - request)
        if pkt.cycle > bound:
            late.append((pkt.owner["number"], pkt.cycle - bound))
    dut._log.info("VC%d held: resends of VC%d left %s cycles after their offers", held, free, waits)
    assert not late, f"resends of VC{free} past the bound while VC{held} has no room (packet, cycles): {late}"

    # Room again: the held resends leave with their payload
    bench.vc_room = 0b11
    await bench.wait(lambda: sum(p.desc["retransmit"] and p.done for p in bench.packets) == 24, 5000,
                     f"resends of VC{held}")
    for pkt in bench.packets[before:]:
        if pkt.desc["opcode"] == m.OP_WRITE:
            src = 0x20_0030 + pkt.desc["va"] - 0x80_0000
        else:
            src = job["src_va"] + pkt.desc["va"] - job["dst_va"]
        check_packet(bench, pkt, pkt.owner["number"], pkt.desc["va"], pkt.desc["len"], src)
    bench.auto_done = True
    bench.waiting_finals.extend(bench.finals)
    await bench.wait(lambda: len(bench.recs) == 1, 20000)
    check_write_packets(bench, writes.posted)
    assert not bench.cancels


@cocotb.test()
async def vc1_resends_past_held_vc0(dut):
    """No VC0 room while its resends hold the lane: READ_RESP resends keep the resend bound."""
    await resends_past_held_vc(dut, held=0, seed=45)


@cocotb.test()
async def vc0_resends_past_held_vc1(dut):
    """No VC1 room while its resends hold the lane: WRITE resends keep the resend bound."""
    await resends_past_held_vc(dut, held=1, seed=46)
