"""Random reads and writes on kh_ram_1rw against a dictionary model."""

import random

import cocotb

from common_tb import Watchdog, drive_edge, start_clock

CYCLES = 4000


@cocotb.test(timeout_time=CYCLES * 20, timeout_unit="ns")
async def random_access(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    start_clock(dut)
    watchdog = Watchdog(CYCLES + 10, "ram_1rw")

    model = {}
    for address in range(depth):
        await drive_edge(dut)
        watchdog.tick()
        model[address] = random.getrandbits(width)
        dut.i_en.value = 1
        dut.i_we.value = 1
        dut.i_addr.value = address
        dut.i_wdata.value = model[address]

    # Read data is checked in the cycle after each read
    expected = None
    checks = 0
    for _ in range(CYCLES - depth):
        await drive_edge(dut)
        watchdog.tick()
        if expected is not None:
            got = int(dut.o_rdata.value)
            assert got == expected, f"read data {got:#x}, expected {expected:#x}"
            checks += 1
            expected = None

        enable = random.random() < 0.8
        write = random.random() < 0.4
        address = random.randrange(depth)
        data = random.getrandbits(width)
        dut.i_en.value = int(enable)
        dut.i_we.value = int(write)
        dut.i_addr.value = address
        dut.i_wdata.value = data
        if enable and write:
            model[address] = data
        elif enable:
            expected = model[address]

    assert checks > CYCLES // 3
