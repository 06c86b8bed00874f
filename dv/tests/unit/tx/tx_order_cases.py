"""kh_tx unit tests of the resend order across VCs and source reads."""

import cocotb

import tx_models as m
from tx_cases import Ring, check_packet, check_records, setup
from tx_vc_cases import RoomBench, served_job


@cocotb.test()
async def resend_past_blocked_resend(dut):
    """A WRITE resend launches while a READ_RESP resend ahead of it in the resend queue has no VC1 room."""
    bench = RoomBench(dut, seed=43)
    await bench.start()
    bench.auto_done = False
    writes = Ring(bench, 0)
    Ring(bench, 5)
    job = served_job(2, 900)
    bench.job_queue.append(m.JOB.pack(**job))
    writes.post(1, 1024, 0x20_0000, 0x80_0000)
    await bench.wait(lambda: len(bench.packets) == 2 and all(p.done for p in bench.packets), 5000)
    resp = next(p for p in bench.packets if p.desc["opcode"] == m.OP_READ_RESP)
    wr = next(p for p in bench.packets if p.desc["opcode"] == m.OP_WRITE)

    bench.vc_room = 0b01
    tags = []
    for pkt in (resp, wr):
        tag = dict(pkt.tag)
        tag["attempt"] = 1
        tags.append(tag)
        bench.resend_queue.append(m.RESEND.pack(owner=pkt.desc["owner"], tag=m.TAG.pack(**tag), avoid_path=2))
    offered = bench.cycle
    await bench.wait(lambda: bench.cycle > offered + 400)
    again = [p for p in bench.packets if p.desc["retransmit"]]
    assert [p.desc["opcode"] for p in again] == [m.OP_WRITE], \
        f"WRITE resend waits behind a READ_RESP resend with no VC1 room, {len(again)} resends out after 400 cycles"

    bench.vc_room = 0b11
    await bench.wait(lambda: len(bench.packets) == 4 and all(p.done for p in bench.packets), 2000)
    check_packet(bench, again[0], wr.owner["number"], wr.desc["va"], wr.desc["len"], 0x20_0000)
    bench.auto_done = True
    bench.waiting_finals.extend(bench.finals)
    await bench.wait(lambda: len(bench.recs) == 1, 20000)


@cocotb.test()
async def read_req_resend_past_reads(dut):
    """A READ_REQ resend offered behind eight WRITE resends at 200-cycle read latency leaves
    while their source reads are still out."""
    bench = await setup(dut, seed=59, latency=200)
    bench.auto_done = False
    writes = Ring(bench, 0)
    reads = Ring(bench, 1)
    writes.post(1, 8 * 1024, 0x20_0040, 0x80_0000)
    reads.post(2, 4096, 0x40_0000, 0xA0_0000)
    await bench.wait(lambda: len(bench.packets) == 9 and all(p.done for p in bench.packets), 20000)
    wrs = sorted((p for p in bench.packets if p.desc["opcode"] == m.OP_WRITE), key=lambda p: p.owner["number"])
    req = next(p for p in bench.packets if p.desc["opcode"] == m.OP_READ_REQ)

    before = len(bench.packets)
    for pkt in wrs + [req]:
        tag = dict(pkt.tag)
        tag["attempt"] = 1
        bench.resend_queue.append(m.RESEND.pack(owner=pkt.desc["owner"], tag=m.TAG.pack(**tag), avoid_path=2))
    offered = bench.cycle
    await bench.wait(lambda: sum(p.desc["retransmit"] and p.done for p in bench.packets) == 9, 5000)
    later = bench.packets[before:]
    order = [p.desc["opcode"] for p in later]
    resent_read = next(p for p in later if p.desc["opcode"] == m.OP_READ_REQ)
    first_write = min(p.cycle for p in later if p.desc["opcode"] == m.OP_WRITE)
    dut._log.info("READ_REQ resend left %d cycles after the offer, the first WRITE resend %d",
                  resent_read.cycle - offered, first_write - offered)
    assert order[0] == m.OP_READ_REQ, f"READ_REQ resend waits behind the source reads of WRITE resends: {order}"
    assert resent_read.cycle - offered < 120, f"READ_REQ resend left {resent_read.cycle - offered} cycles after the offer"
    assert resent_read.desc["read_tag"] == req.desc["read_tag"] and resent_read.desc["aux_va"] == req.desc["aux_va"]
    for pkt in later:
        if pkt.desc["opcode"] == m.OP_WRITE:
            check_packet(bench, pkt, pkt.owner["number"], pkt.desc["va"], pkt.desc["len"],
                         0x20_0040 + pkt.desc["va"] - 0x80_0000)

    bench.auto_done = True
    bench.waiting_finals.extend(bench.finals)
    await bench.wait(lambda: len(bench.recs) == 2, 30000)
    check_records(bench, writes.posted + reads.posted)
    assert not bench.cancels


@cocotb.test()
async def resend_keeps_returning_room(dut):
    """VC0 room comes back for one packet at a time while landed WRITEs fill the queue: a landed
    WRITE resend takes the first or second room and is not passed by the queue head each time."""
    bench = RoomBench(dut, seed=44)
    await bench.start()
    bench.auto_done = False
    first = Ring(bench, 0)
    busy = Ring(bench, 1)
    first.post(1, 1024, 0x20_0000, 0x80_0000)
    await bench.wait(lambda: bench.packets and bench.packets[0].done, 5000)
    wr = bench.packets[0]

    # Queue head and resend both landed, no VC0 room
    bench.vc_room = 0b10
    busy.post(1, 16 * 1024, 0x30_0010, 0xA0_0000)
    tag = dict(wr.tag)
    tag["attempt"] = 1
    bench.resend_queue.append(m.RESEND.pack(owner=wr.desc["owner"], tag=m.TAG.pack(**tag), avoid_path=2))
    start = bench.cycle
    await bench.wait(lambda: bench.cycle > start + 400)
    assert len(bench.packets) == 1

    # Room for one packet every 40 cycles, taken away by its claim like the kh_fmt ring
    def take_room():
        if int(dut.o_claim_valid.value) and int(dut.o_claim_vc.value) == 0:
            bench.vc_room &= 0b10

    bench.hooks.append(take_room)
    for _ in range(8):
        bench.vc_room |= 0b01
        pulse = bench.cycle
        await bench.wait(lambda: bench.cycle > pulse + 40)
    later = bench.packets[1:]
    order = ["resend" if p.desc["retransmit"] else "new" for p in later]
    dut._log.info("departures in the first eight rooms: %s", order)
    assert "resend" in order[:2], f"WRITE resend passed by the queue head at each returning room: {order}"
    bench.hooks.remove(take_room)

    bench.vc_room = 0b11
    await bench.wait(lambda: len(bench.packets) == 18 and all(p.done for p in bench.packets), 5000)
    again = next(p for p in bench.packets if p.desc["retransmit"])
    check_packet(bench, again, wr.owner["number"], wr.desc["va"], wr.desc["len"], 0x20_0000)
    bench.auto_done = True
    bench.waiting_finals.extend(bench.finals)
    await bench.wait(lambda: len(bench.recs) == 2, 20000)
