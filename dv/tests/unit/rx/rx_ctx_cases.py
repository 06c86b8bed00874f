"""kh_rx context copy and SECDED tests: context writes and teardowns meeting heads, corrupted RAM words."""

import cocotb

from env.packet import PAGE_BYTES, Nack, Opcode, Status
from rx_bench import CHUNK_BYTES, Bench, Vi

SEED = 59
ECC_RAM_RX_CTX = 0x18
ECC_RAM_RX_RTAB = 0x19
STALE_PDID = 0x0A0A
STALE_ASID = 0x99  # never mapped, so a write with it faults
VI = 5
PDID = 0x5151
ASID = 0x55


async def bring_up(dut, seed=SEED, **args):
    bench = Bench(dut, seed, int(dut.NUM_VI.value), **args)
    bench.start()
    bench.in_reset = True
    await bench.run(5)
    bench.in_reset = False
    bench.since_reset = 0
    return bench


def add_disabled_vi(bench):
    """VI whose RAM word holds a stale PDID and ASID, disabled."""
    ctx = Vi(VI, STALE_PDID, STALE_ASID, 0x40000000 + VI * 0x1000000)
    bench.vis[VI] = ctx
    bench.memory.map(ASID, ctx.base, 64 * PAGE_BYTES)
    ctx.limit = ctx.base + 64 * PAGE_BYTES
    bench.context_at(bench.cycle + 1, VI, 0x3D, enable=False, pdid=STALE_PDID, asid=STALE_ASID)
    return ctx


async def run_to(bench, cycle):
    while bench.cycle < cycle:
        await bench.step()


async def quiesce(bench, limit=3000):
    await bench.drain(limit)
    for _ in range(limit):
        if not bench.td_busy[-1]:
            return
        await bench.step()
    raise AssertionError("watchdog: teardown busy")


def flip(bench, array, index, bits):
    """Invert bits of one stored code word at the start of the next cycle."""
    def apply():
        word = int(array[index].value)
        for bit in bits:
            word ^= 1 << bit
        array[index].value = word
    bench.actions.append(apply)


@cocotb.test()
async def context_meets_heads(dut):
    """Two heads of one VI back to back, with the enabling context write one to three cycles around them."""
    bench = await bring_up(dut, b_latency=(4, 20))
    bench.limit = 40000
    ctx = add_disabled_vi(bench)
    await bench.run(4)
    rounds = [(offset, split) for split in (False, True) for offset in range(-3, 4)]
    for number, (offset, split) in enumerate(rounds):
        start = bench.cycle + 6
        if split:
            # PDID alone, then ASID and ENABLE, so both writes merge with the RAM word
            bench.context_at(start + offset, VI, 0x0C, pdid=PDID)
            bench.context_at(start + offset + 1, VI, 0x31, enable=True, asid=ASID)
        else:
            bench.context_at(start + offset, VI, 0x3D, enable=True, pdid=PDID, asid=ASID)
        await run_to(bench, start - 1)
        first = bench.read_request(VI, pdid=PDID, length=64)
        second = bench.write_packet(VI, length=64, align=0, pdid=PDID)
        await bench.run(2)
        await quiesce(bench)
        if first.answered != 1 or second.answered != 1:
            raise AssertionError(f"round {number}: heads not answered")
        bench.teardown_at(bench.cycle + 1, VI)
        await bench.run(2)
        await quiesce(bench)
        if number < len(rounds) - 1:
            bench.context_at(bench.cycle + 1, VI, 0x3C, pdid=STALE_PDID, asid=STALE_ASID)
            await bench.run(3)
    bench.finish()
    acked = sum(1 for p in bench.packets if p.answered and p.answer == (0, 0))
    assert acked >= len(rounds), acked
    assert ctx.asid == ASID


@cocotb.test()
async def teardown_meets_heads(dut):
    """Two READ_REQ heads of one VI back to back, with a teardown from two cycles before to six after."""
    bench = await bring_up(dut)
    bench.limit = 40000
    add_disabled_vi(bench)
    await bench.run(3)
    for offset in range(-2, 7):
        bench.context_at(bench.cycle + 1, VI, 0x3D, enable=True, pdid=PDID, asid=ASID)
        await bench.run(3)
        start = bench.cycle + 4
        bench.teardown_at(start + offset, VI)
        await run_to(bench, start - 1)
        bench.read_request(VI, pdid=PDID, length=64)
        bench.read_request(VI, pdid=PDID, length=64)
        await bench.run(max(offset, 0) + 3)
        await quiesce(bench)
    bench.finish()
    answers = [p.answer for p in bench.packets if p.answered]
    assert (0, 0) in answers and (1, Nack.PROT) in answers


