"""Clock, reset and cycle helpers shared by the common block testbenches."""

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

PERIOD_NS = 10


def start_clock(dut):
    # Inputs start from random values, and the clock's first edge is applied
    # before scheduled writes, so reset is written at once
    if hasattr(dut, "i_rst_n"):
        dut.i_rst_n.value = Immediate(0)
    cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start())


async def drive_edge(dut):
    """Wait for the middle of the cycle, where inputs are driven."""
    await FallingEdge(dut.i_clk)


async def settle():
    """Let combinational outputs follow the inputs driven this cycle."""
    await Timer(1, unit="ns")


async def clock_edge(dut):
    await RisingEdge(dut.i_clk)


class Watchdog:
    """Fails a test that runs past a fixed number of cycles."""

    def __init__(self, limit, name):
        self.limit = limit
        self.name = name
        self.cycles = 0

    def tick(self):
        self.cycles += 1
        assert self.cycles <= self.limit, f"{self.name}: watchdog expired after {self.limit} cycles"
