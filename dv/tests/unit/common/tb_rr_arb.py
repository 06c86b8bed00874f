"""kh_rr_arb against a round-robin pointer model, with fairness and reset checks."""

import random

import cocotb

from common_tb import Watchdog, drive_edge, settle, start_clock

CYCLES = 3000


def expected_grant(requests, pointer, count):
    for offset in range(count):
        index = (pointer + offset) % count
        if requests >> index & 1:
            return index
    return None


@cocotb.test(timeout_time=CYCLES * 20, timeout_unit="ns")
async def rr_traffic(dut):
    count = int(dut.N.value)
    start_clock(dut)
    watchdog = Watchdog(CYCLES + 20, "rr_arb")

    dut.i_rst_n.value = 0
    dut.i_req.value = 0
    dut.i_accept.value = 0
    await drive_edge(dut)
    dut.i_req.value = (1 << count) - 1
    for _ in range(2):
        await drive_edge(dut)
        await settle()
        assert not int(dut.o_valid.value) and not int(dut.o_grant.value), "grant in reset"
    dut.i_rst_n.value = 1

    pointer = 0
    held = [0] * count  # accepted grants to others while each request waits
    worst = 0
    requests = 0
    for cycle in range(CYCLES):
        watchdog.tick()
        if cycle == CYCLES // 2:
            dut.i_rst_n.value = 0
            dut.i_accept.value = 0
            await drive_edge(dut)
            await settle()
            assert not int(dut.o_valid.value)
            dut.i_rst_n.value = 1
            pointer = 0
            held = [0] * count

        # Requests mostly stay up until granted, a few drop early
        for index in range(count):
            if requests >> index & 1:
                if random.random() < 0.02:
                    requests &= ~(1 << index)
                    held[index] = 0
            elif random.random() < 0.3:
                requests |= 1 << index
        accept = random.random() < 0.7
        dut.i_req.value = requests
        dut.i_accept.value = 0
        await settle()

        winner = expected_grant(requests, pointer, count)
        assert int(dut.o_valid.value) == int(winner is not None)
        if winner is not None:
            assert int(dut.o_grant_index.value) == winner, f"cycle {cycle}: index {int(dut.o_grant_index.value)}, expected {winner}"
            assert int(dut.o_grant.value) == 1 << winner
        else:
            assert int(dut.o_grant.value) == 0

        if winner is not None and accept:
            dut.i_accept.value = 1
            pointer = (winner + 1) % count
            requests &= ~(1 << winner)
            for index in range(count):
                if index != winner and requests >> index & 1:
                    held[index] += 1
                    worst = max(worst, held[index])
            held[winner] = 0
        await drive_edge(dut)

    dut._log.info("longest wait %d accepted grants", worst)
    assert worst < count, f"a request waited {worst} accepted grants"
