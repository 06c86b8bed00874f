import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import RisingEdge, Timer
from rdma_tb import RdmaBench, data_va

from env.harness import PERIOD_PS, Watchdog
from khmodel.rdma import DESC_READ, DESC_WRITE

# D > 2 * (W + H + M) for reads of up to 560 cycles, and a short wait after reset
FALL_GLOBALS = {"FABRIC_LAT": 100, "RX_HOLD": 100, "DRAIN": 1536}
FALLS_PS = (300, 1100, 1700, 2350)  # from the rising edge, the clock falls at half the period
SETTLE_PS = 50
EDGES_IN_RESET = 4
RESET_CYCLES = 8
LENGTH = 16 << 10

LOW_OUTPUTS = (
    "o_s_awready",
    "o_s_wready",
    "o_s_bvalid",
    "o_s_arready",
    "o_s_rvalid",
    "o_m_awvalid",
    "o_m_wvalid",
    "o_m_bready",
    "o_m_arvalid",
    "o_m_rready",
    "o_tx_valid",
)

# What the node must be driving in the cycle the reset falls
DRIVING = {
    "w_beat": lambda pins: int(pins("o_m_wvalid").value),
    "aw": lambda pins: int(pins("o_m_awvalid").value),
    "ar": lambda pins: int(pins("o_m_arvalid").value),
    "flit": lambda pins: int(pins("o_tx_valid").value),
    "credit": lambda pins: int(pins("o_rx_credit").value) != 0,
}


def high_outputs(pins):
    """Valid and ready outputs that are not low, and o_rx_credit when it is not zero."""
    out = [name for name in LOW_OUTPUTS if int(pins(name).value)]
    credit = int(pins("o_rx_credit").value)
    if credit:
        out.append(f"o_rx_credit {credit:#04b}")
    return out


async def traffic(bench):
    """A 16 KiB WRITE and a 16 KiB READ from each node, so each shows AW, W, AR, flits and credits."""
    for k in range(2):
        bench.post(k, 1, DESC_WRITE, LENGTH, data_va(1, 0x30), data_va(2, 0x200, half=1), 2)
        bench.post(k, 2, DESC_READ, LENGTH, data_va(2, 0x10), data_va(1, 0x40, half=1), 1)
    await bench.ring_all()


async def fall_in_cycle(dut, kind, fall, seed):
    bench = RdmaBench(dut, seed=seed, watchdog=30000)
    await bench.setup(vis=(1, 2), globals_=FALL_GLOBALS, odd_vi=None)
    await traffic(bench)
    victim = FALLS_PS.index(fall) % 2
    nic = bench.h.nics[victim]
    pins = nic.pins
    clock = bench.h.clock

    # Wait for a cycle in which the node drives the transfer, seen just before the fall
    deadline = bench.cycle + 8000
    while True:
        await RisingEdge(clock)
        await Timer(fall, unit="ps")
        if DRIVING[kind](pins):
            break
        if bench.cycle > deadline:
            raise Watchdog(f"node {victim} never drove {kind} by cycle {bench.cycle}")
    driven = high_outputs(pins)
    cycle = bench.cycle
    for line in bench.h.software_rules():
        bench.log.info("software rules: %s", line)
    nic.reset.value = Immediate(0)
    await Timer(SETTLE_PS, unit="ps")
    problems = []
    seen = high_outputs(pins)
    if seen:
        problems.append(f"{SETTLE_PS} ps after the fall: {', '.join(seen)}")

    # Still low at the edges that sample the reset
    for edge in range(EDGES_IN_RESET):
        await RisingEdge(clock)
        await Timer(SETTLE_PS, unit="ps")
        seen = high_outputs(pins)
        if seen:
            problems.append(f"{SETTLE_PS} ps after edge {edge + 1} in reset: {', '.join(seen)}")
    await bench.h.cycles(RESET_CYCLES - EDGES_IN_RESET)
    nic.reset.value = 1
    await bench.h.cycles(2)

    bench.log.info(
        "node %d: i_rst_n fell %d ps after the edge of cycle %d while driving %s, outputs high then: %s",
        victim,
        fall,
        cycle,
        kind,
        ", ".join(driven),
    )
    assert not problems, (
        f"node {victim}: i_rst_n fell {fall} ps after the edge of cycle {cycle} while the node drove {kind}"
        f" ({', '.join(driven)}); expected every valid and ready output low and o_rx_credit zero, seen: "
        + "; ".join(problems)
    )


@cocotb.test()
@cocotb.parametrize(fall=FALLS_PS)
async def test_reset_fall_w_beat(dut, fall):
    await fall_in_cycle(dut, "w_beat", fall, 1401)


@cocotb.test()
@cocotb.parametrize(fall=FALLS_PS)
async def test_reset_fall_aw(dut, fall):
    await fall_in_cycle(dut, "aw", fall, 1402)


@cocotb.test()
@cocotb.parametrize(fall=FALLS_PS)
async def test_reset_fall_ar(dut, fall):
    await fall_in_cycle(dut, "ar", fall, 1403)


@cocotb.test()
@cocotb.parametrize(fall=FALLS_PS)
async def test_reset_fall_flit(dut, fall):
    await fall_in_cycle(dut, "flit", fall, 1404)


@cocotb.test()
@cocotb.parametrize(fall=FALLS_PS)
async def test_reset_fall_credit(dut, fall):
    await fall_in_cycle(dut, "credit", fall, 1405)


assert max(FALLS_PS) + SETTLE_PS < PERIOD_PS
