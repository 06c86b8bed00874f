"""kh_prio_enc2: latency, no stale pick, fairness, throughput and reset in traffic."""

import random

import cocotb

from common_tb import Watchdog, drive_edge, settle, start_clock

CYCLES = 4000
WATCHDOG_CYCLES = 12000
LATENCY = 2


class PickerBench:
    def __init__(self, dut):
        self.dut = dut
        self.count = int(dut.N.value)
        self.group = int(dut.GROUP.value)
        self.pending = [0] * self.count
        self.dropped_at = [-100] * self.count
        self.held = [0] * self.count
        self.worst = 0
        self.accepts = 0
        self.cycle = 0
        self.watchdog = Watchdog(WATCHDOG_CYCLES, "prio_enc2")

    def requests(self):
        return sum(1 << index for index in range(self.count) if self.pending[index])

    async def step(self, accept_rate=1.0):
        """Drive one cycle. The consumer rechecks the request and accepts only live picks."""
        dut = self.dut
        self.watchdog.tick()
        dut.i_req.value = self.requests()
        dut.i_accept.value = 0
        await settle()
        accepted = None
        if int(dut.o_valid.value):
            index = int(dut.o_index.value)
            assert index < self.count
            if self.pending[index]:
                if random.random() < accept_rate:
                    accepted = index
            else:
                # A pick can only be stale for a request withdrawn in the last two cycles
                age = self.cycle - self.dropped_at[index]
                assert age <= LATENCY, f"cycle {self.cycle}: pick {index} has had no request for {age} cycles"
        if accepted is not None:
            dut.i_accept.value = 1
            self.accepts += 1
            self.pending[accepted] -= 1
            for index in range(self.count):
                if index != accepted and self.pending[index]:
                    self.held[index] += 1
                    self.worst = max(self.worst, self.held[index])
            self.held[accepted] = 0
        await drive_edge(dut)
        self.cycle += 1
        return accepted

    def withdraw(self, index):
        self.pending[index] = 0
        self.held[index] = 0
        self.dropped_at[index] = self.cycle

    async def reset(self, cycles=2):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_accept.value = 0
        # The reset is synchronous, so outputs fall after the first edge in reset
        for index in range(cycles):
            self.watchdog.tick()
            await settle()
            if index:
                assert not int(dut.o_valid.value), "o_valid high in reset"
            await drive_edge(dut)
            self.cycle += 1
        dut.i_rst_n.value = 1
        self.held = [0] * self.count


@cocotb.test(timeout_time=WATCHDOG_CYCLES * 20, timeout_unit="ns")
async def picker_traffic(dut):
    bench = PickerBench(dut)
    start_clock(dut)
    dut.i_req.value = 0
    dut.i_accept.value = 0
    await drive_edge(dut)
    await bench.reset(3)

    # Latency from a lone request in the first cycle after reset
    bench.pending[5] = 1
    valid_at = None
    for offset in range(6):
        await settle()
        if valid_at is None and int(dut.o_valid.value):
            valid_at = offset
        await bench.step()
    assert valid_at == LATENCY, f"first pick after {valid_at} cycles"
    assert not bench.pending[5]

    # Random traffic with withdrawals and consumer stalls
    for cycle in range(CYCLES):
        for index in range(bench.count):
            if not bench.pending[index] and random.random() < 2.0 / bench.count:
                bench.pending[index] = random.randint(1, 4)
            elif bench.pending[index] and random.random() < 0.002:
                bench.withdraw(index)
        if cycle == CYCLES // 2:
            await bench.reset()
        await bench.step(accept_rate=0.8)
    dut._log.info("random traffic: %d accepts, longest wait %d", bench.accepts, bench.worst)
    assert bench.worst <= bench.count, f"a held request waited {bench.worst} accepted picks"

    # Drain, then throughput with requests spread over every group
    while any(bench.pending):
        await bench.step()
    for index in range(0, bench.count, bench.group // 2):
        bench.pending[index] = 50
    await bench.step()
    await bench.step()
    start = bench.accepts
    for _ in range(300):
        await bench.step()
    assert bench.accepts - start == 300, f"{bench.accepts - start} picks in 300 cycles"

    # One requester alone is picked every third cycle
    for index in range(bench.count):
        bench.withdraw(index)
    for _ in range(4):
        await bench.step()
    bench.pending[9] = 1000
    start = bench.accepts
    for _ in range(300):
        await bench.step()
    dut._log.info("single requester: %d picks in 300 cycles", bench.accepts - start)
    assert bench.accepts - start >= 99
