"""kh_cq SECDED cases on the register path: a context merge and a meeting with a record."""

import cocotb

from tb_cq import drain, enable, fill, flip, one_shot, setup

CODE_CTX, CODE_HEAD = 0x30, 0x31


def bad_reports(bench, after):
    return [report for report in bench.ecc_reports if report[0] > after and (report[2] or report[5])]


@cocotb.test()
async def ecc_context_merge(dut):
    """A partial context write onto a line with two bad bits counts one uncorrectable read of the
    context copy, merges into zeros and goes ahead, so the ENABLE write that follows brings the VI
    up with the fields of the partial write."""
    bench = await setup(dut)
    vi = 14
    base = 0x1000_0000 + vi * 0x10_0000 + 0x40
    bench.context(vi, asid=0x100 + vi, base=base, log2=3, enable=False)
    await bench.run(6)

    bench.inject = flip(dut, "u_ctx_ram", vi, [3, 9])
    await bench.step()
    start = bench.cycle
    bench.context(vi, asid=0x100 + vi, base=base, log2=3, split=True)
    await bench.run(8)
    got = [(report[2], report[3], report[4]) for report in bad_reports(bench, start)]
    assert got == [(1, CODE_CTX, vi)], got

    await fill(bench, vi, 4, 3)
    await drain(bench, [vi])


@cocotb.test()
async def ecc_register_meets_record(dut):
    """A CQ_HEAD read and a record intake of two VIs both find a double-bit error in one cycle.
    The register path is named, the record's VI is disabled too and named later by the scan."""
    bench = await setup(dut)
    model = bench.model
    first, second = 17, 18
    for vi in (first, second):
        await enable(bench, vi, 3)
        await fill(bench, vi, 3, 1)

    def both():
        flip(dut, "u_head_ram", first, [2, 6])()
        flip(dut, "u_index_ram", second, [1, 5])()

    bench.inject = both
    record = bench.new_record(second)
    bench.rec_current = record
    bench.rb_queue.append(("read_bad", first))
    await bench.step()
    when = bench.cycle
    model.ecc_disable(second, when, record)
    await bench.run(2 * bench.num_vi + 8)
    named = [r for r in bench.ecc_reports if r[0] == when + 2]
    assert named and named[0][2:] == (2, CODE_HEAD, first, 1), named
    later = [r for r in bench.ecc_reports if r[0] > when + 2 and r[5]]
    assert [(r[2], r[4]) for r in later] == [(0, second)], later
    for vi in (first, second):
        assert not model.rings[vi].enable
    await drain(bench, [first, second])


@cocotb.test()
async def ecc_scan_meets_error(dut):
    """Two VIs go bad in one cycle, so one waits for the scan. A third VI's double-bit error found
    in the cycle the scan reaches it is named first, and the waiting VI is named once after."""
    bench = await setup(dut)
    model = bench.model
    first, second, third = 20, 26, 8
    for vi in (first, second, third):
        await enable(bench, vi, 3)
        await fill(bench, vi, 3, 1)

    def both():
        flip(dut, "u_index_ram", first, [2, 7])()
        flip(dut, "u_rsv_ram", second, [1, 4])()

    bench.inject = both
    record = bench.new_record(first)
    bench.rec_current = record
    bench.rsv_source = one_shot(second)
    await bench.step()
    when = bench.cycle
    model.ecc_disable(first, when, record)
    model.ecc_disable(second, when)

    # The third error is read two cycles after its request, as the scan reaches the waiting VI
    await bench.wait_for(lambda: int(dut.u_ctx.scan_r.value) == second - 2, bench.num_vi + 4, "scan position")
    bench.inject = flip(dut, "u_head_ram", third, [2, 6])
    bench.rb_queue.append(("read_bad", third))
    await bench.step()
    met = bench.cycle
    await bench.run(2 * bench.num_vi + 8)

    named = [r for r in bench.ecc_reports if r[0] == met + 2]
    assert named and named[0][2:] == (1, CODE_HEAD, third, 1), named
    later = [(r[2], r[4]) for r in bench.ecc_reports if r[0] > when + 2 and r[5] and r[4] != third]
    assert later == [(0, second)], later
    for vi in (first, second, third):
        assert not model.rings[vi].enable
    await drain(bench, [first, second, third])
