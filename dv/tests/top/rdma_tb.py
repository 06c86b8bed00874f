import logging
import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from env.harness import Harness, Watchdog  # noqa: E402
from khmodel import packet as pk  # noqa: E402
from khmodel import regs as R  # noqa: E402
from khmodel.rdma import BAD_NODE, DESC_READ, DESC_WRITE, RdmaModel  # noqa: E402

NODES = (0x0A, 0x0B)
INCARNATIONS = (0x1A1, 0x2B2)
PRIV = 1
PDID = 0x55
ODD_PDID = 0x66
NUM_VI = 32
DESC_LOG2 = 5
CQ_LOG2 = 6
MBX_LOG2 = 3

# Address map of every node, one stride per VI
DATA_BASE = 0x1000_0000
DATA_STRIDE = 0x40_0000  # room for 1 MiB plus offsets, twice
DESC_BASE = 0x2000_0000
CQ_BASE = 0x2800_0000
MBX_BASE = 0x3000_0000
RING_STRIDE = 0x1_0000

# Long timeout so a loaded fabric causes no resend, short backoff for the fault cases.
# D > 2 * (W + H + M) with M up to 700 cycles, a read behind a full read queue
RDMA_GLOBALS = {
    "TIMEOUT": 8192,
    "BACKOFF_BASE": 512,
    "BACKOFF_MAX": 2,
    "RETRY_LIMIT": 4,
    "FABRIC_LAT": 200,
    "RX_HOLD": 1024,
    "DRAIN": 4000,
    "LIFETIME": 6000,
    "READ_TIMEOUT": 60000,
}


def asid_of(k, vi):
    return 0x100 * (k + 1) + vi


