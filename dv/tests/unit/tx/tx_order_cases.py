"""kh_tx unit test of the resend order across VCs, kept as an expected failure."""

import cocotb

import tx_models as m
from tx_cases import Ring, check_packet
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
