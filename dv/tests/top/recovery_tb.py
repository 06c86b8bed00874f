import random
from dataclasses import dataclass

import cocotb
from env.report import figure as record_figure
from cocotb.triggers import Lock
from rdma_tb import (
    DATA_BASE,
    DESC_BASE,
    MBX_BASE,
    MBX_LOG2,
    NODES,
    OFFSETS,
    PRIV,
    RING_STRIDE,
    RdmaBench,
    asid_of,
    data_va,
)

from env.harness import Watchdog
from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_READ, DESC_WRITE

SLVERR = 2
KIB64 = 1 << 16
OP_SPACING = 0x20000  # one 64 KiB buffer and its offset per op
TRACKED = (pk.WRITE, pk.MBX, pk.READ_REQ, pk.READ_RESP)
NUM_TRACK = 128
NUM_PATH = 4

# Small build: TIMEOUT and BACKOFF_BASE at least 2 * NUM_TRACK, L > W + H, D > W + H + M.
# W covers the fabric delay plus a full ingress queue, M a write behind 32 others.
RECOVERY_GLOBALS = {
    "TIMEOUT": 1024,
    "BACKOFF_BASE": 512,
    "BACKOFF_MAX": 2,
    "RETRY_LIMIT": 8,
    "FABRIC_LAT": 400,
    "RX_HOLD": 512,
    "DRAIN": 1536,
    "LIFETIME": 16384,
    "READ_TIMEOUT": 40000,
    "PATH_FAIL_CNT": 4,
    "PATH_HOLDDOWN": (1 << 24) - 1,  # no probe of a failed path within a test
}
# Every test of this bench that keeps its memory times sets a DRAIN within 2 * (W + H + M) for M up to
# 620 cycles
RULE_GLOBALS = {"DRAIN": 3072}
assert RECOVERY_GLOBALS["TIMEOUT"] >= 2 * NUM_TRACK and RECOVERY_GLOBALS["BACKOFF_BASE"] >= 2 * NUM_TRACK
assert RECOVERY_GLOBALS["LIFETIME"] > RECOVERY_GLOBALS["FABRIC_LAT"] + RECOVERY_GLOBALS["RX_HOLD"]

LOSS = 0.01
CORRUPT = 0.001
PAGE_FAULT = 0.005
FAULT_CYCLES = 1000
GOODPUT_RATIO_MIN = 0.60


def mbx_ring(vi):
    return MBX_BASE + vi * RING_STRIDE


def receive_page(asid, va):
    """Data buffers and mailbox rings take receive faults. Descriptor and CQ rings do not."""
    return DATA_BASE <= va < DESC_BASE or MBX_BASE <= va < MBX_BASE + 32 * RING_STRIDE


def tag_key(head):
    return head["tag_index"], head["tag_gen"]


# BENCH


class RecoveryBench(RdmaBench):
    """RdmaBench with mailbox traffic, packet bookkeeping and a lossy fabric."""

    def __init__(self, dut, seed, watchdog=300000, **kwargs):
        super().__init__(dut, seed=seed, watchdog=watchdog, **kwargs)
        self.fabric.on_send.append(self._note_request)
        self.requests = {}  # (port, index, gen) -> list of packets, every copy
        self.cursor = {}
        self.mailboxes = Mailboxes(self)

    def _note_request(self, packet):
        if packet.src is not None and packet.opcode in TRACKED:
            self.requests.setdefault((packet.src,) + tag_key(packet.head), []).append(packet)

    # SETUP

    async def setup(self, vis=range(1, 7), globals_=None, odd_vi=None, wait_quiet=True):
        settings = dict(RECOVERY_GLOBALS, **(globals_ or {}))
        await super().setup(vis=vis, globals_=settings, odd_vi=odd_vi, wait_quiet=wait_quiet)
        self.settings = settings
        for k in range(2):
            for vi in vis:
                self.model.allow(k, asid_of(k, vi), mbx_ring(vi), 64 << MBX_LOG2)

    async def read_global(self, k, name):
        value, resp = await self.host(k).read64(R.global_addr(name), PRIV)
        assert resp == 0
        return value

    async def counters(self, k, names):
        out = {}
        for name in names:
            value, resp = await self.host(k).read64(R.counter_addr(name), PRIV)
            assert resp == 0
            out[name] = value & 0xFFFF_FFFF
        return out

    # RDMA WORK

    def buffer(self, k, vi, half, offset):
        key = (k, vi, half)
        slot = self.cursor.get(key, 0)
        self.cursor[key] = slot + 1
        return data_va(vi, OP_SPACING * slot + offset, half=half)

    def post_pair(self, k, vi, remote_vi, opcode, length, rng):
        """One op with buffers of its own: local in half 0 of node k, remote in half 1 of the other node."""
        local = self.buffer(k, vi, 0, rng.choice(OFFSETS))
        remote = self.buffer(1 - k, remote_vi, 1, rng.choice(OFFSETS))
        return self.post(k, vi, opcode, length, local, remote, remote_vi)

    async def wait_ops(self, ops, timeout, poll=200):
        """Consume CQ records of the VIs of ops until every op has its record."""
        deadline = self.cycle + timeout
        keys = sorted({(op.node, op.vi) for op in ops})
        while True:
            for k, vi in keys:
                await self.consume(k, vi)
            self.raise_errors()
            contexts = [self.model.vis[key] for key in keys]
            if all(op.record is not None for op in ops) and all(c.cq_tail == c.db_tail for c in contexts):
                break
            if self.cycle > deadline:
                left = [str(op) for op in ops if op.record is None][:8]
                raise Watchdog(f"ops not done by cycle {self.cycle}: " + "; ".join(left))
            await self.h.cycles(poll)

    async def wait_done(self, timeout=100000, poll=200):
        """Every op of an enabled VI has its record. A torn-down VI is left to its test."""
        ops = [op for op in self.model.ops if self.model.vis[(op.node, op.vi)].enabled]
        await self.wait_ops(ops, timeout, poll)

    def answers_to(self, port, key):
        """Answers delivered to port for its tag key (index, gen)."""
        return [
            p
            for p in self.fabric.delivered(dst=port)
            if p.opcode in (pk.ACK, pk.NACK) and tag_key(p.head) == key and p.crc_ok is not False and not p.corrupted
        ]

    def answered(self, port, packet):
        """True when an answer to this very copy (same attempt) reached port."""
        return any(a.head["tag"] == packet.head["tag"] for a in self.answers_to(port, tag_key(packet.head)))

    def packets_of(self, op):
        """Request copies whose payload or request belongs to op, from the initiator."""
        out = []
        for (port, index, gen), copies in self.requests.items():
            if self.model.tags.get((port, index, gen)) is op:
                out.append(((port, index, gen), copies))
        return out


