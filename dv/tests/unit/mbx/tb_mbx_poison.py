"""kh_mbx directed test: a delivery into a poisoned dedup set, then the clear of the poison."""

import cocotb

from mbx_tb import Packet, set_of
from tb_mbx import SHORT_H, SHORT_L, Keys, answers_for, bring_up, flip, num_sets, same_set_keys
from mbx_model import key_of_slot

ENTRY_BITS = 93  # valid, key (source node, incarnation, index, generation), stamp
BUSY = 4


def way_entry(dut, way, index):
    """Data bits of one dedup way word, as (valid, key, stamp)."""
    word = int(dut.u_dedup.g_way[way].u_ram.u_ram.g_behav.mem_r[index].value)
    data = word & ((1 << ENTRY_BITS) - 1)
    key = (data >> 32) & ((1 << 60) - 1)
    return (data >> 92, ((key >> 44) & 0xFFFF, (key >> 28) & 0xFFFF, (key >> 16) & 0xFFF,
                         key & 0xFFFF), data & 0xFFFFFFFF)


def filler(index, sets, avoid):
    """A one-flit packet with a bad CRC, which keeps a head flit offered and changes nothing."""
    gen = index
    while set_of((6, 3, index & 0xFFF, gen), sets) == avoid:
        gen += 1
    return Packet(6, 3, index & 0xFFF, gen & 0xFFFF, 0, 2, 4, 0x222, 1, b"", verdict_ok=False)


@cocotb.test()
async def poison_delivery_and_clear(dut):
    """A message pending in a way that goes bad is delivered into the poisoned set. The clear
    of the poison must leave its way alone, and it is written once and ACKed once."""
    bench, board = await bring_up(dut, log2=(5, 5, 5), lifetime=SHORT_L, rx_hold=SHORT_H)
    keys = Keys()
    sets = num_sets(dut)
    first, probe, late = same_set_keys(3, sets, inc=40)
    target = set_of(first, sets)

    # The message is accepted and its slot write held, so it stays pending in its way
    bench.b_hold = True
    pending = keys.packet(1, key=first)
    bench.send(pending)
    await bench.wait_for(lambda: bench.b_held, 200, "held slot write")
    await bench.run(40)

    # Every way of the set goes bad, and the next lookup poisons it
    logged = len(bench.ecc_logged)
    for way in range(4):
        flip(dut, "way", target, [0, 1], way=way)
    busy = keys.packet(1, key=probe)
    bench.send(busy)
    await bench.wait_for(lambda: answers_for(bench, busy.key), 200, "answer to the lookup")
    assert [(a["nack"], a["code"]) for a in answers_for(bench, busy.key)] == [(1, BUSY)]
    assert len(bench.ecc_logged) > logged, "uncorrectable ways not reported"
    poisoned_at = busy.tail_cycle

    # The held write completes: published, ACKed once, and written into its way whole
    bench.b_hold = False
    for address in bench.held_addresses():
        bench.release_b(address)
    await bench.wait_for(lambda: answers_for(bench, pending.key), 200, "ACK of the pending message")
    await bench.run(8)
    got = answers_for(bench, pending.key)
    assert [(a["nack"], a["attempt"]) for a in got] == [(0, 0)], f"pending message: {got}"
    entries = [way_entry(dut, way, target) for way in range(4)]
    delivered = [way for way, (valid, key, _stamp) in enumerate(entries)
                 if valid and key == pending.key]
    assert len(delivered) == 1, f"delivery not found in set {target}: {entries}"
    way = delivered[0]
    stamp = entries[way][2]
    assert stamp == pending.arrival & 0xFFFFFFFF, f"stamp {stamp} for arrival {pending.arrival}"

    # A copy meets the held set and gets BUSY, with no second write
    copy = keys.packet(1, key=first, attempt=1)
    bench.send(copy)
    await bench.wait_for(lambda: len(answers_for(bench, first)) > 1, 200, "answer to the copy")
    assert answers_for(bench, first)[-1]["code"] == BUSY, answers_for(bench, first)

    # Head flits are kept offered from before the delivered entry passes L + H until after the
    # poison has aged out, so the sweep, which would clear that old entry as well, cannot run
    # and only the poison clear can write the set
    quiet_from = stamp + SHORT_L + SHORT_H - 40
    quiet_to = poisoned_at + SHORT_L + SHORT_H + 80
    while bench.cycle < quiet_from:
        await bench.step()
    index = 0
    while bench.cycle < quiet_to:
        while len(bench.rx_queue) < 2:
            index += 1
            bench.send(filler(0x800 + index, sets, target))
        await bench.step()

    # The poison is cleared: the bad ways are rewritten invalid and the delivered way is kept
    entries = [way_entry(dut, number, target) for number in range(4)]
    assert entries[way][0] and entries[way][1] == pending.key, \
        f"entry of the delivered message wiped by the poison clear: {entries}"
    for number, (valid, _key, _stamp) in enumerate(entries):
        if number != way:
            assert not valid, f"way {number} still valid after the clear: {entries}"

    # The set takes a new message again, and nothing was written twice
    await bench.drain()
    fresh = keys.packet(1, key=late)
    bench.send(fresh)
    await bench.drain()
    assert [(a["nack"]) for a in answers_for(bench, fresh.key)] == [0], answers_for(bench, late)
    slots = [key_of_slot(w["data"]) for w in bench.writes]
    assert slots.count(first) == 1 and slots.count(probe) == 0, slots
    board.check_done()
