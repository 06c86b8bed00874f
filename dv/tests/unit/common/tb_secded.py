"""Single-bit correction and double-bit detection of the SECDED pair."""

import itertools
import random

import cocotb
from cocotb.triggers import Timer

EXHAUSTIVE_MAX_W = 64
SAMPLES = 3000


def check_width(data_w):
    return next(r for r in range(3, 16) if (1 << (r - 1)) - r >= data_w)


async def apply(dut, data, flip):
    dut.i_data.value = data
    dut.i_flip.value = flip
    await Timer(1, unit="ns")
    return int(dut.o_data.value), int(dut.o_corrected.value), int(dut.o_uncorrectable.value)


@cocotb.test()
async def secded(dut):
    data_w = int(dut.DATA_W.value)
    code_w = data_w + check_width(data_w)
    assert len(dut.o_code) == code_w, f"code width {len(dut.o_code)}, expected {code_w}"

    # Clean words decode without a flag and carry the data in the low bits
    for _ in range(200):
        data = random.getrandbits(data_w)
        got, corrected, uncorrectable = await apply(dut, data, 0)
        assert (got, corrected, uncorrectable) == (data, 0, 0)
        assert int(dut.o_code.value) & ((1 << data_w) - 1) == data

    if data_w <= EXHAUSTIVE_MAX_W:
        singles = list(range(code_w))
        doubles = list(itertools.combinations(range(code_w), 2))
    else:
        singles = list(range(code_w))
        doubles = [tuple(random.sample(range(code_w), 2)) for _ in range(SAMPLES)]

    for position in singles:
        data = random.getrandbits(data_w)
        got, corrected, uncorrectable = await apply(dut, data, 1 << position)
        assert got == data, f"bit {position}: data {got:#x}, expected {data:#x}"
        assert (corrected, uncorrectable) == (1, 0), f"bit {position}: flags {corrected} {uncorrectable}"

    for first, second in doubles:
        data = random.getrandbits(data_w)
        _, corrected, uncorrectable = await apply(dut, data, (1 << first) | (1 << second))
        assert (corrected, uncorrectable) == (0, 1), f"bits {first},{second}: flags {corrected} {uncorrectable}"

    dut._log.info("DATA_W=%d: %d single and %d double errors checked", data_w, len(singles), len(doubles))
