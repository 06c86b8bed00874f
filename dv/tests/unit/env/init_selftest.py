"""Reads every word of a RAM that nothing has written, for the initial state check."""

import json

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge


@cocotb.test()
async def read_unwritten(dut):
    depth = int(dut.DEPTH.value)
    Clock(dut.i_clk, 10, unit="ns").start()
    dut.i_wr_en.value = 0
    dut.i_wr_addr.value = 0
    dut.i_wr_data.value = 0
    dut.i_rd_en.value = 0
    dut.i_rd_addr.value = 0

    # Read register before its first read, then every word
    await FallingEdge(dut.i_clk)
    words = {"held": str(dut.o_rd_data.value)}
    for address in range(depth + 1):
        if address:
            words[address - 1] = str(dut.o_rd_data.value)
        dut.i_rd_en.value = int(address < depth)
        dut.i_rd_addr.value = address % depth
        await FallingEdge(dut.i_clk)

    with open(cocotb.plusargs["init_dump"], "w") as out:
        json.dump(words, out)
