import random

import cocotb
from env import cover

from top_tb import NODES, PDID, Bench, R, asid_of, mailbox_payload, pk, ring_base, write_va

FAKE_NODE = 0x0C  # a sender with no port: its answers are seen on the fabric and go nowhere
FAKE_INC = 0x3C3


async def consume(bench, k, vi, rounds, gap=150):
    """Software on node k: check the published slots against the model, then advance MBX_HEAD."""
    model = bench.models[k]
    for _ in range(rounds):
        await bench.h.cycles(gap)
        tail, _ = await bench.host(k).read64(R.user_addr(vi, R.MBX_TAIL))
        ctx = model.ctx[vi]
        new_head = min(tail, ctx.mbx_tail)
        size = 1 << ctx.log2(8)
        for position in range(ctx.mbx_head, new_head):
            message = model.mbx[vi].ring[position]
            seen = bench.memory(k).read(ctx.asid, ring_base(ctx) + (position % size) * 64, 64)
            assert seen == message.payload + bytes(64 - len(message.payload)), f"nic{k} VI {vi} slot {position}"
        if new_head != ctx.mbx_head:
            resp = await bench.write(k, R.user_addr(vi, R.MBX_HEAD), new_head.to_bytes(8, "little"))
            assert resp == 0


async def sender(bench, k, vi, dst_vi, count, rng):
    for n in range(count):
        chan = n % 4
        await bench.ready_channel(k, vi, chan)
        payload = mailbox_payload(f"n{k}v{vi}m{n}", rng.randint(1, 64))
        await bench.launch(k, vi, chan, payload, dst_vi=dst_vi, mailbox=True)
        await bench.h.cycles(rng.randint(0, 40))


@cocotb.test()
async def test_many_vis_both_ways(dut):
    bench = Bench(dut, seed=301, watchdog=120000)
    await bench.setup()
    rng = random.Random(301)
    tasks = []
    for k in range(2):
        for vi in range(6):
            tasks.append(cocotb.start_soon(sender(bench, k, vi, (vi + 1) % 6, 14, rng)))
        for vi in range(6):
            tasks.append(cocotb.start_soon(consume(bench, k, vi, 40)))
    for task in tasks:
        await task
    await bench.finish()
    bench.check_latency()
    for k in range(2):
        # Eight slots and 14 messages per VI: every ring wrapped
        assert all(bench.models[k].ctx[vi].mbx_tail >= 14 for vi in range(6))


@cocotb.test()
async def test_ring_full(dut):
    bench = Bench(dut, seed=302)
    await bench.setup(mbx_log2={vi: (1 if vi == 4 else 3) for vi in range(8)})
    launches = []
    for chan in range(3):
        launches.append(await bench.launch(0, 1, chan, mailbox_payload(f"full{chan}", 40), dst_vi=4, mailbox=True))
    await bench.h.wait_for(
        lambda: any(p.opcode == pk.NACK and p.head["nack"] == pk.N_FULL for p in bench.fabric.sent(src=1)),
        3000,
        "NACK FULL",
    )
    for chan in range(2):
        assert await bench.wait_channel(0, 1, chan) == (R.ACKED, R.ST_OK)
    await bench.read64(1, R.user_addr(4, R.MBX_TAIL))
    assert bench.models[0].chan[1][2].state == R.ONGOING
    resp = await bench.write(1, R.user_addr(4, R.MBX_HEAD), (2).to_bytes(8, "little"))
    assert resp == 0
    assert await bench.wait_channel(0, 1, 2, timeout=6000) == (R.ACKED, R.ST_OK)
    await bench.finish()
    bench.check_latency()