@cocotb.test()
async def context_ecc(dut):
    """A single-bit error in a context word is corrected and counted, a double-bit error disables the VI."""
    bench = await bring_up(dut, b_latency=(4, 20))
    bench.limit = 20000
    for vi, pdid, asid in ((1, 0x111, 0x51), (2, 0x222, 0x52)):
        bench.add_vi(vi, pdid, asid)
    await bench.run(6)
    words = dut.u_rx.u_ctx.u_ram.u_ram.g_behav.mem_r
    single, double = set(), set()

    def on_head(packet):
        # Every head of a written VI reads its context word, which counts while the VI is enabled
        if not bench.vis[packet.vi].enabled:
            return
        if packet.vi in single:
            bench.ecc_want_corrected += 1
        if packet.vi in double:
            bench.ecc_want_reports.append((ECC_RAM_RX_CTX, packet.vi, 1))
            bench.vis[packet.vi].enabled = False

    bench.head_hook0 = on_head
    flip(bench, words, 1, (5,))
    single.add(1)
    await bench.step()
    for _ in range(6):
        bench.write_packet(1)
    bench.read_request(1, length=64)
    await bench.drain(4000)
    flip(bench, words, 2, (3, 20))
    double.add(2)
    await bench.step()
    for vi in (2, 1, 2, 1, 2):
        bench.write_packet(vi)
    bench.read_request(2, length=64)
    await bench.drain(4000)
    bench.finish()
    vi1 = [p.answer for p in bench.packets if p.vi == 1]
    vi2 = [p.answer for p in bench.packets if p.vi == 2]
    assert all(answer in ((0, 0), (1, Nack.FAULT)) for answer in vi1), vi1
    assert vi2 and all(answer == (1, Nack.PROT) for answer in vi2), vi2
    assert bench.ecc_want_corrected == 9 and len(bench.ecc_want_reports) == 1


@cocotb.test()
async def read_table_ecc(dut):
    """A single-bit error in a chunk word is corrected and counted, a double-bit error closes the chunk with ECC."""
    bench = await bring_up(dut, b_latency=(4, 30))
    bench.limit = 30000
    bench.add_vi(1, 0x111, 0x51, pages=512)
    await bench.run(8)
    words = dut.u_rx.u_rtab.u_ram.u_ram.g_behav.mem_r
    base = bench.vis[1].base
    single, double = set(), set()

    def on_head(packet):
        # A READ_RESP head reads the word of the entry it names while that entry is open
        chunk = packet.chunk
        if packet.opcode != Opcode.READ_RESP or chunk.state != "open":
            return
        if chunk.index in single:
            bench.ecc_want_corrected += 1
        if chunk.index in double:
            bench.ecc_want_reports.append((ECC_RAM_RX_RTAB, chunk.index, 0))
            chunk.state, chunk.status = "closing", Status.ECC
            chunk.settle()

    bench.head_hook1 = on_head
    good = bench.open_chunk(1, base + 0x100, 0x1000)
    bad = bench.open_chunk(1, base + CHUNK_BYTES + 0x40, 0xC00)
    await bench.run(4)
    flip(bench, words, good.index, (7,))
    single.add(good.index)
    flip(bench, words, bad.index, (2, 40))
    double.add(bad.index)
    await bench.step()
    pieces = [bench.read_resp(good, offset, length) for offset, length in bench.chunk_pieces(good)]
    stale = [bench.read_resp(bad, offset, length) for offset, length in bench.chunk_pieces(bad)]
    await bench.drain(6000)
    await bench.run(20)
    bench.finish()
    assert good.reported == 1 and good.reported_status == Status.OK
    assert bad.reported == 1 and bad.reported_status == Status.ECC
    assert all(p.answer == (0, 0) for p in pieces)
    assert all(p.answer == (1, Nack.STALE) for p in stale)
    assert bench.ecc_want_corrected == len(pieces)
