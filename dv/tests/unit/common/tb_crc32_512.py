"""kh_crc32_512 against zlib.crc32 on random packets, back to back and with gaps."""

import random
import zlib

import cocotb

from common_tb import Watchdog, drive_edge, settle, start_clock

LATENCY = 2
BEAT_BYTES = 64
PACKETS = 400


def quiet(dut):
    dut.i_valid.value = 0
    dut.i_sop.value = 0
    dut.i_eop.value = 0
    dut.i_data.value = 0


@cocotb.test(timeout_time=PACKETS * 40 * 20, timeout_unit="ns")
async def crc_packets(dut):
    start_clock(dut)
    watchdog = Watchdog(PACKETS * 40, "crc32_512")
    quiet(dut)
    dut.i_rst_n.value = 0
    for _ in range(3):
        await drive_edge(dut)
    dut.i_rst_n.value = 1

    expected = {}  # cycle due -> crc
    checked = 0
    cycle = 0
    reset_after = PACKETS // 2

    async def tick():
        nonlocal cycle, checked
        await settle()
        due = expected.pop(cycle, None)
        valid = int(dut.o_valid.value)
        if due is None:
            assert not valid, f"cycle {cycle}: o_valid without a packet"
        else:
            assert valid, f"cycle {cycle}: o_valid missing"
            got = int(dut.o_crc.value)
            assert got == due, f"cycle {cycle}: crc {got:#010x}, expected {due:#010x}"
            checked += 1
        watchdog.tick()
        await drive_edge(dut)
        cycle += 1

    for packet in range(PACKETS):
        beats = random.choice([1, 1, 2, 17, 17] + list(range(1, 18)))
        message = random.randbytes(beats * BEAT_BYTES)
        gaps = random.random() < 0.3
        abandon = packet == reset_after

        for beat in range(beats):
            # Reset in the middle of a packet, which is then dropped
            if abandon and beat == beats // 2:
                dut.i_rst_n.value = 0
                quiet(dut)
                expected.clear()
                for _ in range(2):
                    watchdog.tick()
                    await drive_edge(dut)
                    cycle += 1
                    await settle()
                    assert not int(dut.o_valid.value)
                dut.i_rst_n.value = 1
                break
            dut.i_valid.value = 1
            dut.i_sop.value = int(beat == 0)
            dut.i_eop.value = int(beat == beats - 1)
            dut.i_data.value = int.from_bytes(message[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES], "little")
            if beat == beats - 1:
                expected[cycle + LATENCY] = zlib.crc32(message)
            await tick()
            quiet(dut)
            if gaps and random.random() < 0.5:
                for _ in range(random.randint(1, 3)):
                    await tick()

    quiet(dut)
    for _ in range(LATENCY + 2):
        await tick()
    assert not expected
    dut._log.info("%d packets checked", checked)
    assert checked >= PACKETS - 1