@cocotb.test()
async def test_behind_writes(dut):
    bench = Bench(dut, seed=303)
    await bench.setup()
    rng = random.Random(303)
    # No RDMA path in this build: each mailbox packet follows a 64-byte packetizer write
    for n in range(24):
        vi = 1 + n % 4
        for chan in (0, 2):
            await bench.ready_channel(0, vi, chan)
        # Both stores queued at once, so the two packets leave back to back
        write = cocotb.start_soon(bench.launch(0, vi, 0, rng.randbytes(64), dst_vi=2, va=write_va(2, 64 * n)))
        message = cocotb.start_soon(bench.launch(0, vi, 2, mailbox_payload(f"behind{n}", 50), dst_vi=3, mailbox=True))
        await write
        await message
        if n % 4 == 3:
            await consume(bench, 1, 3, 1, gap=10)
    await consume(bench, 1, 3, 3, gap=200)
    await bench.finish()
    bench.check_latency()
    followers = 0
    packets = bench.fabric.delivered(dst=1)
    for before, after in zip(packets, packets[1:]):
        if before.opcode == pk.WRITE and after.opcode == pk.MBX and after.delivered_head_cycle - before.delivered_tail_cycle <= 3:
            followers += 1
    bench.log.info("%d mailbox packets arrived right behind a write", followers)
    assert followers > 0


def fake_message(dst_vi, index, payload):
    return pk.as_ints(
        pk.build(
            {
                "opcode": pk.MBX,
                "dst_node": NODES[1],
                "src_node": FAKE_NODE,
                "dst_vi": dst_vi,
                "src_vi": 0,
                "pdid": PDID,
                "path": index % 4,
                "tag": pk.make_tag(index, 7),
                "inc": FAKE_INC,
            },
            payload,
        )
    )


@cocotb.test()
async def test_burst_two_senders(dut):
    bench = Bench(dut, seed=304)
    await bench.setup(mbx_log2={vi: (5 if vi == 5 else 3) for vi in range(8)})
    # A second sender injects eight back-to-back messages while node 0 launches four more
    for n in range(8):
        bench.fabric.inject(1, fake_message(5, 40 + n, mailbox_payload(f"fake{n}", 64)), delay=20 + 2 * n)
    for chan in range(4):
        await bench.launch(0, 2, chan, mailbox_payload(f"real{chan}", 64), dst_vi=5, mailbox=True)
    await bench.finish()
    bench.check_latency()
    assert bench.models[1].ctx[5].mbx_tail == 12
    acks = [p for p in bench.fabric.sent(src=1, opcode=pk.ACK) if p.head["dst_node"] == FAKE_NODE]
    assert len(acks) == 8, f"{len(acks)} ACKs to the injecting sender"


@cocotb.test()
async def test_slot_fault_out_of_order(dut):
    bench = Bench(dut, seed=305)
    await bench.setup()
    k, vi = 1, 6
    memory = bench.memory(k)
    asid = asid_of(k, vi)
    # Re-home VI 6's ring one slot before a page end: slot 0 faults, slots 1 and 2 do not
    assert await bench.write(k, R.TD_START, bytes([vi]) + bytes(7), 1) == 0
    for _ in range(100):
        status, _ = await bench.host(k).read64(R.TD_STATUS, 1)
        if not status & 1:
            break
    assert status & 2, f"teardown of VI {vi} not done, TD_STATUS {status:#x}"
    base = 0x5000_0000 - 64
    memory.map(asid, base, 64 * 8)
    line = bytearray(64)
    line[0:8] = (1 | PDID << 16 | asid << 32).to_bytes(8, "little")
    line[0x10:0x18] = (3 << 8).to_bytes(8, "little")
    line[0x18:0x20] = base.to_bytes(8, "little")
    assert await bench.write(k, R.ctx_addr(vi), bytes(line), 1) == 0
    memory.set_fault(asid, base, R.MF_PAGE, "w", cycles=1200)

    # Hold back slot 0's B response so slot 1's returns first
    original = memory._complete_write
    order = []

    def complete(req, now):
        original(req, now)
        if req.addr == base:
            req.ready_cycle = now + 80
        order.append((req.addr, req.ready_cycle))

    memory._complete_write = complete
    for chan in range(3):
        await bench.launch(0, 3, chan, mailbox_payload(f"slot{chan}", 30), dst_vi=vi, mailbox=True)
    await bench.finish(timeout=40000)
    assert bench.models[k].mbx[vi].fault_seen, "no slot write faulted"
    ring = [r for r in memory.requests if r.write and r.asid == asid and base <= r.addr < base + 64 * 8]
    for faulted in [r for r in ring if r.fault != R.MF_NONE]:
        if any(r.addr > faulted.addr and r.accept_cycle < faulted.ready_cycle for r in ring):
            cover.hit("slot write fault with later slot writes out")
    assert bench.models[k].ctx[vi].mbx_tail == 3
