"""kh_mbx corner cases: a zero LIFETIME, and nine corrected reads in one cycle."""

import cocotb

from mbx_model import Scoreboard
from mbx_tb import Bench, set_of
from tb_mbx import (ASID, BASE, PACKET_RAMS, PDID, REGISTER_RAMS, RX_HOLD, TEST_CYCLES, Keys, answers_for,
                    bring_up, flip, num_sets, read_pointers)

SEED = 23


@cocotb.test()
async def quiet_zero_lifetime(dut):
    bench = Bench(dut, SEED, num_sets(dut))
    bench.limit = TEST_CYCLES
    bench.start()
    bench.set_cfg(0, RX_HOLD, 0)
    await bench.reset()
    board = Scoreboard(bench)
    bench.rb_write_context(2, 1, PDID[2], ASID[2], BASE[2], 3)
    board.add_ring(2, BASE[2], 3, ASID[2])
    keys = Keys()

    # Held quiet until LIFETIME is written, even at zero
    await bench.run(300)
    assert int(dut.o_quiet.value), "quiet ended before LIFETIME was written"
    bench.send(keys.packet(2))
    await bench.run(50)
    assert bench.counters["MBX_QUIET_DROP"] == 1 and not bench.answers

    # A zero LIFETIME ends the quiet period as soon as the dedup clear is done
    bench.set_cfg(0, RX_HOLD, 1)
    await bench.wait_for(lambda: not int(dut.o_quiet.value), num_sets(dut) + 50, "quiet end")
    accepted = keys.packet(2)
    bench.send(accepted)
    await bench.drain()
    assert bench.counters["MBX_QUIET_DROP"] == 1
    assert len(bench.writes) == 1 and not answers_for(bench, accepted.key)[0]["nack"]
    board.check_done()


def flip_packet_words(dut, keys, vi, names=PACKET_RAMS):
    """One bad bit in each named word of the VI, and a packet whose set has one bad bit in each
    way. Returns the packet."""
    packet = keys.packet(vi)
    for name in names:
        flip(dut, name, vi, [5])
    target = set_of(packet.key, num_sets(dut))
    for way in range(4):
        flip(dut, "way", target, [6], way=way)
    return packet


def reports_since(bench, cycle):
    return [(at - cycle, count) for at, count in bench.ecc_corrected_at if at >= cycle]


@cocotb.test()
async def ecc_corrected_pileup(dut):
    """A packet decision that corrects its three context and pointer words and four dedup ways,
    in the cycle that a register read corrects both pointer words of its VI. Each of the nine
    corrected reads is counted."""
    bench, board = await bring_up(dut, log2=(4, 4, 4))
    keys = Keys()

    # Report cycle of a decision and of a register read, each alone
    packet = flip_packet_words(dut, keys, 1)
    start = bench.cycle
    bench.send(packet)
    await bench.drain()
    (packet_at, packet_count), = reports_since(bench, start)
    for name in REGISTER_RAMS:
        flip(dut, name, 1, [5])
    start = bench.cycle
    await read_pointers(bench, 1)
    await bench.run(4)
    (read_at, read_count), = reports_since(bench, start)
    assert (packet_count, read_count) == (7, 2), (packet_count, read_count)

    # Both in one cycle
    packet = flip_packet_words(dut, keys, 2, PACKET_RAMS + REGISTER_RAMS)
    before = bench.ecc_corrected
    start = bench.cycle
    bench.send(packet)
    await bench.run(packet_at - read_at)
    await read_pointers(bench, 2)
    await bench.drain()
    got = reports_since(bench, start)
    # A cycle's excess is carried into the next cycles, so the reports start at the decision
    assert got and got[0][0] == packet_at and got[-1][0] <= packet_at + 3, f"reports not from the decision cycle on: {got}"
    assert not answers_for(bench, packet.key)[0]["nack"]
    assert bench.ecc_corrected - before == 9, f"{bench.ecc_corrected - before} counted for 9 corrected reads"
    board.check_done()
