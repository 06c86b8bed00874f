"""kh_rx answer timing: a packet across 4 KiB is answered only after the B responses of both bursts."""

import cocotb

from env.packet import PAGE_BYTES, MemFault, Nack
from rx_bench import CHUNK_BYTES, Bench

SEED = 59
PDID = {1: 0x111, 2: 0x222}
ASID = {1: 0x51, 2: 0x52}
HOLD = 1000
CASES = (
    (MemFault.PAGE, Nack.FAULT, "first"),
    (MemFault.PERM, Nack.PROT, "first"),
    (MemFault.PAGE, Nack.FAULT, "second"),
    (MemFault.PERM, Nack.PROT, "second"),
)


async def bring_up(dut):
    bench = Bench(dut, SEED, int(dut.NUM_VI.value), b_latency=(2, 2))
    bench.start()
    bench.in_reset = True
    await bench.run(5)
    bench.in_reset = False
    bench.since_reset = 0
    for vi in (1, 2):
        bench.add_vi(vi, PDID[vi], ASID[vi], pages=512)
    await bench.run(6)
    return bench


class SlowPage:
    """Holds the B response of every burst into one page and records when each B is taken."""

    def __init__(self, bench):
        self.bench = bench
        self.page = None
        self.b_cycles = {}  # (asid, page) -> bench cycles of the B handshakes
        memory = bench.memory
        complete = memory._complete_write

        def delayed(req, now):
            complete(req, now)
            if self.page is not None and (req.asid, req.addr >> 12) == self.page:
                req.ready_cycle = now + HOLD

        memory._complete_write = delayed
        memory.on_bresp.append(self._taken)

    def _taken(self, req, now):
        self.b_cycles.setdefault((req.asid, req.addr >> 12), []).append(self.bench.cycle)


def arrange(bench, slow, asid, boundary, code, order):
    """Fault one side of the boundary and hold the B of the other side."""
    fault_page = boundary - PAGE_BYTES if order == "first" else boundary
    held_page = boundary if order == "first" else boundary - PAGE_BYTES
    bench.memory.set_fault(asid, fault_page, code, "w")
    slow.page = (asid, held_page >> 12)
    return (asid, fault_page >> 12), (asid, held_page >> 12)


def held_side(packet, boundary, order):
    """VA and bytes of the burst that returned no fault."""
    head = boundary - packet.va
    return (boundary, packet.payload[head:]) if order == "first" else (packet.va, packet.payload[:head])


async def answer_after_both(bench, slow, packet, want, fault_key, held_key, asid, landed):
    for _ in range(HOLD + 2000):
        if packet.answered and held_key in slow.b_cycles:
            break
        await bench.step()
    await bench.run(200)
    fault_b = slow.b_cycles.get(fault_key, [])
    held_b = slow.b_cycles.get(held_key, [])
    assert len(fault_b) == 1 and len(held_b) == 1, (fault_b, held_b)
    assert packet.answered == 1, f"{packet.answered} answers"

    # The stimulus must really put the faulting B far ahead of the held one
    assert held_b[0] - fault_b[0] >= HOLD - 50, (fault_b, held_b)
    assert packet.answer_cycle > held_b[0], \
        f"answer in cycle {packet.answer_cycle}, held B taken in cycle {held_b[0]}"
    assert packet.answer == (1, want), (hex(packet.va), packet.answer)
    va, data = landed
    assert bench.memory.read(asid, va, len(data)) == data, "burst without a fault did not land"
    slow.page = None


@cocotb.test()
async def write_fault_waits_for_slow_burst(dut):
    """A WRITE across 4 KiB with one burst faulting at once and the other B held gets one NACK after both."""
    bench = await bring_up(dut)
    bench.limit = 30000
    slow = SlowPage(bench)
    ctx = bench.vis[1]
    for number, (code, want, order) in enumerate(CASES):
        boundary = ctx.base + (4 + 4 * number) * PAGE_BYTES
        fault_key, held_key = arrange(bench, slow, ctx.asid, boundary, code, order)
        packet = bench.write_packet(1, length=0x200, va=boundary - 0x100)
        await answer_after_both(bench, slow, packet, want, fault_key, held_key, ctx.asid,
                                held_side(packet, boundary, order))
    bench.finish()


@cocotb.test()
async def read_resp_fault_waits_for_slow_burst(dut):
    """A READ_RESP across 4 KiB with one burst faulting at once and the other B held gets one NACK after both."""
    bench = await bring_up(dut)
    bench.limit = 30000
    slow = SlowPage(bench)
    ctx = bench.vis[2]
    for _ in range(100):
        if len(bench.offers) >= len(CASES):
            break
        await bench.step()
    assert len(bench.offers) >= len(CASES), "no read-table entries offered"
    chunks = [bench.open_chunk(2, ctx.base + number * CHUNK_BYTES + 0xE00, 0x400) for number in range(len(CASES))]
    await bench.run(4)
    for chunk, (code, want, order) in zip(chunks, CASES):
        boundary = chunk.va + 0x200
        fault_key, held_key = arrange(bench, slow, chunk.asid, boundary, code, order)
        packet = bench.read_resp(chunk, 0, 0x400)
        await answer_after_both(bench, slow, packet, want, fault_key, held_key, chunk.asid,
                                held_side(packet, boundary, order))
        assert chunk.reported == 0
    bench.finish()