def data_va(vi, offset=0, half=0):
    return DATA_BASE + vi * DATA_STRIDE + half * (DATA_STRIDE // 2) + offset


class RdmaBench:
    """Two kh_nic instances, their models and the RDMA reference model."""

    def __init__(self, dut, seed=1, watchdog=200000, memory_args=None, fabric_args=None):
        self.log = logging.getLogger("cocotb.rdma")
        self.h = Harness(dut, num_nics=2, seed=seed, node_ids=NODES, memory_args=memory_args, fabric_args=fabric_args)
        self.fabric = self.h.fabric
        self.rng = random.Random(seed)
        self.model = RdmaModel(NODES, INCARNATIONS, num_vi=NUM_VI)
        self.fabric.on_send.append(self.model.on_send)
        self.fabric.on_deliver.append(lambda packet: self.model.on_deliver(packet, packet.deliver_cycles[-1]))
        for k in range(2):
            self.memory(k).on_write.append(lambda event, k=k: self.model.on_write(k, event))
        self.watchdog_cycles = watchdog
        # Per-access host logs slow the run several times over
        for k in range(2):
            logging.getLogger(f"cocotb.host{k}").setLevel(logging.WARNING)

    @property
    def cycle(self):
        return self.h.cycle

    def host(self, k):
        return self.h.host(k)

    def memory(self, k):
        return self.h.memory(k)

    def memories(self):
        return [self.memory(k) for k in range(2)]

    # SETUP

    async def setup(self, vis=range(1, 7), globals_=None, odd_vi=7, wait_quiet=False):
        """Node IDs, timers and contexts of both NICs. VI odd_vi gets another PDID."""
        await self.h.start(watchdog=self.watchdog_cycles)
        for k in range(2):
            await self.priv(k, R.global_addr("NODE_ID"), NODES[k])
            await self.priv(k, R.global_addr("INCARNATION"), INCARNATIONS[k])
            settings = dict(RDMA_GLOBALS, **(globals_ or {}))
            lifetime = settings.pop("LIFETIME")
            for name, value in settings.items():
                await self.priv(k, R.global_addr(name), value)
            for vi in vis:
                await self.enable_vi(k, vi)
            if odd_vi is not None:
                await self.enable_vi(k, odd_vi, pdid=ODD_PDID)
            await self.priv(k, R.global_addr("LIFETIME"), lifetime)
        if wait_quiet:
            for k in range(2):
                while True:
                    value, _ = await self.host(k).read64(R.global_addr("STATUS"), PRIV)
                    if not value & 1:
                        break
                    await self.h.cycles(128)

    async def priv(self, k, addr, value):
        resp = await self.host(k).write64(addr, value, PRIV)
        assert resp == 0, f"nic{k} privileged write {addr:#x} refused"

    async def enable_vi(self, k, vi, pdid=PDID, desc_log2=DESC_LOG2, cq_log2=CQ_LOG2):
        asid = asid_of(k, vi)
        memory = self.memory(k)
        desc_base = DESC_BASE + vi * RING_STRIDE
        cq_base = CQ_BASE + vi * RING_STRIDE
        mbx_base = MBX_BASE + vi * RING_STRIDE
        memory.map(asid, desc_base, 64 << desc_log2)
        memory.map(asid, cq_base, 32 << cq_log2)
        memory.map(asid, mbx_base, 64 << MBX_LOG2)
        line = bytearray(64)
        line[0:8] = (1 | pdid << 16 | asid << 32).to_bytes(8, "little")
        line[0x08:0x10] = desc_base.to_bytes(8, "little")
        line[0x10:0x18] = (desc_log2 | MBX_LOG2 << 8 | cq_log2 << 16).to_bytes(8, "little")
        line[0x18:0x20] = mbx_base.to_bytes(8, "little")
        line[0x20:0x28] = cq_base.to_bytes(8, "little")
        resp = await self.host(k).write(R.ctx_addr(vi), bytes(line), PRIV)
        assert resp == 0, f"nic{k} context write of VI {vi} refused"
        self.model.add_vi(k, vi, True, pdid, asid, desc_base, desc_log2, cq_base, cq_log2)

    def fill(self, k, vi, va, size):
        """Map a buffer and fill it with random bytes."""
        self.memory(k).write(asid_of(k, vi), va, self.rng.randbytes(size))

    # POSTING

    def post(self, k, vi, opcode, length, local_va, remote_va, remote_vi, remote_node=None, cookie=None, fill=True):
        """Write a descriptor into the ring and the model. The doorbell is rung separately."""
        remote = 1 - k
        remote_node = NODES[remote] if remote_node is None else remote_node
        if fill and length:
            if opcode == DESC_WRITE:
                self.fill(k, vi, local_va, length)
                self.memory(remote).map(asid_of(remote, remote_vi), remote_va, length)
            elif opcode == DESC_READ:
                self.fill(remote, remote_vi, remote_va, length)
                self.memory(k).map(asid_of(k, vi), local_va, length)
        cookie = self.rng.getrandbits(64) if cookie is None else cookie
        op, address, raw = self.model.post(
            k, vi, opcode, length, local_va, remote_va, remote_node, remote_vi, cookie, self.memories()
        )
        self.memory(k).write(asid_of(k, vi), address, raw)
        return op

    async def ring(self, k, vi):
        tail = self.model.vis[(k, vi)].db_tail
        resp = await self.host(k).write64(R.user_addr(vi, R.DB_TAIL), tail)
        assert resp == 0, f"nic{k} DB_TAIL write of VI {vi} refused"

    async def ring_all(self):
        for (k, vi), ctx in self.model.vis.items():
            if ctx.db_tail:
                await self.ring(k, vi)

    # COMPLETION

    async def consume(self, k, vi):
        """Software on node k: read CQ_TAIL, check the new records, hand them back through CQ_HEAD."""
        ctx = self.model.vis[(k, vi)]
        tail, resp = await self.host(k).read64(R.user_addr(vi, R.CQ_TAIL))
        assert resp == 0
        if (tail - ctx.cq_tail) & 0xFFFF_FFFF > 1 << ctx.cq_log2:
            self.model.error(f"nic{k} VI {vi}: CQ_TAIL {tail} with {ctx.cq_tail} records seen")
            return
        self.model.check_records(ctx, self.memory(k), tail)
        if tail != ctx.cq_head:
            resp = await self.host(k).write64(R.user_addr(vi, R.CQ_HEAD), tail)
            assert resp == 0, f"nic{k} CQ_HEAD write of VI {vi} refused"
            ctx.cq_head = tail

    async def wait_done(self, timeout=100000, poll=200):
        """Poll every VI with posted work until each descriptor has its record and CQ_TAIL passed it."""
        deadline = self.cycle + timeout
        busy = {key for key, ctx in self.model.vis.items() if ctx.db_tail}
        while True:
            for k, vi in sorted(busy):
                ctx = self.model.vis[(k, vi)]
                if ctx.cq_tail != ctx.db_tail:
                    await self.consume(k, vi)
            self.raise_errors()
            waiting = [key for key in busy if self.model.vis[key].cq_tail != self.model.vis[key].db_tail]
            if not waiting:
                break
            if self.cycle > deadline:
                for packet in self.fabric.packets[-40:]:
                    self.log.info("fabric: %s at %s", packet, packet.head_cycle)
                left = [str(op) for op in self.model.pending()][:10]
                raise Watchdog(f"RDMA not done by cycle {self.cycle}: " + "; ".join(left))
            await self.h.cycles(poll)

    async def finish(self, timeout=100000):
        await self.wait_done(timeout)
        await self.h.cycles(200)
        for (k, vi), ctx in self.model.vis.items():
            if not ctx.enabled:
                continue
            head, _ = await self.host(k).read64(R.user_addr(vi, R.DB_HEAD))
            tail, _ = await self.host(k).read64(R.user_addr(vi, R.CQ_TAIL))
            assert head == ctx.db_tail, f"nic{k} VI {vi}: DB_HEAD {head}, {ctx.db_tail} posted"
            assert tail == ctx.cq_tail, f"nic{k} VI {vi}: CQ_TAIL {tail}, model {ctx.cq_tail}"
        self.model.final_checks(self.memories())
        self.raise_errors()
        self.h.check()
        await self.h.check_ecc_quiet()

    def raise_errors(self):
        assert not self.model.errors, "\n".join(self.model.errors[:30])

    def packets(self, src=None, opcode=None, after=None):
        return self.fabric.sent(src=src, opcode=opcode, after=after)


OFFSETS = (0x0, 0x10, 0x30, 0x200, 0x3C0)
SMALL_SIZES = (1, 63, 64, 65, 1000, 1024, 1025, 4096)


def size_cases(rng, sizes, per_size=3):
    """(size, local offset, remote offset) with the offsets drawn from every pair in turn."""
    pairs = [(a, b) for a in OFFSETS for b in OFFSETS]
    rng.shuffle(pairs)
    cases = []
    for n, size in enumerate(sizes):
        for m in range(per_size):
            local, remote = pairs[(n * per_size + m) % len(pairs)]
            cases.append((size, local, remote))
    return cases


async def post_cases(bench, k, opcode, cases, vis=range(1, 7)):
    vis = list(vis)
    ops = []
    slots = {}
    for n, (size, local, remote) in enumerate(cases):
        vi = vis[n % len(vis)]
        remote_vi = vis[(n + 1) % len(vis)]
        # Each op gets its own buffer pair, so memory checks are exact
        slot = slots.get((vi, remote_vi), 0)
        slots[(vi, remote_vi)] = slot + 1
        local_va = data_va(vi, 0x40000 * slot + local)
        remote_va = data_va(remote_vi, 0x40000 * (slot + 8 * vi) + remote, half=1)
        ops.append(bench.post(k, vi, opcode, size, local_va, remote_va, remote_vi))
    await bench.ring_all()
    return ops


# TESTS


@cocotb.test()
async def test_write_sizes(dut):
    bench = RdmaBench(dut, seed=401)
    await bench.setup()
    cases = size_cases(random.Random(401), SMALL_SIZES)
    cases += [(65536, 0x0, 0x10), (65536, 0x3C0, 0x30), (200 * 1024, 0x30, 0x200)]
    await post_cases(bench, 0, DESC_WRITE, cases)
    await bench.finish()
    writes = bench.packets(src=0, opcode=pk.WRITE)
    bench.log.info("%d WRITE packets for %d descriptors", len(writes), len(cases))


@cocotb.test()
async def test_read_sizes(dut):
    bench = RdmaBench(dut, seed=402)
    await bench.setup()
    cases = size_cases(random.Random(402), SMALL_SIZES)
    # Chunks at unaligned local offsets, with the remote offsets 0x10 and 0x30
    cases += [(65536, 0x200, 0x10), (65536, 0x3C0, 0x30), (200 * 1024, 0x200, 0x30), (200 * 1024, 0x3C0, 0x10)]
    await post_cases(bench, 0, DESC_READ, cases)
    await bench.finish(timeout=150000)
    requests = bench.packets(src=0, opcode=pk.READ_REQ)
    responses = bench.packets(src=1, opcode=pk.READ_RESP)
    bench.log.info("%d READ_REQ and %d READ_RESP for %d descriptors", len(requests), len(responses), len(cases))


# Memory stalls on every channel, and paths of different delay so packets pass each other
STALLS = {"aw_stall": 0.2, "w_stall": 0.15, "ar_stall": 0.2, "r_gap": 0.1}

def shuffle_paths(bench):
    for path in range(4):
        bench.fabric.path_delay[path] = 6 * path
        bench.fabric.path_jitter[path] = 5


@cocotb.test()
async def test_both_ways_many_vis(dut):
    bench = RdmaBench(dut, seed=403, memory_args=STALLS)
    shuffle_paths(bench)
    await bench.setup()
    rng = random.Random(403)
    for k in range(2):
        for n in range(12):
            vi = 1 + n % 6
            remote_vi = 1 + (n + 2 + k) % 6
            opcode = DESC_WRITE if (n + k) % 2 else DESC_READ
            size = rng.choice((1, 65, 1000, 1025, 4096, 9000))
            local_va = data_va(vi, 0x20000 * n + rng.choice(OFFSETS), half=k)
            remote_va = data_va(remote_vi, 0x20000 * (n + 12 * (k + 1)) + rng.choice(OFFSETS), half=1 - k)
            bench.post(k, vi, opcode, size, local_va, remote_va, remote_vi)
    await bench.ring_all()
    await bench.finish()


@cocotb.test()
async def test_one_mib(dut):
    bench = RdmaBench(dut, seed=404, watchdog=300000)
    await bench.setup()
    # A 1 MiB WRITE one way while a 1 MiB READ pulls data the other way
    size = 1 << 20
    bench.post(0, 1, DESC_WRITE, size, data_va(1, 0x30), data_va(2, 0x200, half=1), 2)
    bench.post(0, 3, DESC_READ, size, data_va(3, 0x3C0), data_va(4, 0x10, half=1), 4)
    await bench.ring_all()
    await bench.finish(timeout=250000)


@cocotb.test()
async def test_overlap(dut):
    bench = RdmaBench(dut, seed=405, memory_args=STALLS)
    shuffle_paths(bench)
    await bench.setup()
    # Writes from three VIs of node 0 and reads by node 1 itself land on one window of node 1, VI 2
    window = data_va(2, 0, half=1)
    bench.memory(1).map(asid_of(1, 2), window, 0x3000)
    for n in range(6):
        vi = 1 + n % 3
        bench.post(0, vi, DESC_WRITE, 2000 + 97 * n, data_va(vi, 0x10000 * n + 0x30), window + 0x150 * n, 2)
    for n in range(4):
        bench.post(1, 2, DESC_READ, 1500 + 50 * n, window + 0x200 + 0x100 * n, data_va(5, 0x10000 * n + 0x10), 5)
    await bench.ring_all()
    await bench.finish()


@cocotb.test()
async def test_zero_and_bad(dut):
    bench = RdmaBench(dut, seed=406)
    await bench.setup()
    start = bench.cycle
    ops = [
        bench.post(0, 1, DESC_WRITE, 0, data_va(1), data_va(2, half=1), 2),
        bench.post(0, 1, DESC_READ, 0, data_va(1), data_va(2, half=1), 2),
        bench.post(0, 2, 3, 100, data_va(2), data_va(3, half=1), 3),
        bench.post(0, 2, DESC_WRITE, 100, data_va(2), data_va(3, half=1), NUM_VI),
        bench.post(0, 2, DESC_READ, 100, data_va(2), data_va(3, half=1), 0xFF),
        bench.post(0, 3, DESC_WRITE, 100, data_va(3), data_va(3, half=1), 3, remote_node=BAD_NODE),
        bench.post(0, 3, DESC_READ, 100, data_va(3), data_va(3, half=1), 3, remote_node=BAD_NODE),
    ]
    await bench.ring_all()
    await bench.finish(timeout=20000)
    sent = [p for p in bench.packets(src=0, after=start)]
    assert not sent, f"{len(sent)} packets sent for zero-length and bad descriptors: {sent[0]}"
    for op in ops:
        bench.log.info("%s: record %s", op, op.record)


@cocotb.test()
async def test_cq_wrap(dut):
    bench = RdmaBench(dut, seed=407)
    await bench.setup(vis=range(1, 3))
    await bench.h.cycles(10)
    # VI 8 gets a four-record CQ, so ten descriptors take the ring round twice and more
    await bench.enable_vi(0, 8, cq_log2=2)
    await bench.enable_vi(1, 8)
    for n in range(10):
        size = (0, 64, 700, 3000)[n % 4]
        opcode = DESC_WRITE if n % 3 else DESC_READ
        bench.post(0, 8, opcode, size, data_va(8, 0x8000 * n + 0x10), data_va(8, 0x8000 * n, half=1), 8)
    await bench.ring(0, 8)
    await bench.finish()


# FAULTS AND PROTECTION

# READ_TIMEOUT stays above the owner's worst retry time of RETRY_LIMIT timeouts
SHORT_READ = {"TIMEOUT": 2048, "READ_TIMEOUT": 12000}
PROMPT_CYCLES = 2000


async def nacks_seen(bench, src, code, count, timeout):
    await bench.h.wait_for(
        lambda: sum(p.head["nack"] == code for p in bench.packets(src=src, opcode=pk.NACK)) >= count,
        timeout,
        f"{count} NACK code {code} from port {src}",
    )


@cocotb.test()
async def test_remote_fault_transient(dut):
    bench = RdmaBench(dut, seed=408)
    await bench.setup()
    # The second destination page faults until two NACK FAULTs have gone back
    remote_va = data_va(2, 0x3C0, half=1)
    op = bench.post(0, 1, DESC_WRITE, 6000, data_va(1, 0x10), remote_va, 2)
    page = (remote_va + 0x1000) & ~0xFFF
    bench.memory(1).set_fault(asid_of(1, 2), page, R.MF_PAGE, "w")
    await bench.ring_all()
    await nacks_seen(bench, 1, pk.N_FAULT, 2, 20000)
    bench.memory(1).clear_fault(asid_of(1, 2), page)
    await bench.finish()
    resent = [p for p in bench.packets(src=0, opcode=pk.WRITE) if p.head["tag_attempt"] > 0]
    assert resent, "no WRITE packet was sent again"
    assert op.record["status"] == R.ST_OK


@cocotb.test()
async def test_remote_fault_permanent(dut):
    bench = RdmaBench(dut, seed=409)
    await bench.setup()
    remote_va = data_va(2, 0x200, half=1)
    op = bench.post(0, 1, DESC_WRITE, 8192, data_va(1, 0x30), remote_va, 2)
    bench.model.expect_status(op, R.ST_FAULT)
    page = (remote_va + 0x1000) & ~0xFFF
    bench.memory(1).set_fault(asid_of(1, 2), page, R.MF_PAGE, "w")
    # A sibling on another VI finishes normally meanwhile
    bench.post(0, 3, DESC_WRITE, 3000, data_va(3, 0x10), data_va(4, 0x10, half=1), 4)
    await bench.ring_all()
    await bench.finish(timeout=60000)
    attempts = {p.head["tag_attempt"] for p in bench.packets(src=0, opcode=pk.WRITE) if p.head["va"] >= page}
    assert max(attempts) == RDMA_GLOBALS["RETRY_LIMIT"] - 1, f"attempts seen {sorted(attempts)}"


@cocotb.test()
async def test_pdid_mismatch(dut):
    bench = RdmaBench(dut, seed=410)
    await bench.setup(globals_=SHORT_READ)
    # VI 7 of node 1 has another PDID: a WRITE and a READ to it end with PROT
    write = bench.post(0, 1, DESC_WRITE, 2500, data_va(1, 0x10), data_va(7, 0x30, half=1), 7)
    read = bench.post(0, 2, DESC_READ, 2500, data_va(2, 0x10), data_va(7, 0x10030, half=1), 7)
    await bench.ring_all()
    await bench.finish()
    assert write.record["status"] == R.ST_PROT and read.record["status"] == R.ST_PROT
    assert not bench.packets(src=1, opcode=pk.READ_RESP), "data served to a VI of another PDID"
    check_prompt(bench, read)


@cocotb.test()
async def test_read_owner_disabled(dut):
    bench = RdmaBench(dut, seed=411)
    await bench.setup(globals_=SHORT_READ)
    # Node 1 VI 9 was never enabled, so the owner refuses the READ_REQ
    bench.model.add_vi(1, 9, False, PDID, asid_of(1, 9))
    read = bench.post(0, 1, DESC_READ, 3000, data_va(1, 0x200), data_va(9, 0, half=1), 9)
    await bench.ring_all()
    await bench.finish()
    assert read.record["status"] == R.ST_PROT
    check_prompt(bench, read)


def check_prompt(bench, op):
    """NACK PROT fails the READ_REQ at once, so the record must not wait for READ_TIMEOUT."""
    nacks = [p for p in bench.fabric.delivered(dst=0, opcode=pk.NACK) if p.head["nack"] == pk.N_PROT]
    assert nacks, "no NACK PROT reached the initiator"
    late = op.record_aw - nacks[-1].delivered_tail_cycle
    bench.log.info("%s: CQ record %d cycles after the NACK PROT", op, late)
    limit = SHORT_READ["READ_TIMEOUT"]
    assert late < PROMPT_CYCLES, f"{op}: CQ record {late} cycles after the NACK PROT, READ_TIMEOUT {limit}"
