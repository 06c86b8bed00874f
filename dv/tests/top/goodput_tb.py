import cocotb
from env.report import figure as record_figure
from rdma_tb import MBX_BASE, MBX_LOG2, NODES, PDID, RING_STRIDE, RdmaBench, asid_of, data_va

from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_WRITE

MEMORY_LATENCY = 200
CREDIT_ROUND_TRIP = 24
GOODPUT_MIN = 0.85
RX_LATENCY_MAX = 10
WRITE_BYTES = 65536
WRITES_PER_NODE = 8
FAKE_NODE = 0x0C  # a sender with no port, whose answers go nowhere
FAKE_INC = 0x3C3


def goodput(bench, src):
    """Payload flits of src's WRITE packets over the cycles from the first head flit to the last flit."""
    packets = [p for p in bench.packets(src=src, opcode=pk.WRITE) if p.fate == "delivered"]
    beats = sum(len(p.flits) - 1 for p in packets)
    first = min(p.head_cycle for p in packets)
    last = max(p.send_cycles[-1] for p in packets)
    return beats, last - first + 1


def post_stream(bench, k):
    for n in range(WRITES_PER_NODE):
        vi = 1 + n % 2
        remote_vi = 3 + n % 2
        local_va = data_va(vi, WRITE_BYTES * n)
        remote_va = data_va(remote_vi, WRITE_BYTES * n, half=1)
        bench.post(k, vi, DESC_WRITE, WRITE_BYTES, local_va, remote_va, remote_vi)


def clean_bench(dut, seed):
    return RdmaBench(
        dut,
        seed=seed,
        memory_args={"read_latency": MEMORY_LATENCY},
        fabric_args={"round_trip": CREDIT_ROUND_TRIP},
    )


@cocotb.test()
async def test_goodput_one_way(dut):
    bench = clean_bench(dut, 501)
    await bench.setup(vis=range(1, 5))
    post_stream(bench, 0)
    await bench.ring_all()
    await bench.finish()
    beats, cycles = goodput(bench, 0)
    figure = beats / cycles
    record_figure(
        bench.log,
        "GOODPUT one way, %d x 64 KiB WRITE nic0 to nic1: %.1f%% (%d payload beats in %d cycles)"
        % (WRITES_PER_NODE, 100 * figure, beats, cycles),
    )
    assert figure >= GOODPUT_MIN, f"goodput {100 * figure:.1f}% below {100 * GOODPUT_MIN:.0f}%"


@cocotb.test()
async def test_goodput_both_ways(dut):
    bench = clean_bench(dut, 502)
    await bench.setup(vis=range(1, 5))
    for k in range(2):
        post_stream(bench, k)
    await bench.ring_all()
    await bench.finish()
    for k in range(2):
        beats, cycles = goodput(bench, k)
        record_figure(
            bench.log,
            "GOODPUT both ways, %d x 64 KiB WRITE each way, nic%d to nic%d: %.1f%% (%d payload beats in %d cycles)"
            % (WRITES_PER_NODE, k, 1 - k, 100 * beats / cycles, beats, cycles),
        )


# RX LATENCY


def ring_of(vi):
    return MBX_BASE + vi * RING_STRIDE


def fake_packet(opcode, dst_vi, index, payload, va=0):
    fields = {
        "opcode": opcode,
        "dst_node": NODES[1],
        "src_node": FAKE_NODE,
        "dst_vi": dst_vi,
        "src_vi": 0,
        "pdid": PDID,
        "path": index % 4,
        "tag": pk.make_tag(index, 9),
        "va": va,
        "inc": FAKE_INC,
    }
    return pk.as_ints(pk.build(fields, payload))


def slot_latencies(bench, vi, messages):
    """Last flit of each mailbox packet on i_rx to the AWVALID of its slot write, in accept order."""
    ring = ring_of(vi)
    size = 64 << MBX_LOG2
    slots = [
        r for r in bench.memory(1).requests if r.write and r.asid == asid_of(1, vi) and ring <= r.addr < ring + size
    ]
    packets = [p for p in bench.fabric.delivered(dst=1, opcode=pk.MBX) if p.head["dst_vi"] == vi]
    assert len(packets) == messages and len(slots) == messages, f"{len(packets)} packets, {len(slots)} slot writes"
    out = []
    for packet, slot in zip(packets, slots):
        out.append(slot.valid_cycle - packet.delivered_tail_cycle)
    return packets, out


def check_slots(bench, vi, payloads):
    ring = ring_of(vi)
    for position, payload in enumerate(payloads):
        seen = bench.memory(1).read(asid_of(1, vi), ring + 64 * position, 64)
        assert seen == payload + bytes(64 - len(payload)), f"slot {position} of VI {vi}: {seen.hex()}"


@cocotb.test()
async def test_rx_latency(dut):
    bench = clean_bench(dut, 503)
    await bench.setup(vis=range(1, 5), wait_quiet=True)
    for vi in (3, 4):
        bench.model.allow(1, asid_of(1, vi), ring_of(vi), 64 << MBX_LOG2)

    # Injected: each mailbox packet arrives on the cycle after the last flit of a 1 KiB WRITE
    payloads = []
    for n in range(4):
        va = data_va(2, 0x400 * n, half=1)
        data = bench.rng.randbytes(1024)
        bench.memory(1).map(asid_of(1, 2), va, 1024)
        bench.model.expect_data(1, asid_of(1, 2), va, data)
        payloads.append(bench.rng.randbytes(48))
        start = 20 + 60 * n
        bench.fabric.inject(1, fake_packet(pk.WRITE, 2, 2 * n, data, va), delay=start)
        bench.fabric.inject(1, fake_packet(pk.MBX, 3, 2 * n + 1, payloads[-1]), delay=start + 17)
    await bench.h.cycles(600)
    injected, latencies = slot_latencies(bench, 3, 4)
    writes = [p for p in bench.fabric.delivered(dst=1, opcode=pk.WRITE) if p.src is None]
    for write, message in zip(writes, injected):
        assert message.delivered_head_cycle == write.delivered_tail_cycle + 1, "mailbox packet not right behind"
    check_slots(bench, 3, payloads)

    # Real traffic: node 0 launches a mailbox message as its own 1 KiB WRITE starts to leave
    real = []
    for n in range(4):
        bench.post(0, 1, DESC_WRITE, 1024, data_va(1, 0x1000 * n), data_va(2, 0x10000 + 0x400 * n, half=1), 2)
        start = bench.cycle
        await bench.ring(0, 1)
        await bench.h.wait_for(lambda: bench.fabric.first_tx_head(0, start, pk.WRITE) is not None, 3000, "WRITE head")
        await bench.h.cycles(n)
        real.append(bench.rng.randbytes(40))
        line = real[-1] + bytes(24)
        command = (0).to_bytes(8, "little") + R.launch_word(NODES[1], 4, len(real[-1]), True).to_bytes(4, "little")
        resp = await bench.host(0).write(R.chan_addr(1, n % 4, R.CH_PAYLOAD), line + command)
        assert resp == 0
        await bench.h.cycles(400)
    await bench.finish()
    _, own = slot_latencies(bench, 4, 4)
    check_slots(bench, 4, real)

    worst = max(latencies + own)
    record_figure(
        bench.log,
        "RXLAT mailbox packet behind a 1 KiB WRITE: worst %d cycles (target %d), injected %s, node 0 %s"
        % (worst, RX_LATENCY_MAX, latencies, own),
    )
    assert worst <= RX_LATENCY_MAX, f"RX latency {worst} cycles"
