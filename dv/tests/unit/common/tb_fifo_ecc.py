"""kh_fifo_ram with ECC: corrected words pass, uncorrectable words are dropped and reported."""

import random
from collections import deque

import cocotb

from common_tb import Watchdog, drive_edge, settle, start_clock

ROUNDS = 40


def check_width(data_w):
    return next(r for r in range(3, 16) if (1 << (r - 1)) - r >= data_w)


class EccFifoBench:
    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.DEPTH.value)
        self.width = int(dut.WIDTH.value)
        self.code_w = self.width + check_width(self.width)
        self.array = dut.u_ram.g_behav.mem_r
        self.model = deque()
        self.next_value = 1
        # Flipped words still in the RAM: value -> (slot, bits flipped)
        self.flipped = {}
        self.corrected = 0
        self.lost = 0
        self.pops = 0
        self.watchdog = Watchdog(40 * ROUNDS * (self.depth + 40), dut._name)

    def unique(self):
        # The value's low bits differ from every other value in flight, so a RAM word is found by its data
        value = (random.getrandbits(self.width) & ~0xFFFF) | (self.next_value & 0xFFFF)
        self.next_value += 1
        return value

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_valid.value = 0
        dut.i_ready.value = 0
        dut.i_data.value = 0
        for _ in range(3):
            await drive_edge(dut)
            self.watchdog.tick()
            await settle()
            assert not int(dut.o_valid.value) and not int(dut.o_ready.value), "handshake high in reset"
            assert not int(dut.o_corrected.value) and not int(dut.o_lost.value), "ECC report in reset"
        dut.i_rst_n.value = 1
        self.model.clear()
        self.flipped.clear()

    async def cycle(self, valid, ready):
        dut = self.dut
        data = self.unique()
        dut.i_valid.value = int(valid)
        dut.i_ready.value = int(ready)
        dut.i_data.value = data
        await settle()
        self.watchdog.tick()

        count = len(self.model)
        assert int(dut.o_count.value) == count, f"o_count {int(dut.o_count.value)}, expected {count}"
        assert int(dut.o_ready.value) == int(count < self.depth), f"o_ready wrong at count {count}"
        if int(dut.o_valid.value):
            assert count, "o_valid with nothing held"

        # Reports, for the word whose RAM read lands in this cycle
        if int(dut.o_corrected.value):
            assert not int(dut.o_lost.value), "corrected and lost together"
            self.corrected += 1
        if int(dut.o_lost.value):
            slot = int(dut.o_lost_addr.value)
            doubles = [v for v, (s, bits) in self.flipped.items() if s == slot and bits == 2]
            assert len(doubles) == 1, f"o_lost for slot {slot}, flipped words {self.flipped}"
            value = doubles[0]
            assert value in self.model, f"lost word {value:#x} is not held"
            assert self.model[0] != value or not int(dut.o_valid.value), "lost word shown at the output"
            self.model.remove(value)
            del self.flipped[value]
            self.lost += 1

        popped = False
        if int(dut.o_valid.value) and ready:
            got = int(dut.o_data.value)
            expected = self.model.popleft()
            assert got == expected, f"o_data {got:#x}, expected {expected:#x}"
            assert expected not in self.flipped or self.flipped[expected][1] == 1, "uncorrectable word popped"
            self.flipped.pop(expected, None)
            popped = True
            self.pops += 1
        if valid and count < self.depth:
            self.model.append(data)
        await drive_edge(dut)
        return popped

    def ram_slot(self, value):
        """Slot of the RAM word whose data bits hold value."""
        mask = (1 << self.width) - 1
        slots = [i for i in range(self.depth) if int(self.array[i].value) & mask == value]
        assert len(slots) == 1, f"value {value:#x} in slots {slots}"
        return slots[0]

    def flip(self, value, bits):
        slot = self.ram_slot(value)
        word = int(self.array[slot].value)
        for position in random.sample(range(self.code_w), bits):
            word ^= 1 << position
        self.array[slot].value = word
        self.flipped[value] = (slot, bits)


@cocotb.test(timeout_time=40 * ROUNDS * 200 * 20, timeout_unit="ns")
async def fifo_ecc_traffic(dut):
    bench = EccFifoBench(dut)
    start_clock(dut)
    await drive_edge(dut)
    await bench.reset()
    expected_corrected = 0
    expected_lost = 0

    for round_index in range(ROUNDS):
        # Fill with the output stalled, so every word past the two buffered ones sits in the RAM
        target = random.randrange(4, bench.depth + 1)
        while len(bench.model) < target:
            await bench.cycle(True, False)
        for _ in range(3):
            await bench.cycle(False, False)
        in_ram = list(bench.model)[2:]
        for value in random.sample(in_ram, min(len(in_ram), random.randrange(1, 4))):
            bits = random.choice((1, 2))
            bench.flip(value, bits)
            expected_corrected += bits == 1
            expected_lost += bits == 2

        # Drain with random stalls and pushes
        last = round_index == ROUNDS - 1
        while bench.flipped:
            await bench.cycle(not last and random.random() < 0.3, random.random() < 0.7)
        if round_index == ROUNDS // 2:
            # Reset with words in the RAM, and a push in the first cycle after it
            while len(bench.model) < bench.depth // 2 + 2:
                await bench.cycle(True, False)
            await bench.reset()
            await bench.cycle(True, False)

    while bench.model:
        await bench.cycle(False, random.random() < 0.7)
    for _ in range(4):
        await bench.cycle(False, True)
    dut._log.info("pops %d corrected %d lost %d", bench.pops, bench.corrected, bench.lost)
    assert (bench.corrected, bench.lost) == (expected_corrected, expected_lost)
    assert bench.lost > 10 and bench.corrected > 10
