"""Answers that reach the initiator behind READ_RESPs that kh_rx cannot take while AWREADY is held low."""

import cocotb

from rdma_tb import RdmaBench, data_va  # noqa: I001, first: it puts the model on the path
from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_READ, DESC_WRITE

# W 100, H 300 and M up to the AW hold, with D > 2 (W + H + M)
TIMEOUT = 3000
AW_HOLD = 5500
GLOBALS = {
    "TIMEOUT": TIMEOUT,
    "FABRIC_LAT": 100,
    "RX_HOLD": 300,
    "DRAIN": 13000,
    "LIFETIME": 6000,
}
READ_BYTES = 6 * 1024  # six READ_RESPs, 102 flits: four fill the intake slots, the rest wait in kh_net
READ_RESPS = 6
# An answer acts within a few cycles of its arrival. The tail of the ACK or NACK to the end of
# the copy's timer leaves this many cycles at least.
MARGIN = 1000


def answer_for(bench, packet, opcode):
    tag = packet.head["tag"]
    found = bench.fabric.delivered(dst=0, opcode=opcode, pred=lambda p: p.head["tag"] == tag)
    return found[0] if found else None


@cocotb.test()
async def test_answer_behind_held_read_resp(dut):
    """Node 0 reads 6 KiB from node 1 while its memory holds AWREADY low, so the READ_RESPs are
    accepted and wait for their writes. Node 0 then sends a WRITE that node 1 ACKs and a WRITE to
    a VI of another PDID that node 1 NACKs PROT. Both answers arrive on VC1 behind READ_RESP
    flits, well before the WRITEs' TIMEOUT and while AWREADY is still low. Neither WRITE may be
    sent again."""
    bench = RdmaBench(dut, seed=431)
    await bench.setup(globals_=GLOBALS, wait_quiet=True)
    # Tracked packets wait out DRAIN after reset
    await bench.h.until(GLOBALS["DRAIN"] + 100)

    bench.memory(0).hold_aw(AW_HOLD)
    hold_end = bench.cycle + AW_HOLD
    read = bench.post(0, 1, DESC_READ, READ_BYTES, data_va(1, 0x0), data_va(2, 0x0, half=1), 2)
    await bench.ring(0, 1)
    try:
        await bench.h.wait_for(
            lambda: len(bench.fabric.delivered(dst=0, opcode=pk.READ_RESP)) >= READ_RESPS,
            4000,
            "every READ_RESP delivered to node 0",
        )
    except AssertionError:
        for packet in bench.fabric.packets[-40:]:
            bench.log.info("fabric: %s at %s", packet, packet.head_cycle)
        raise

    acked = bench.post(0, 3, DESC_WRITE, 64, data_va(3, 0x40), data_va(4, 0x40, half=1), 4)
    refused = bench.post(0, 5, DESC_WRITE, 64, data_va(5, 0x80), data_va(7, 0x80, half=1), 7)
    bench.model.expect_status(refused, R.ST_PROT)
    await bench.ring(0, 3)
    await bench.ring(0, 5)
    await bench.h.wait_for(
        lambda: len(bench.packets(src=0, opcode=pk.WRITE)) >= 2, 2000, "both WRITEs sent"
    )
    writes = {p.head["dst_vi"]: p for p in bench.packets(src=0, opcode=pk.WRITE)}
    cases = ((writes[4], pk.ACK), (writes[7], pk.NACK))
    await bench.h.wait_for(
        lambda: all(answer_for(bench, w, op) is not None for w, op in cases), 2000, "both answers delivered"
    )

    # Every answer must have arrived while the READ_RESPs still wait, far ahead of the timer
    for write, opcode in cases:
        answer = answer_for(bench, write, opcode)
        bench.log.info(
            "%s: first copy at %d, %s delivered at %d, timer ends at %d, AWREADY low until %d",
            write, write.head_cycle, pk.OPCODE_NAMES[opcode], answer.delivered_tail_cycle,
            write.head_cycle + TIMEOUT, hold_end,
        )
        assert answer.delivered_tail_cycle + MARGIN < write.head_cycle + TIMEOUT, "answer too late to judge"
        assert write.head_cycle + TIMEOUT + MARGIN < hold_end, "AWREADY released before the timer ended"
    waiting = len(bench.fabric.delivered(dst=0, opcode=pk.READ_RESP))
    assert waiting >= READ_RESPS

    # Past every timer, with AWREADY still low: no copy of either WRITE was sent again
    await bench.h.until(max(w.head_cycle for w, _ in cases) + TIMEOUT + MARGIN)
    for write, opcode in cases:
        copies = bench.fabric.sent(
            src=0, opcode=pk.WRITE, pred=lambda p, w=write: p.head["tag"] & 0xFFFFFFF == w.head["tag"] & 0xFFFFFFF
        )
        assert len(copies) == 1, (
            f"{write} sent {len(copies)} times: its {pk.OPCODE_NAMES[opcode]} waited behind READ_RESPs"
        )

    # Release the memory and let everything finish as the model expects
    bench.memory(0).aw_hold_until = 0
    await bench.finish(timeout=80000)
    assert acked.record["status"] == R.ST_OK
    assert refused.record["status"] == R.ST_PROT
    assert read.record["status"] == R.ST_OK
