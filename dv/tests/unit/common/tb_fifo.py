"""kh_fifo and kh_fifo_ram: ordering, flags, count, throughput and reset in traffic."""

import random
from collections import deque

import cocotb
from cocotb.triggers import Timer

from common_tb import Watchdog, drive_edge, settle, start_clock

PHASE_CYCLES = 1500


class FifoBench:
    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.DEPTH.value)
        self.width = int(dut.WIDTH.value)
        self.model = deque()
        self.watchdog = Watchdog(8 * PHASE_CYCLES, dut._name)
        self.pushes = 0
        self.pops = 0
        self.dropped = 0

    def quiet(self):
        self.dut.i_valid.value = 0
        self.dut.i_ready.value = 0
        self.dut.i_data.value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        dut.i_rst_n.value = 0
        self.quiet()
        for _ in range(cycles):
            await drive_edge(dut)
            self.watchdog.tick()
            await settle()
            assert not int(dut.o_valid.value), "o_valid high in reset"
            assert not int(dut.o_ready.value), "o_ready high in reset"
        dut.i_rst_n.value = 1
        self.dropped += len(self.model)
        self.model.clear()

    async def cycle(self, valid, ready):
        """Drive one cycle, check the outputs against the model, return (pushed, popped)."""
        dut = self.dut
        data = random.getrandbits(self.width)
        dut.i_valid.value = int(valid)
        dut.i_ready.value = int(ready)
        dut.i_data.value = data
        await settle()
        self.watchdog.tick()

        count = len(self.model)
        assert int(dut.o_count.value) == count, f"o_count {int(dut.o_count.value)}, expected {count}"
        assert int(dut.o_ready.value) == int(count < self.depth), f"o_ready wrong at count {count}"
        assert int(dut.o_valid.value) == int(count > 0), f"o_valid wrong at count {count}"

        popped = False
        if count and ready:
            got = int(dut.o_data.value)
            expected = self.model.popleft()
            assert got == expected, f"o_data {got:#x}, expected {expected:#x}"
            popped = True
            self.pops += 1
        pushed = False
        if valid and count < self.depth:
            self.model.append(data)
            pushed = True
            self.pushes += 1
        await drive_edge(dut)
        return pushed, popped


# Runs first, so the flops still hold their power-up values
@cocotb.test(timeout_time=1000, timeout_unit="ns")
async def ram_idle_in_reset(dut):
    """kh_fifo_ram leaves its RAM ports idle in reset, before the first clock edge too."""
    if not hasattr(dut, "u_ram"):
        return
    bench = FifoBench(dut)
    dut.i_rst_n.value = 0
    bench.quiet()
    await Timer(1, unit="ns")
    for edge in range(4):
        assert not int(dut.u_ram.i_rd_en.value), f"RAM read enabled in reset before edge {edge}"
        assert not int(dut.u_ram.i_wr_en.value), f"RAM write enabled in reset before edge {edge}"
        if edge == 0:
            start_clock(dut)
        await drive_edge(dut)


@cocotb.test(timeout_time=10 * PHASE_CYCLES * 20, timeout_unit="ns")
async def fifo_traffic(dut):
    bench = FifoBench(dut)
    start_clock(dut)
    await drive_edge(dut)
    await bench.reset()

    # A push in the first cycle after reset is taken and shows one cycle later
    pushed, _ = await bench.cycle(True, False)
    assert pushed
    await bench.cycle(False, True)
    assert not bench.model

    # Random stalls on both sides, with bursts that fill and drain
    for index in range(PHASE_CYCLES):
        phase = (index // 200) % 3
        push_rate = (0.9, 0.3, 0.6)[phase]
        pop_rate = (0.3, 0.9, 0.6)[phase]
        await bench.cycle(random.random() < push_rate, random.random() < pop_rate)

    # Reset with entries inside, then traffic again
    while len(bench.model) < bench.depth // 2 + 1:
        await bench.cycle(True, False)
    await bench.reset(cycles=2)
    pushed, _ = await bench.cycle(True, True)
    assert pushed, "push refused in the first cycle after reset"

    # Full throughput with both sides always active
    start_pops = bench.pops
    for _ in range(200):
        await bench.cycle(True, True)
    assert bench.pops - start_pops >= 199, f"only {bench.pops - start_pops} pops in 200 cycles"

    # Pop while full: o_ready stays low in that cycle and rises in the next
    while len(bench.model) < bench.depth:
        await bench.cycle(True, False)
    pushed, popped = await bench.cycle(True, True)
    assert popped and not pushed
    pushed, _ = await bench.cycle(True, False)
    assert pushed

    # Drain
    while bench.model:
        await bench.cycle(False, random.random() < 0.7)
    for _ in range(3):
        await bench.cycle(False, True)
    dut._log.info("pushes %d pops %d", bench.pushes, bench.pops)
    assert bench.pushes == bench.pops + bench.dropped
    assert bench.pushes > PHASE_CYCLES // 3
