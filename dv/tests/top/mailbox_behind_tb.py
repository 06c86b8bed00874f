import random

import cocotb
from mailbox_tb import consume

from top_tb import NODES, PDID, RX_LATENCY_MAX, Bench, asid_of, mailbox_payload, pk, ring_base, write_va

SENDER = 0x0C  # a node with no port: its packets are injected and its answers go nowhere
SENDER_INC = 0x3C3
RECEIVER = 1
WRITE_VI = 1
# AWREADY and WREADY always high, B 5 to 10 cycles after the last W beat
MEMORY = {"b_latency": (5, 10), "aw_stall": 0.0, "w_stall": 0.0}
WRITE_BYTES = 1024
LEAD = 20  # cycles from the injection to the first flit


class Sender:
    """Packets from the node with no port, on VC0 back to back, each with a tag of its own."""

    def __init__(self, bench):
        self.bench = bench
        self.serial = 0
        self.writes = []  # (va, payload, packet)
        self.messages = []  # (vi, payload, packet)

    def _head(self, opcode, dst_vi, va=0):
        self.serial += 1
        return {
            "opcode": opcode,
            "dst_node": NODES[RECEIVER],
            "src_node": SENDER,
            "dst_vi": dst_vi,
            "src_vi": 0,
            "pdid": PDID,
            "path": self.serial % 4,
            # Tag indices below NUM_DEDUP / 4 fall in sets of their own
            "tag": pk.make_tag(self.serial, 5),
            "va": va,
            "inc": SENDER_INC,
        }

    def burst(self, write_va_, payload, messages):
        """One WRITE and then mailbox packets, each flit in the cycle after the one before."""
        fabric = self.bench.fabric
        flits = pk.as_ints(pk.build(self._head(pk.WRITE, WRITE_VI, write_va_), payload))
        delay = LEAD
        packet = fabric.inject(RECEIVER, flits, delay=delay)
        delay += len(flits)
        self.writes.append((write_va_, payload, packet))
        for vi, text in messages:
            flits = pk.as_ints(pk.build(self._head(pk.MBX, vi), text))
            packet = fabric.inject(RECEIVER, flits, delay=delay)
            delay += len(flits)
            self.messages.append((vi, text, packet))
        return delay


def slot_latency(bench, vi, payload, packet):
    """Cycles from the last flit on i_rx_* to the first cycle of the slot write's AWVALID, or None."""
    model = bench.models[RECEIVER]
    ctx = model.ctx[vi]
    base = ring_base(ctx)
    size = 64 << ctx.log2(8)
    slot = payload + bytes(64 - len(payload))
    for req in bench.memory(RECEIVER).requests:
        if not req.write or req.asid != ctx.asid or not base <= req.addr < base + size or not req.beats:
            continue
        if int(req.beats[0][0]).to_bytes(64, "little") == slot:
            return req.valid_cycle - packet.delivered_tail_cycle
    return None


def check_latency(bench, sender):
    lines = []
    over = []
    for n, (vi, payload, packet) in enumerate(sender.messages):
        cycles = slot_latency(bench, vi, payload, packet)
        lines.append(f"{payload[:12]!r} to VI {vi}: {cycles}")
        if cycles is None or cycles > RX_LATENCY_MAX:
            over.append(
                f"mailbox packet {n} to VI {vi} (last flit at cycle {packet.delivered_tail_cycle}): slot AWVALID"
                f" {'never' if cycles is None else f'{cycles} cycles'} after its last flit"
            )
    bench.log.info("RX latency behind writes: %s", "; ".join(lines))
    worst = max((c for c in (slot_latency(bench, *m) for m in sender.messages) if c is not None), default=None)
    bench.log.info("%d mailbox packets behind writes, worst %s cycles (target %d)", len(lines), worst, RX_LATENCY_MAX)
    return over


def check_writes(bench, sender):
    asid = asid_of(RECEIVER, WRITE_VI)
    for va, payload, _ in sender.writes:
        seen = bench.memory(RECEIVER).read(asid, va, len(payload))
        assert seen == payload, f"WRITE at {va:#x}: memory differs from its payload"


@cocotb.test()
async def test_slots_behind_one_write(dut):
    bench = Bench(dut, seed=1501, memory_args=MEMORY)
    await bench.setup()
    sender = Sender(bench)
    rng = random.Random(1501)
    sender.burst(
        write_va(WRITE_VI, 0x400),
        rng.randbytes(WRITE_BYTES),
        [(0, mailbox_payload("first", 40)), (3, mailbox_payload("second", 40))],
    )
    await bench.finish()
    check_writes(bench, sender)

    # The three packets reached the port with no gap between them
    packets = [sender.writes[0][2]] + [packet for _, _, packet in sender.messages]
    gaps = [after.delivered_head_cycle - before.delivered_tail_cycle for before, after in zip(packets, packets[1:])]
    assert gaps == [1, 1], f"case not reached: cycles from each packet's last flit to the next one's head {gaps}"
    over = check_latency(bench, sender)
    assert not over, (
        f"RX latency over {RX_LATENCY_MAX} cycles behind a 1 KiB WRITE, AWREADY and WREADY high, B 5 to 10"
        " cycles after the last W beat: " + "; ".join(over)
    )


@cocotb.test()
async def test_slots_behind_many_writes(dut):
    bench = Bench(dut, seed=1502, watchdog=120000, memory_args=MEMORY)
    rings = {0: 5, 3: 5, 4: 5}
    await bench.setup(mbx_log2={vi: rings.get(vi, 3) for vi in range(8)})
    sender = Sender(bench)
    rng = random.Random(1502)
    for round_ in range(24):
        # Writes of up to 1 KiB at a few offsets in the line, all of 16 payload flits or fewer
        offset = 0x400 * (round_ % 48) + rng.choice((0, 0, 8, 40))
        length = rng.choice((WRITE_BYTES - offset % 64, 960, 700))
        messages = [
            (vi, mailbox_payload(f"r{round_}m{n}", rng.randint(8, 64)))
            for n, vi in enumerate(rng.sample(sorted(rings), rng.randint(1, 3)))
        ]
        span = sender.burst(write_va(WRITE_VI, offset), rng.randbytes(length), messages)
        await bench.h.cycles(span + rng.randint(0, 60))
        if round_ % 6 == 5:
            for vi in rings:
                await consume(bench, RECEIVER, vi, 1, gap=10)
    for vi in rings:
        await consume(bench, RECEIVER, vi, 2, gap=100)
    await bench.finish(timeout=40000)
    check_writes(bench, sender)
    over = check_latency(bench, sender)
    assert not over, (
        f"RX latency over {RX_LATENCY_MAX} cycles behind writes, AWREADY and WREADY high, B 5 to 10 cycles after"
        f" the last W beat, {len(over)} of {len(sender.messages)} packets: " + "; ".join(over[:12])
    )
