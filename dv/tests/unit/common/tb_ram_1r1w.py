"""Random reads and writes on kh_ram_1r1w against a dictionary model."""

import random

import cocotb

from common_tb import Watchdog, clock_edge, drive_edge, settle, start_clock

CYCLES = 4000


@cocotb.test(timeout_time=CYCLES * 20, timeout_unit="ns")
async def random_access(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    tiled = "g_tiled" in dir(dut) or hasattr(dut, "g_tiled")
    dut._log.info("DEPTH=%d WIDTH=%d tiled=%s", depth, width, tiled)
    start_clock(dut)
    watchdog = Watchdog(CYCLES + 10, "ram_1r1w")

    # Fill every word first so no read sees an unwritten word
    model = {}
    for address in range(depth):
        await drive_edge(dut)
        watchdog.tick()
        model[address] = random.getrandbits(width)
        dut.i_wr_en.value = 1
        dut.i_wr_addr.value = address
        dut.i_wr_data.value = model[address]
        dut.i_rd_en.value = 0
        dut.i_rd_addr.value = 0
    await drive_edge(dut)
    dut.i_wr_en.value = 0

    expected = None
    checks = 0
    same_address = 0
    for _ in range(CYCLES - depth):
        await drive_edge(dut)
        watchdog.tick()

        # Read data is held from the last read until the next one
        if expected is not None:
            got = int(dut.o_rd_data.value)
            assert got == expected, f"read data {got:#x}, expected {expected:#x}"
            checks += 1

        write = random.random() < 0.5
        read = random.random() < 0.5
        wr_addr = random.randrange(depth)
        rd_addr = wr_addr if random.random() < 0.2 else random.randrange(depth)
        data = random.getrandbits(width)
        dut.i_wr_en.value = int(write)
        dut.i_wr_addr.value = wr_addr
        dut.i_wr_data.value = data
        dut.i_rd_en.value = int(read)
        dut.i_rd_addr.value = rd_addr

        # A read of the word written in the same cycle returns the old data
        if read:
            expected = model[rd_addr]
            if write and wr_addr == rd_addr:
                same_address += 1
        if write:
            model[wr_addr] = data

    assert checks > CYCLES // 2
    assert same_address > 50
