"""kh_tx cases of a teardown meeting a late done or waiting cancels, and of page-fault resends behind a busy reader."""

import cocotb

import tx_models as m
from tx_bench import CANCEL
from tx_cases import Ring, check_records, check_write_packets, setup
from tx_src_cases import resend

RESENDS = 8
FAULTS = 24
DONE_DELAY = 3  # two cycles after the pulse, which is driven in the next cycle


@cocotb.test()
async def teardown_before_done(dut):
    """A message has sent every packet and its final count when its VI is torn down, and kh_rel's
    done comes two cycles after the pulse. No CQ record of the VI is written, the teardown ends,
    and a message of another VI posted behind it completes normally."""
    bench = await setup(dut, seed=61)
    bench.auto_done = False
    victim = Ring(bench, 2)
    other = Ring(bench, 5)
    victim.post(1, 3000, 0x20_0010, 0x80_0000)
    pieces = len(m.split(0x80_0000, 3000, 1024))
    await bench.wait(lambda: bench.finals and sum(p.done for p in bench.packets) == pieces, 20000,
                     "final count")

    # Done before the entry is freed
    final = bench.finals[0]
    bench.td_pending = 2
    bench.done_queue.append((bench.cycle + DONE_DELAY, m.MSG_DONE.pack(slot=final["slot"], gen=final["gen"], status=0)))
    await bench.wait(lambda: int(dut.o_td_busy.value), 10, "teardown busy")
    await bench.wait(lambda: not bench.done_queue and not int(dut.o_td_busy.value), 2000, "teardown end")
    assert not [rec for rec in bench.recs if rec["vi"] == 2], "CQ record of the VI after its teardown"

    bench.auto_done = True
    other.post(1, 2000, 0x30_0020, 0x90_0000)
    await bench.wait(lambda: len(bench.recs) == 1, 20000, "record of the other VI")
    check_write_packets(bench, victim.posted + other.posted)
    check_records(bench, other.posted)


@cocotb.test()
async def teardown_with_cancels(dut):
    """Resends of a stopped message turn into cancels, and the VI is torn down while cancels wait
    for kh_rel. Every resend gets exactly one cancel, no copy leaves, and the teardown ends."""
    bench = await setup(dut, seed=62)
    bench.auto_done = False
    ring = Ring(bench, 1)
    ring.post(1, RESENDS * 1024, 0x40_0000, 0xB0_0000)
    await bench.wait(lambda: sum(p.done for p in bench.packets) == RESENDS, 20000, "packets sent")
    first = sorted(bench.packets, key=lambda p: p.owner["number"])
    bench.stop_queue.append(m.MSG_REF.pack(slot=first[0].owner["slot"], gen=first[0].desc["msg_gen"]))
    await bench.wait(lambda: not bench.stop_queue, 200, "stop taken")

    for pkt in first:
        resend(bench, pkt, 1)
    await bench.wait(lambda: len(bench.cancels) >= 2 and int(dut.o_cancel_valid.value), 400, "cancels")
    bench.td_pending = 1
    await bench.wait(lambda: len(bench.cancels) == RESENDS and not int(dut.o_td_busy.value), 2000,
                     "teardown end")
    assert not [p for p in bench.packets if p.desc["retransmit"]], "a resend of a stopped message left"
    assert sorted(c["index"] for c in bench.cancels) == sorted(p.tag["index"] for p in first)


@cocotb.test()
async def resend_faults_back_to_back(dut):
    """One-line WRITE resends whose source pages all fault, requested back to back, so the
    page-fault cancels come faster than kh_rel takes them, while a slow payload port holds the
    reader. Each resend gets one cancel with the page-fault bit and its own tag, no copy leaves,
    and the other VI's message is sent whole."""
    bench = await setup(dut, seed=63)
    bench.auto_done = False
    rings = [Ring(bench, 0), Ring(bench, 1)]
    for n in range(FAULTS):
        rings[n % 2].post(1, 64, 0x60_0000 + n * 0x40, 0xC0_0000 + n * 0x1000)
    await bench.wait(lambda: sum(p.done for p in bench.packets) == FAULTS, 20000, "packets sent")
    first = list(bench.packets)
    bench.mem.fault(0x60_0000, m.MFLT_PAGE)

    # A slow payload port keeps the reader busy with a message of another VI meanwhile
    bench.data_ready_p = 0.05
    busy = Ring(bench, 2)
    busy.post(1, 8192, 0x70_0000, 0xD0_0000)
    await bench.wait(lambda: len(bench.packets) > FAULTS, 2000, "packet of the other VI")
    for pkt in first:
        resend(bench, pkt, 1)
    await bench.wait(lambda: len(bench.cancel_words) == FAULTS, 8000, "cancels")
    bench.data_ready_p = 1.0
    await bench.wait(lambda: sum(p.done for p in bench.packets) == FAULTS + 8, 8000, "packets of the other VI")
    settled = bench.cycle
    await bench.wait(lambda: bench.cycle >= settled + 100, 200)
    tags = []
    for _cycle, word in bench.cancel_words:
        cancel = CANCEL.unpack(word)
        tag = m.TAG.unpack(cancel["tag"])
        assert cancel["page_fault"] == 1 and tag["attempt"] == 1, f"cancel {cancel}"
        tags.append((tag["index"], tag["gen"]))
    assert sorted(tags) == sorted((p.tag["index"], p.tag["gen"]) for p in first)
    assert not [p for p in bench.packets if p.desc["retransmit"]], "a copy of a faulting resend left"
    check_write_packets(bench, rings[0].posted + rings[1].posted + busy.posted)
