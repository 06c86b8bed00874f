"""kh_pkt corner cases of teardown."""

import random

import cocotb

from pkt_cases import NUM_VI, ONGOING, Tb, queue_launch, sent_channels, settle


@cocotb.test()
async def teardown_with_backlog(dut):
    """Launches of two VIs wait in the backlog for tags when one VI is torn down. The teardown
    stays busy while entries of that time wait, nothing is sent for the torn-down VI, its
    channels still read ONGOING, and the other VI's launches leave once tags come."""
    random.seed(44)
    tb = Tb(dut)
    await tb.start()
    w, v = random.sample(range(NUM_VI), 2)
    for vi in (w, v):
        tb.write_context(vi, 1, 0x4400 + vi, 0xF)
        for c in range(4):
            tb.write_payload(vi, c, random.getrandbits(512))
    await settle(tb)

    # Backlog in the order w then v, with no tag on offer
    for vi in (w, v):
        for c in range(4):
            await queue_launch(tb, vi, c)
    assert not tb.packets

    tb.teardown = (v, False)
    await tb.step()
    for _ in range(60):
        await tb.step()
        assert int(dut.o_td_busy.value), "teardown done with launches of its time in the backlog"

    # Tags for w, then every entry leaves the backlog
    for c in range(4):
        tb.model.backlog_send(w, c)
    tb.tag_prob = 1.0
    await settle(tb)
    await tb.run_until(lambda: not int(dut.o_td_busy.value), 100, "teardown busy")
    assert sent_channels(tb, w) == [0, 1, 2, 3]
    assert sent_channels(tb, v) == []
    for c in range(4):
        assert tb.model.chan[(v, c)].state == ONGOING
        tb.read_status(v, c)
    await settle(tb)
    assert tb.ctr == tb.expected_ctr
    assert sorted(desc["tag"] for desc, _, _ in tb.packets) == sorted(tb.taken_tags)
