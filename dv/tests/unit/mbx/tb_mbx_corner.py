"""kh_mbx corner cases of the register settings."""

import cocotb

from mbx_model import Scoreboard
from mbx_tb import Bench
from tb_mbx import ASID, BASE, PDID, RX_HOLD, TEST_CYCLES, Keys, answers_for, num_sets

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