# MAILBOX TRAFFIC


@dataclass(eq=False)
class Message:
    node: int
    vi: int
    chan: int
    dst_vi: int
    payload: bytes
    count: int  # channel launch count of this launch
    state: int = None
    code: int = None
    final_cycle: int = None

    @property
    def slot(self):
        return self.payload + bytes(64 - len(self.payload))

    def __str__(self):
        return f"nic{self.node} VI {self.vi} chan {self.chan} -> VI {self.dst_vi} {self.payload[:16]!r}"


class Mailboxes:
    """Packetizer mailbox messages between the nodes, with software consuming every ring."""

    def __init__(self, bench):
        self.bench = bench
        self.messages = []
        self.counts = {}  # (k, vi, chan) -> launch count
        self.last = {}  # (k, vi, chan) -> Message
        self.entries = {}  # (k, vi) -> slot contents published, in ring order
        self.heads = {}
        self.locks = {}
        self.frozen = set()  # rings whose software stopped, such as a torn-down VI
        self.running = True
        self.serial = 0

    def host(self, k):
        return self.bench.host(k)

    async def status(self, k, vi, chan, prot=0):
        value, resp = await self.host(k).read64(R.chan_addr(vi, chan, R.CH_STATUS), prot)
        assert resp == 0, f"nic{k} CH_STATUS {vi}.{chan} refused"
        return value & 7, (value >> 8) & 0xFF, value >> 16

    async def settle(self, message, timeout=60000, poll=64):
        """Poll the channel until this launch has left ONGOING."""
        deadline = self.bench.cycle + timeout
        while message.state is None:
            state, code, count = await self.status(message.node, message.vi, message.chan)
            if count == message.count and state != R.ONGOING:
                message.state, message.code, message.final_cycle = state, code, self.bench.cycle
                break
            assert count == message.count, f"{message}: launch count {count}, expected {message.count}"
            if self.bench.cycle > deadline:
                raise Watchdog(f"{message} still ONGOING at cycle {self.bench.cycle}")
            await self.bench.h.cycles(poll)
        return message

    async def send(self, k, vi, chan, dst_vi, size=None, rng=None):
        """Launch one message with a unique payload once the channel's last launch has finished."""
        previous = self.last.get((k, vi, chan))
        if previous is not None:
            await self.settle(previous)
        self.serial += 1
        text = f"m{self.serial}:n{k}v{vi}c{chan}:".encode()
        size = size or (rng.randint(len(text), 64) if rng else 48)
        payload = (text * (64 // len(text) + 1))[:size]
        count = (self.counts.get((k, vi, chan), 0) + 1) & 0xFFFF
        self.counts[(k, vi, chan)] = count
        message = Message(k, vi, chan, dst_vi, payload, count)
        line = payload + bytes(64 - len(payload))
        command = (0).to_bytes(8, "little") + R.launch_word(NODES[1 - k], dst_vi, size, True).to_bytes(4, "little")
        resp = await self.host(k).write(R.chan_addr(vi, chan, R.CH_PAYLOAD), line + command)
        assert resp == 0, f"{message}: launch store refused"
        self.messages.append(message)
        self.last[(k, vi, chan)] = message
        return message

    async def sender(self, k, vi, dst_vi, count, rng, gap=(0, 60)):
        for n in range(count):
            await self.send(k, vi, n % 4, dst_vi, rng=rng)
            await self.bench.h.cycles(rng.randint(*gap))

    async def drain(self, k, vi, prot=0):
        """Read MBX_TAIL, take the new slots from memory, hand them back through MBX_HEAD."""
        lock = self.locks.setdefault((k, vi), Lock())
        async with lock:
            await self._drain(k, vi, prot)

    async def _drain(self, k, vi, prot):
        head = self.heads.get((k, vi), 0)
        tail, resp = await self.host(k).read64(R.user_addr(vi, R.MBX_TAIL), prot)
        assert resp == 0, f"nic{k} MBX_TAIL of VI {vi} refused"
        size = 1 << MBX_LOG2
        assert (tail - head) & 0xFFFF_FFFF <= size, f"nic{k} VI {vi}: MBX_TAIL {tail} with head {head}"
        entries = self.entries.setdefault((k, vi), [])
        while head != tail:
            va = mbx_ring(vi) + (head % size) * 64
            entries.append(self.bench.memory(k).read(asid_of(k, vi), va, 64))
            head = (head + 1) & 0xFFFF_FFFF
        if head != self.heads.get((k, vi), 0):
            resp = await self.host(k).write64(R.user_addr(vi, R.MBX_HEAD), head, prot)
            assert resp == 0, f"nic{k} MBX_HEAD of VI {vi} refused"
            self.heads[(k, vi)] = head

    async def consumer(self, k, vi, gap=150):
        while self.running:
            if (k, vi) not in self.frozen:
                await self.drain(k, vi)
            await self.bench.h.cycles(gap)

    def start_consumers(self, vis):
        for k in range(2):
            for vi in vis:
                cocotb.start_soon(self.consumer(k, vi))

    async def finish(self, messages=None, timeout=60000):
        """Wait for every message's final state, then take the last slots of every ring."""
        for message in messages if messages is not None else self.messages:
            await self.settle(message, timeout)
        await self.bench.h.cycles(300)
        for k, vi in list(self.entries) + [(m.node ^ 1, m.dst_vi) for m in self.messages]:
            await self.drain(k, vi, prot=PRIV)

    def deliveries(self, message):
        return self.entries.get((message.node ^ 1, message.dst_vi), []).count(message.slot)

    def check(self, messages=None, allowed=((R.ACKED, R.ST_OK),)):
        """Final states from allowed; each message in its ring once when ACKED, at most once otherwise."""
        problems = []
        known = {(m.node ^ 1, m.dst_vi, m.slot) for m in self.messages}
        for (k, vi), entries in self.entries.items():
            for entry in entries:
                if (k, vi, entry) not in known:
                    problems.append(f"nic{k} VI {vi}: slot {entry[:24]!r} of no message")
        for message in messages if messages is not None else self.messages:
            times = self.deliveries(message)
            final = (message.state, message.code)
            if final not in allowed:
                problems.append(f"{message}: final {R.STATE_NAMES[message.state]} code {message.code}")
            if message.state == R.ACKED and times != 1:
                problems.append(f"{message}: ACKED and in its ring {times} times")
            elif message.state == R.TIMEOUT and times > 1:
                problems.append(f"{message}: TIMEOUT and in its ring {times} times")
            elif message.state == R.NACKED and times:
                problems.append(f"{message}: NACKED code {message.code} and in its ring {times} times")
        assert not problems, "\n".join(problems[:20])


# WORKLOAD


async def workload(bench, rng, writes, reads, vis, mailbox_vis, messages, gap=(0, 60)):
    """RDMA WRITEs and READs of 64 KiB from VIs of both nodes, and mailbox messages, all started now."""
    ops = []
    for k in range(2):
        for n in range(writes + reads):
            vi = vis[n % len(vis)]
            opcode = DESC_WRITE if n < writes else DESC_READ
            ops.append(bench.post_pair(k, vi, vi, opcode, KIB64, rng))
    start = bench.cycle
    await bench.ring_all()
    senders = [
        cocotb.start_soon(bench.mailboxes.sender(k, vi, vi, messages, rng, gap)) for k in range(2) for vi in mailbox_vis
    ]
    return ops, senders, start


def goodput(ops, start):
    """RDMA payload beats per cycle and port, from the doorbells to the last CQ record."""
    payload = sum(op.length for op in ops if op.record is not None and op.record["status"] == R.ST_OK)
    end = max(op.record_cycle for op in ops)
    return payload / 64 / (end - start) / 2, end - start


# SPLIT OF THE LOSSY RUN'S EXTRA CYCLES

SPLIT_ROWS = (
    ("timeout", "timeouts after lost copies"),
    ("failing path", "timeouts after copies lost on the failing path before it failed"),
    ("backoff", "NACK round trips and backoffs"),
    ("resend", "resend requests and source reads"),
    ("drain", "drains past the last answer"),
    ("start", "later first copy of the last packet"),
    ("other", "other (round trips, queueing, record writes)"),
)


class Timeline:
    """The packet that finished an op last, and the chain of copies that led to it."""

    def __init__(self, bench, op, failed_at):
        self.bench = bench
        self.settings = bench.settings
        self.failed_at = failed_at  # (port, path) -> cycle the path showed failed
        self.parts = dict.fromkeys((name for name, _ in SPLIT_ROWS), 0)
        keys = bench.packets_of(op)
        self.key, self.copies = max(keys, key=lambda item: self.finish(*item))
        self.chain = [(self.key, self.copies)]
        if self.copies[0].opcode == pk.READ_RESP:
            # A READ_RESP waits for its READ_REQ, whose own copies come first in the chain
            requests = [item for item in keys if item[1][0].opcode == pk.READ_REQ]
            if requests:
                self.chain.insert(0, min(requests, key=lambda item: item[1][0].head_cycle))
        self.first = self.chain[0][1][0].head_cycle
        self.done = self.finish(self.key, self.copies)
        for key, copies in self.chain:
            self.split(key, copies)
        self.parts["drain"] = max(0, self.done - self.answered(self.key, self.copies))

    def answers(self, key, kind=None):
        port, index, gen = key
        return [
            a
            for a in self.bench.answers_to(port, (index, gen))
            if kind is None or a.opcode == kind
        ]

    def answered(self, key, copies):
        acks = self.answers(key, pk.ACK)
        return min((a.delivered_tail_cycle for a in acks), default=copies[-1].tail_cycle)

    def finish(self, key, copies):
        end = self.answered(key, copies)
        return max([end] + [copy.head_cycle + self.settings["DRAIN"] for copy in self.unanswered(key, copies)])

    def unanswered(self, key, copies):
        """Copies with no answer of their attempt while they were the newest to have left."""
        copies = sorted(copies, key=lambda p: p.head_cycle)
        answers = self.answers(key)
        out = []
        for copy, after in zip(copies, copies[1:] + [None]):
            end = after.head_cycle if after is not None else 1 << 40
            attempt = copy.head["tag_attempt"]
            if not any(
                a.head["tag_attempt"] == attempt and copy.head_cycle < a.delivered_tail_cycle < end for a in answers
            ):
                out.append(copy)
        return out

    def split(self, key, copies):
        port = key[0]
        copies = sorted(copies, key=lambda p: p.head_cycle)
        for copy, resend in zip(copies, copies[1:]):
            nacks = [
                a
                for a in self.answers(key, pk.NACK)
                if a.head["tag_attempt"] == copy.head["tag_attempt"] and copy.head_cycle < a.delivered_tail_cycle < resend.head_cycle
            ]
            if nacks:
                due = nacks[0].delivered_tail_cycle + self.backoff(key, copy)
                cause = "backoff"
            else:
                due = copy.head_cycle + self.settings["TIMEOUT"]
                failed = self.failed_at.get((port, copy.path))
                lost = copy.fate == "killed" and (failed is None or copy.head_cycle < failed)
                cause = "failing path" if lost else "timeout"
            due = min(due, resend.head_cycle)
            self.parts[cause] += due - copy.head_cycle
            self.parts["resend"] += resend.head_cycle - due

    def backoff(self, key, copy):
        before = [
            a
            for a in self.answers(key, pk.NACK)
            if a.head["nack"] in (pk.N_FAULT, pk.N_FULL, pk.N_BUSY) and a.delivered_tail_cycle < copy.head_cycle
        ]
        shift = min(len(before), self.settings["BACKOFF_MAX"])
        return self.settings["BACKOFF_BASE"] << shift


def split_extra(bench, clean, lossy, failed_at):
    """Extra cycles of the lossy run by cause, along the chain of copies of the packet that finished last.

    clean and lossy are (ops, start). The chain's own waits are counted by cause; its later start and
    what is left over are shown as such, so the rows add up to the extra cycles.
    """
    runs = []
    for ops, start in (clean, lossy):
        last = max(ops, key=lambda op: op.record_cycle)
        runs.append((Timeline(bench, last, failed_at), start, last.record_cycle - start))
    (base, base_start, base_cycles), (line, start, cycles) = runs
    parts = dict(line.parts)
    for name in ("timeout", "failing path", "backoff", "resend", "drain"):
        parts[name] -= base.parts[name]
    parts["start"] = (line.first - start) - (base.first - base_start)
    extra = cycles - base_cycles
    parts["other"] = extra - sum(value for name, value in parts.items() if name != "other")
    return extra, parts, line


def impair(bench):
    bench.fabric.drop_prob = {"request": LOSS, "answer": LOSS, "read": LOSS}
    bench.fabric.corrupt_prob = CORRUPT
    for k in range(2):
        memory = bench.memory(k)
        memory.transient_fault_prob = PAGE_FAULT
        memory.transient_fault_cycles = FAULT_CYCLES
        memory.transient_fault_filter = receive_page


def spread_paths(bench):
    # Unequal path delays reorder packets of one stream
    for path in range(NUM_PATH):
        bench.fabric.path_delay[path] = 3 * path


async def watch_paths(bench, seen, poll=128):
    """First cycle at which each node's PATH_STATUS shows each path failed."""
    while True:
        for k in range(2):
            value = await bench.read_global(k, "PATH_STATUS")
            for path in range(NUM_PATH):
                if (value >> path) & 1 and (k, path) not in seen:
                    seen[(k, path)] = bench.cycle
        await bench.h.cycles(poll)


# TESTS

VIS = (1, 2, 3, 4)
MAILBOX_VIS = (5, 6)
KILLED_PATH = 2


async def recovery_run(bench, rng, work, label, clean_wait, lossy_wait):
    """A clean run and then the same work on a lossy fabric, with one path lost a third of the way in."""
    bench.mailboxes.start_consumers(VIS + MAILBOX_VIS)
    # A late resend fails the test after the figures are written
    bench.fabric.resend.defer = True

    # Clean run
    ops, senders, start = await workload(bench, rng, *work)
    await bench.wait_ops(ops, clean_wait)
    clean, clean_cycles = goodput(ops, start)
    for task in senders:
        await task
    await bench.mailboxes.finish()
    clean_messages = len(bench.mailboxes.messages)

    clean_run = (ops, start)

    # Lossy run
    impair(bench)
    seen = {}
    watcher = cocotb.start_soon(watch_paths(bench, seen))
    ops, senders, start = await workload(bench, rng, *work)
    await bench.h.cycles(clean_cycles // 3)
    bench.fabric.kill_path(KILLED_PATH)
    bench.log.info("path %d killed at cycle %d", KILLED_PATH, bench.cycle)
    await bench.wait_ops(ops, lossy_wait)
    lossy, lossy_cycles = goodput(ops, start)
    for task in senders:
        await task
    await bench.mailboxes.finish()
    watcher.cancel()

    # Final checks on a clean fabric
    bench.fabric.drop_prob = {"request": 0.0, "answer": 0.0, "read": 0.0}
    bench.fabric.corrupt_prob = 0.0
    await bench.finish(timeout=60000)
    bench.mailboxes.check()

    fabric = bench.fabric
    lost = sum(p.fate in ("dropped", "killed") for p in fabric.packets)
    corrupted = [p for p in fabric.packets if p.corrupted]
    faults = sum(r.write and r.fault != R.MF_NONE for k in range(2) for r in bench.memory(k).requests)
    stats = [await bench.counters(k, ("RETRANSMIT", "RX_CRC_ERR", "PATH_FAILED")) for k in range(2)]
    line = (
        f"{label} clean {100 * clean:.1f}% ({clean_cycles} cycles), lossy {100 * lossy:.1f}% ({lossy_cycles} cycles),"
        f" ratio {lossy / clean:.2f} (target {GOODPUT_RATIO_MIN:.2f}); {lost} packets lost, {len(corrupted)} corrupted,"
        f" {faults} write faults, {len(bench.mailboxes.messages) - clean_messages} messages,"
        f" counters {stats}, path failed at {seen}"
    )
    record_figure(bench.log, line)
    extra, parts, chain = split_extra(bench, clean_run, (ops, start), seen)
    record_figure(
        bench.log,
        f"{label} split of the {extra} extra lossy cycles (last packet {pk.OPCODE_NAMES[chain.copies[0].opcode]}"
        f" of {len(chain.copies)} copies): " + ", ".join(f"{text} {parts[name]}" for name, text in SPLIT_ROWS),
    )
    path_lost = [
        p
        for p in fabric.packets
        if p.fate == "killed" and p.head_cycle >= start and p.head_cycle < seen.get((p.src, p.path), 1 << 40)
    ]
    resent = [p for p in fabric.sent(after=start) if p.opcode in TRACKED and p.head["tag_attempt"]]
    record_figure(
        bench.log,
        f"{label} beside that chain: {len(path_lost)} copies lost on the failing path before it failed,"
        f" {len(resent)} resent copies taking {sum(len(p.flits) for p in resent)} port cycles",
    )
    record_figure(bench.log, f"{label} resend bound: {fabric.resend.summary()}")

    # Every corrupted packet that reached a node failed its CRC there
    for k in range(2):
        hit = sum(p.fate == "delivered" and p.dst == k for p in corrupted)
        errors = stats[k]["RX_CRC_ERR"]
        assert errors == hit, f"nic{k} RX_CRC_ERR {errors}, {hit} corrupted packets arrived"
    assert all((k, KILLED_PATH) in seen for k in range(2)), f"killed path not shown failed: {seen}"
    assert lossy >= GOODPUT_RATIO_MIN * clean, f"lossy goodput {100 * lossy:.1f}% below 60% of {100 * clean:.1f}%"

    # Last, so a late resend never hides a missed goodput target
    fabric.resend.check()


@cocotb.test()
async def test_recovery(dut):
    bench = RecoveryBench(dut, seed=701, watchdog=400000)
    spread_paths(bench)
    rng = random.Random(701)
    await bench.setup(globals_=RULE_GLOBALS)
    await recovery_run(bench, rng, (3, 2, VIS, MAILBOX_VIS, 16), "RECOVERY", 100000, 200000)


# SUSTAINED RECOVERY

# About four times the RDMA work of test_recovery, with the messages spread over the whole run. One slow packet
# at the end then moves the lossy time by a few percent, where in the short run it can add a quarter
SUSTAINED_WRITES = 13
SUSTAINED_READS = 8
SUSTAINED_MESSAGES = 64
SUSTAINED_GAP = (200, 600)


@cocotb.test()
async def test_recovery_sustained(dut):
    bench = RecoveryBench(dut, seed=711, watchdog=600000)
    spread_paths(bench)
    rng = random.Random(711)
    await bench.setup(globals_=RULE_GLOBALS)
    work = (SUSTAINED_WRITES, SUSTAINED_READS, VIS, MAILBOX_VIS, SUSTAINED_MESSAGES, SUSTAINED_GAP)
    await recovery_run(bench, rng, work, "RECOVERY SUSTAINED", 200000, 300000)


# LATE ACK, THEN A DUPLICATE


@cocotb.test()
async def test_late_ack_duplicate(dut):
    bench = RecoveryBench(dut, seed=702, watchdog=120000)
    rng = random.Random(702)
    await bench.setup(vis=(1, 2, 5), globals_=RULE_GLOBALS)
    timeout = bench.settings["TIMEOUT"]
    # The lazy timer wheel may resend up to min(TIMEOUT, BACKOFF_BASE) late
    late = timeout + min(timeout, bench.settings["BACKOFF_BASE"]) + 200
    # The duplicate comes after the drain of the resent packet, so no live entry is left to match
    gap = bench.settings["DRAIN"] + 400
    delayed = {}

    def intercept(packet):
        head = packet.head
        if head["opcode"] != pk.ACK or packet.src is None:
            return None
        requester = bench.fabric.port_of_node(head["dst_node"])
        copies = bench.requests.get((requester,) + tag_key(head))
        if not copies or copies[0].opcode not in (pk.WRITE, pk.MBX, pk.READ_RESP):
            return None
        if head["tag_attempt"] == 0:
            delayed[(requester,) + tag_key(head)] = packet
            return ("delay", late)
        return "drop"

    def duplicate(packet):
        key = (packet.dst,) + tag_key(packet.head)
        if delayed.get(key) is packet:
            bench.fabric.inject(packet.dst, packet.flits, vc=1, delay=packet.arrivals[-1] - bench.cycle + gap)

    bench.fabric.intercept = intercept
    bench.fabric.on_send.append(duplicate)
    before = [await bench.counters(k, ("ACK_RX", "STALE_ANSWER")) for k in range(2)]
    write = bench.post_pair(0, 1, 1, DESC_WRITE, 3000, rng)
    read = bench.post_pair(0, 2, 2, DESC_READ, 2500, rng)
    await bench.ring_all()
    message = await bench.mailboxes.send(0, 5, 0, 5)
    bench.mailboxes.start_consumers((5,))
    await bench.wait_ops([write, read], 40000)
    await bench.mailboxes.finish()
    await bench.h.cycles(gap + late)
    await bench.finish(timeout=20000)
    bench.mailboxes.check()
    assert (message.state, message.code) == (R.ACKED, R.ST_OK)

    assert len(delayed) >= 3 + 3 + 1, f"only {len(delayed)} ACKs delayed"
    for key, ack in delayed.items():
        copies = bench.requests[key]
        attempts = [p.head["tag_attempt"] for p in copies]
        assert attempts == [0, 1], f"{copies[0]}: attempts {attempts}"
        resend = copies[1].head_cycle - copies[0].tail_cycle
        bench.log.info("%s: resent %d cycles after the first copy left", copies[0], resend)
        assert copies[1].head_cycle < ack.delivered_tail_cycle, f"{copies[0]}: late ACK came before the resend"
        answers = bench.answers_to(key[0], key[1:])
        assert ack in answers and len(answers) >= 2, f"{copies[0]}: late ACK or its duplicate not delivered"
    # A resent READ_RESP may also draw NACK STALE once its chunk has closed, so only node 0's counts are exact
    after = await bench.counters(0, ("ACK_RX", "STALE_ANSWER"))
    mine = [key for key in bench.requests if key[0] == 0]
    dups = sum(1 for key in delayed if key[0] == 0)
    assert after["ACK_RX"] - before[0]["ACK_RX"] == len(mine), f"nic0 ACK_RX {after}, {len(mine)} packets"
    assert after["STALE_ANSWER"] - before[0]["STALE_ANSWER"] == dups, f"nic0 STALE_ANSWER {after}, {dups} duplicates"


# PAGE FAULT ON THE MIDDLE BEAT OF A PACKET


@cocotb.test()
async def test_fault_mid_packet(dut):
    bench = RecoveryBench(dut, seed=703, watchdog=100000)
    rng = random.Random(703)
    await bench.setup(vis=(1, 2), globals_=RULE_GLOBALS)
    memory = bench.memory(1)
    remote = bench.buffer(1, 1, 1, 0x30)
    op = bench.post(0, 1, DESC_WRITE, 5000, bench.buffer(0, 1, 0, 0x10), remote, 1)
    other = bench.post_pair(0, 2, 2, DESC_WRITE, 4096, rng)
    # The second packet starts at the next 1 KiB boundary; its eighth beat faults once
    second = (remote + 0x400) & ~0x3FF
    target = second + 7 * 64
    hit = []
    original = memory._complete_write

    def complete(req, now):
        original(req, now)
        first = req.addr & ~63
        if hit or req.asid != asid_of(1, 1) or not first < target <= first + 64 * req.len:
            return
        beat = (target - first) // 64
        req.landing = req.landing[:beat]
        req.fault = R.MF_PAGE
        hit.append((req, beat, now))

    memory._complete_write = complete
    before = await bench.counters(1, ("NACK_FAULT_TX",))
    await bench.ring_all()
    await bench.finish(timeout=40000)

    assert hit, "no write burst covered the faulting beat"
    req, beat, when = hit[0]
    landed = [w for w in memory.writes if w.id == req.id and w.aw_valid_cycle == req.valid_cycle]
    assert len(landed) == beat > 0, f"{len(landed)} beats of the faulting burst landed, {beat} expected"
    nacks = [p for p in bench.fabric.sent(src=1, opcode=pk.NACK) if p.head["nack"] == pk.N_FAULT]
    assert len(nacks) == 1, f"{len(nacks)} NACK FAULT sent"
    key = (0,) + tag_key(nacks[0].head)
    copies = bench.requests[key]
    assert copies[0].head["va"] == second, f"NACK FAULT for va {copies[0].head['va']:#x}"
    assert [p.head["tag_attempt"] for p in copies] == [0, 1], f"copies {[str(p) for p in copies]}"
    wait = copies[1].head_cycle - nacks[0].delivered_tail_cycle
    assert wait >= bench.settings["BACKOFF_BASE"] - 2, f"resent {wait} cycles after the NACK"
    after = await bench.counters(1, ("NACK_FAULT_TX",))
    assert after["NACK_FAULT_TX"] - before["NACK_FAULT_TX"] == 1
    assert op.record["status"] == R.ST_OK and other.record["status"] == R.ST_OK


# PROTECTION NACK WITH SIBLINGS IN FLIGHT


@cocotb.test()
async def test_prot_with_siblings(dut):
    bench = RecoveryBench(dut, seed=704, watchdog=100000)
    rng = random.Random(704)
    await bench.setup(vis=(1, 2), globals_=RULE_GLOBALS)
    remote = bench.buffer(1, 1, 1, 0x30)
    op = bench.post(0, 1, DESC_WRITE, KIB64, bench.buffer(0, 1, 0, 0x200), remote, 1)
    bench.model.expect_status(op, R.ST_PROT)
    other = bench.post_pair(0, 2, 2, DESC_WRITE, KIB64, rng)
    page = (remote & ~0xFFF) + 0x2000
    bench.memory(1).set_fault(asid_of(1, 1), page, R.MF_PERM, "w")
    hold = 600  # below TIMEOUT, so the held ACKs cause no resend

    def intercept(packet):
        head = packet.head
        if head["opcode"] == pk.ACK and packet.src == 1 and bench.model.tags.get((0,) + tag_key(head)) is op:
            return ("delay", hold)
        return None

    bench.fabric.intercept = intercept
    await bench.ring_all()
    await bench.finish(timeout=40000)

    assert op.record["status"] == R.ST_PROT and other.record["status"] == R.ST_OK
    packets = bench.packets_of(op)
    answers = [a for key, _ in packets for a in bench.answers_to(0, key[1:])]
    prot = [a for a in answers if a.opcode == pk.NACK and a.head["nack"] == pk.N_PROT]
    assert prot, "no NACK PROT reached the initiator"
    first_prot = min(a.delivered_tail_cycle for a in prot)
    last_answer = max(a.delivered_tail_cycle for a in answers)
    siblings = [
        key for key, copies in packets if any(a.delivered_tail_cycle > first_prot for a in bench.answers_to(0, key[1:]))
    ]
    bench.log.info(
        "%d packets of the op sent, %d answered after the first NACK PROT, record %d cycles after the last answer",
        len(packets),
        len(siblings),
        op.record_aw - last_answer,
    )
    assert siblings, "no sibling was still in flight at the NACK PROT"
    assert len(packets) < KIB64 // 1024 + 1, "every packet was sent although the message had failed"
    for key, copies in packets:
        assert len(copies) == 1, f"{copies[0]} sent {len(copies)} times"
        assert bench.answers_to(0, key[1:]), f"{copies[0]} never answered"
    assert op.record_aw > last_answer, f"record AW at {op.record_aw}, last sibling answered at {last_answer}"


# A PATH FAILS WITH PACKETS ON IT


@cocotb.test()
async def test_path_fails_loaded(dut):
    bench = RecoveryBench(dut, seed=705, watchdog=200000)
    rng = random.Random(705)
    await bench.setup(globals_=RULE_GLOBALS)
    bench.mailboxes.start_consumers(VIS + MAILBOX_VIS)
    seen = {}
    watcher = cocotb.start_soon(watch_paths(bench, seen, poll=64))
    ops, senders, start = await workload(bench, rng, 2, 1, VIS, MAILBOX_VIS, 10)
    await bench.h.wait_for(lambda: len(bench.fabric.packets) > 300, 20000, "traffic on every path")
    killed_at = bench.cycle
    bench.fabric.kill_path(KILLED_PATH)
    await bench.wait_ops(ops, 100000)
    for task in senders:
        await task
    await bench.mailboxes.finish()
    await bench.finish(timeout=40000)
    watcher.cancel()
    bench.mailboxes.check()

    timeout = bench.settings["TIMEOUT"]
    limit = bench.settings["PATH_FAIL_CNT"]
    for k in range(2):
        assert (k, KILLED_PATH) in seen, f"nic{k} PATH_STATUS never showed path {KILLED_PATH} failed"
        assert not [p for (j, p) in seen if j == k and p != KILLED_PATH], f"nic{k} failed a healthy path: {seen}"
        failed_at = seen[(k, KILLED_PATH)]
        # A path fails only after PATH_FAIL_CNT of its packets went unanswered for TIMEOUT each
        lost = sorted(
            p.head_cycle
            for p in bench.fabric.sent(src=k, after=killed_at - 400)
            if p.opcode in TRACKED and p.path == KILLED_PATH and not bench.answered(k, p)
        )
        assert len(lost) >= limit, f"nic{k}: only {len(lost)} packets lost on path {KILLED_PATH}"
        assert failed_at >= lost[limit - 1] + timeout, f"nic{k} failed path at {failed_at}, packets lost {lost[:limit]}"
        later = [p for p in bench.fabric.sent(src=k, after=failed_at) if p.opcode in TRACKED and p.path == KILLED_PATH]
        assert not later, f"nic{k} sent {len(later)} packets on the failed path, first {later[0]}"
        counters = await bench.counters(k, ("PATH_FAILED",))
        assert counters["PATH_FAILED"] >= 1
        bench.log.info(
            "nic%d: path %d killed at %d, shown failed at %d, %d packets lost on it",
            k,
            KILLED_PATH,
            killed_at,
            failed_at,
            len(lost),
        )


# MAILBOX RETRY STOP


@cocotb.test()
async def test_mailbox_retry_stop(dut):
    # L - W - H = 4300. RETRY_LIMIT 15 leaves the retry stop as the only end of an unanswered message
    settings = {"LIFETIME": 6000, "FABRIC_LAT": 1500, "RX_HOLD": 200, "RETRY_LIMIT": 15, "DRAIN": 4608}
    bench = RecoveryBench(dut, seed=706, watchdog=150000)
    rng = random.Random(706)
    await bench.setup(vis=(1, 2, 5), globals_=settings)
    stop = settings["LIFETIME"] - settings["FABRIC_LAT"] - settings["RX_HOLD"]
    bench.mailboxes.start_consumers((5,))
    watched = {}

    def intercept(packet):
        head = packet.head
        if head["opcode"] == pk.MBX and packet.src == 0:
            copies = watched.setdefault(tag_key(head), [])
            copies.append(packet)
            # The first message arrives and loses every ACK, the second never arrives
            return "drop" if list(watched).index(tag_key(head)) == 1 else None
        if head["opcode"] == pk.ACK and packet.src == 1 and tag_key(head) in watched:
            return "drop"
        return None

    bench.fabric.intercept = intercept
    before = await bench.counters(0, ("MBX_EXPIRED",))
    delivered = await bench.mailboxes.send(0, 5, 0, 5)
    await bench.h.wait_for(lambda: len(watched) == 1, 2000, "first mailbox copy")
    lost = await bench.mailboxes.send(0, 5, 1, 5)
    await bench.h.wait_for(lambda: len(watched) == 2, 2000, "second mailbox copy")
    first = min(copies[0].head_cycle for copies in watched.values())

    # Bulk writes fill the link, then the receiver's port stops taking flits for less than W
    await bench.h.until(first + stop - 700)
    bulk = [bench.post_pair(0, 1, 1, DESC_WRITE, KIB64, rng), bench.post_pair(0, 2, 2, DESC_WRITE, KIB64, rng)]
    await bench.ring_all()
    await bench.h.until(first + stop - 300)
    bench.fabric.hold(1, 1000)

    await bench.mailboxes.finish([delivered, lost], timeout=30000)
    await bench.wait_ops(bulk, 60000)
    await bench.finish(timeout=40000)
    bench.mailboxes.check(allowed=((R.TIMEOUT, R.ST_TIMEOUT),))
    for key, copies in watched.items():
        since = [p.head_cycle - copies[0].head_cycle for p in copies]
        bench.log.info("mailbox tag %s: copies at %s after the first (stop %d)", key, since, stop)
        assert max(since) <= stop, f"mailbox copy left {max(since)} cycles after the first, stop {stop}"
        assert len(copies) >= 3, f"only {len(copies)} copies of tag {key}"
    assert bench.mailboxes.deliveries(delivered) <= 1 and bench.mailboxes.deliveries(lost) == 0
    after = await bench.counters(0, ("MBX_EXPIRED",))
    assert after["MBX_EXPIRED"] - before["MBX_EXPIRED"] == 2, f"MBX_EXPIRED {after}"


# A FAILING MESSAGE STOPS AT ONCE

# Packets that kh_fmt may hold staged when the NACK arrives, as the microarchitecture notes give for the TX path
STAGED_PACKETS = 3


@cocotb.test()
async def test_prot_stops_message(dut):
    bench = RecoveryBench(dut, seed=707, watchdog=60000)
    await bench.setup(vis=(1,), globals_=RULE_GLOBALS, odd_vi=7, wait_quiet=False)
    # VI 7 of node 1 has another PDID, so the first packet draws NACK PROT
    remote = bench.buffer(1, 7, 1, 0)
    op = bench.post(0, 1, DESC_WRITE, KIB64, bench.buffer(0, 1, 0, 0), remote, 7)
    bench.model.expect_status(op, R.ST_PROT)
    await bench.ring_all()
    await bench.finish(timeout=40000)

    assert op.record["status"] == R.ST_PROT
    writes = sorted((p for _, copies in bench.packets_of(op) for p in copies), key=lambda p: p.head_cycle)
    first = writes[0]
    assert first.head["va"] == remote, f"first packet at va {first.head['va']:#x}"
    nacks = [a for a in bench.answers_to(0, tag_key(first.head)) if a.opcode == pk.NACK and a.head["nack"] == pk.N_PROT]
    assert nacks, "the first packet got no NACK PROT"
    arrival = nacks[0].delivered_tail_cycle
    later = [p for p in writes if p.head_cycle > arrival and p.head["va"] > first.head["va"]]
    bench.log.info(
        "%d of %d packets sent, %d left after the NACK PROT reached the sender at cycle %d",
        len(writes),
        KIB64 // 1024,
        len(later),
        arrival,
    )
    assert len(later) <= STAGED_PACKETS, (
        f"{len(later)} packets left after the NACK PROT, at most {STAGED_PACKETS} staged: "
        + ", ".join(f"va {p.head['va']:#x} at {p.head_cycle}" for p in later[:8])
    )
    for p in writes:
        assert len(bench.requests[(0,) + tag_key(p.head)]) == 1, f"{p} was sent again"
