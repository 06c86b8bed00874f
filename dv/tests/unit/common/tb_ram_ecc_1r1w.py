"""kh_ram_ecc_1r1w: read latency, corrections and detections, reset in traffic."""

import random

import cocotb

from common_tb import Watchdog, drive_edge, start_clock

CYCLES = 3000
LATENCY = 2


def check_width(data_w):
    return next(r for r in range(3, 16) if (1 << (r - 1)) - r >= data_w)


def idle(dut):
    dut.i_wr_en.value = 0
    dut.i_rd_en.value = 0
    dut.i_wr_addr.value = 0
    dut.i_rd_addr.value = 0
    dut.i_wr_data.value = 0


@cocotb.test(timeout_time=CYCLES * 20, timeout_unit="ns")
async def ecc_traffic(dut):
    depth = int(dut.DEPTH.value)
    data_w = int(dut.DATA_W.value)
    code_w = data_w + check_width(data_w)
    array = dut.u_ram.g_behav.mem_r
    start_clock(dut)
    watchdog = Watchdog(CYCLES, "ram_ecc_1r1w")

    idle(dut)
    dut.i_rst_n.value = 0
    for _ in range(3):
        await drive_edge(dut)
        watchdog.tick()
    dut.i_rst_n.value = 1

    model = {}
    for address in range(depth):
        model[address] = random.getrandbits(data_w)
        dut.i_wr_en.value = 1
        dut.i_wr_addr.value = address
        dut.i_wr_data.value = model[address]
        await drive_edge(dut)
        watchdog.tick()
    idle(dut)

    # Reads in flight: (cycle due, data, expected verdict)
    pending = []
    counts = {"clean": 0, "corrected": 0, "uncorrectable": 0}
    flipped = {}
    reset_cycle = CYCLES // 2
    cycle = 0
    while cycle < CYCLES - depth - 20:
        await drive_edge(dut)
        watchdog.tick()
        cycle += 1

        valid = int(dut.o_rd_valid.value)
        corrected = int(dut.o_err_corrected.value)
        uncorrectable = int(dut.o_err_uncorrectable.value)
        due = [entry for entry in pending if entry[0] == cycle]
        pending = [entry for entry in pending if entry[0] != cycle]
        if due:
            _, data, verdict = due[0]
            assert valid, f"cycle {cycle}: o_rd_valid missing"
            assert (corrected, uncorrectable) == (verdict == "corrected", verdict == "uncorrectable")
            if verdict != "uncorrectable":
                got = int(dut.o_rd_data.value)
                assert got == data, f"cycle {cycle}: data {got:#x}, expected {data:#x}"
            counts[verdict] += 1
        else:
            assert not valid and not corrected and not uncorrectable, f"cycle {cycle}: unexpected output"

        # Reset in mid-traffic drops every read in flight
        if cycle == reset_cycle:
            dut.i_rst_n.value = 0
            idle(dut)
            for _ in range(2):
                await drive_edge(dut)
                watchdog.tick()
                cycle += 1
                assert not int(dut.o_rd_valid.value)
            dut.i_rst_n.value = 1
            pending = []

        # Corrupt one or two stored bits of a word that is not being written
        address = random.randrange(depth)
        if random.random() < 0.05 and address not in flipped:
            count = 1 if random.random() < 0.6 else 2
            positions = random.sample(range(code_w), count)
            word = int(array[address].value)
            for position in positions:
                word ^= 1 << position
            array[address].value = word
            flipped[address] = "corrected" if count == 1 else "uncorrectable"

        write = random.random() < 0.3
        read = random.random() < 0.6
        wr_addr = random.randrange(depth)
        rd_addr = random.randrange(depth)
        data = random.getrandbits(data_w)
        dut.i_wr_en.value = int(write)
        dut.i_wr_addr.value = wr_addr
        dut.i_wr_data.value = data
        dut.i_rd_en.value = int(read)
        dut.i_rd_addr.value = rd_addr
        if read:
            pending.append((cycle + LATENCY, model[rd_addr], flipped.get(rd_addr, "clean")))
        if write:
            model[wr_addr] = data
            flipped.pop(wr_addr, None)

    dut._log.info("reads checked: %s", counts)
    assert counts["corrected"] > 20 and counts["uncorrectable"] > 20 and counts["clean"] > 500
