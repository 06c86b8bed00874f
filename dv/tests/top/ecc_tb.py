import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Lock
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from recovery_tb import RecoveryBench, Message, mbx_ring, tag_key
from rdma_tb import DESC_BASE, INCARNATIONS, MBX_LOG2, NODES, PDID, PRIV, RING_STRIDE, asid_of, data_va

from env.harness import Watchdog
from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_READ, DESC_WRITE

SLVERR = 2
NUM_VI = 32
NUM_TRACK = 128
NUM_SETS = 128  # NUM_DEDUP / 4 of the small build
LOG_SLVERR = 1
LOG_ECC = 6
REASON_CONTEXT_ECC = 10
TD_BUSY, TD_DONE, TD_ECC = 1, 2, 4

# Short lifetime so the quiet period and a poisoned dedup set pass quickly.
# TIMEOUT and BACKOFF_BASE stay at least 2 * NUM_TRACK, L > W + H and D > 2 * (W + H + M) with M up
# to 440 cycles, except where a test slows memory on purpose.
ECC_GLOBALS = {
    "TIMEOUT": 1024,
    "BACKOFF_BASE": 512,
    "BACKOFF_MAX": 2,
    "RETRY_LIMIT": 4,
    "FABRIC_LAT": 200,
    "RX_HOLD": 200,
    "DRAIN": 1700,
    "LIFETIME": 3000,
    "READ_TIMEOUT": 20000,
    "PATH_FAIL_CNT": 4,
    "PATH_HOLDDOWN": (1 << 24) - 1,
}

# Background traffic: RDMA on VIs 1 and 2, mailbox on VI 3, packetizer writes on VI 4
RDMA_VIS = (1, 2)
MAILBOX_VI = 3
WRITES_VI = 4
BACKGROUND_VIS = RDMA_VIS + (MAILBOX_VI, WRITES_VI)
VICTIM_VIS = tuple(range(8, 28))
DISABLED_VI = 30
WRITES_AREA = 0x1F_0000  # packetizer write buffers, above every RDMA buffer of a VI
ACK_HOLD = 400  # below TIMEOUT, so a held ACK causes no resend


# RAMS


@dataclass(frozen=True)
class Ram:
    code: int
    path: str  # RAM instance under u_nic
    name: str


CONTEXT = Ram(0x01, "u_host_if.u_regs.u_ctx_ram", "privileged context lines")
PKT_PDID = Ram(0x08, "u_pkt.u_pdid.u_ram", "packetizer PDID copy")
PKT_CODE = Ram(0x09, "u_pkt.u_code", "packetizer completion codes")
RX_CTX = Ram(0x18, "u_rx.u_ctx.u_ram", "receive PDID and ASID copy")
RX_CHUNK = Ram(0x19, "u_rx.u_rtab.u_ram", "read chunk table")
TX_CTX = Ram(0x20, "u_tx.u_db.u_ctx_ram", "descriptor ring context")
TX_PTR = Ram(0x20, "u_tx.u_db.u_ptr_ram", "descriptor ring pointers")
TX_MSG = Ram(0x21, "u_tx.u_msg.u_table", "RDMA message table")
MBX_CTX = Ram(0x28, "u_mbx.u_ctx.u_ram", "mailbox context copy")
MBX_PTRS = tuple(
    Ram(0x29, f"u_mbx.u_ptr.u_{name}_ram", f"mailbox pointer {name}")
    for name in ("head_rb", "head_look", "rtail", "ptail")
)
DEDUP_WAYS = tuple(Ram(0x2A + way, f"u_mbx.u_dedup.g_way[{way}].u_ram", f"dedup way {way}") for way in range(4))
CQ_RAMS = tuple(
    Ram(0x30 + n, f"u_cq.u_ctx.u_{name}_ram", f"CQ {name}")
    for n, name in enumerate(("ctx", "head", "head_rsv", "tail", "index", "rsv"))
)
PKT_COMMAND = tuple(Ram(0x0A, f"u_pkt.u_cmd.g_chan[{chan}].u_ram", f"command lines of channel {chan}") for chan in range(4))
TX_JOB = Ram(0x22, "u_tx.u_msg.u_table", "served read jobs")
REL_FREE = Ram(0x12, "u_rel.u_free.u_fifo", "kh_rel free list")
REL_TRACK = Ram(0x10, "u_rel.u_pipe.u_stages.u_store.u_static_ram", "kh_rel tracking words")
REL_DEPART = Ram(0x11, "u_rel.u_pipe.u_stages.u_store.u_depart_ram", "kh_rel departure times")
REL_NEXT = Ram(0x13, "u_rel.u_wheel.g_next[0].u_next", "kh_rel timer links")
REL_MSG = Ram(0x14, "u_rel.u_pipe.u_stages.u_store.u_msg_ram", "kh_rel message records")
REL_COUNT = Ram(0x15, "u_rel.u_pipe.u_count.u_freed", "kh_rel freed counts")
REL_PATH = Ram(0x16, "u_rel.u_pipe.u_stages.u_store.u_path_ram", "kh_rel path of the last copy")
REL_DYN = Ram(0x10, "u_rel.u_pipe.u_stages.u_store.u_dyn_ram", "kh_rel dynamic tracking words")
REL_OWNER = Ram(0x10, "u_rel.u_pipe.u_stages.u_store.u_owner_ram", "kh_rel owner copy")
REL_NEXT_PIPE = Ram(0x13, "u_rel.u_wheel.g_next[1].u_next", "kh_rel timer links of the pipeline")
REL_MSG_GEN = Ram(0x14, "u_rel.u_pipe.u_stages.u_store.u_msg_tag_ram", "kh_rel message generation copy")
REL_LAUNCHED = Ram(0x15, "u_rel.u_pipe.u_count.u_launched", "kh_rel launched counts")
REL_LAUNCHED_TD = Ram(0x15, "u_rel.u_pipe.u_count.u_launched_td", "kh_rel launched counts, teardown copy")
REL_FREED_TD = Ram(0x15, "u_rel.u_pipe.u_count.u_freed_td", "kh_rel freed counts, teardown copy")
TX_REPLY = Ram(0x22, "u_tx.u_msg.u_job.u_reply", "served read reply words")
REL_CODES = range(0x10, 0x18)
WHEEL_CUT = 4096 + 4 * NUM_TRACK  # extra resend delay after a lost timer link
NUM_MSG = 32
NUM_SERVED = 16


def resolve(root, path):
    handle = root
    for part in path.split("."):
        if "[" in part:
            name, index = part[:-1].split("[")
            handle = getattr(handle, name)[int(index)]
        else:
            handle = getattr(handle, part)
    return handle


def data_width(width):
    """Data bits of a SECDED word of width bits: r Hamming bits with 2^r >= width, and one parity bit."""
    hamming = (width - 1).bit_length()
    return width - hamming - 1


class Array:
    """Behavioural array of one SECDED RAM, {check bits, data} per word."""

    def __init__(self, nic, ram):
        self.ram = ram
        try:
            self.handle = resolve(nic, ram.path + ".u_ram.g_behav.mem_r")
            self.depth = len(self.handle)
            self.width = len(self.handle[0].value)
        except AttributeError as error:
            raise AssertionError(f"{ram.name}: no array at {ram.path}.u_ram.g_behav.mem_r") from error
        self.data_bits = data_width(self.width)

    def word(self, index):
        return self.handle[index].value.to_unsigned()

    def data(self, index):
        return self.word(index) & ((1 << self.data_bits) - 1)

    def flip(self, index, count):
        """Flip count data bits of one word: bit 0 for one, bits 0 and the top data bit for two."""
        assert 0 <= index < self.depth, f"{self.ram.name}: index {index} outside {self.depth} words"
        bits = (0,) if count == 1 else (0, self.data_bits - 1)
        self.handle[index].value = self.word(index) ^ sum(1 << b for b in bits)

    def find(self, value, bits=64):
        """Words whose data bits hold value at any bit offset."""
        mask = (1 << bits) - 1
        found = []
        for index in range(self.depth):
            data = self.data(index)
            if any((data >> shift) & mask == value for shift in range(self.data_bits - bits + 1)):
                found.append(index)
        return found


def rel_arrays(nic):
    """Paths of every SECDED array under kh_rel (mem_r under g_behav under u_ram)."""
    found = []

    def walk(handle, path):
        for child in handle:
            name = child._name.split(".")[-1]
            if name == "mem_r" and path.endswith("u_ram.g_behav"):
                found.append(path[: -len(".u_ram.g_behav")])
            elif isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                walk(child, f"{path}.{name}" if path else name)

    walk(nic.u_rel, "u_rel")
    return found


# ERROR LOG


@dataclass
class LogRecord:
    type: int
    code: int
    node: int
    vi: int
    tag: int

    @property
    def ram(self):
        return (self.tag >> 16) & 0xFF

    @property
    def index(self):
        return self.tag & 0xFFFF

    def __str__(self):
        return f"type {self.type} code {self.code} node {self.node:#x} VI {self.vi} tag {self.tag:#x}"


class ErrorLog:
    """Every record popped from both logs, so a full log never drops one."""

    def __init__(self, bench):
        self.bench = bench
        self.records = ([], [])
        self.overflow = [0, 0]
        self.running = True
        self.locks = (Lock(), Lock())

    async def pop(self, k):
        async with self.locks[k]:
            await self._pop(k)

    async def _pop(self, k):
        while True:
            # LOG_OVERFLOW shares the line, and any read of the line pops a record
            data, resp = await self.bench.host(k).read(R.LOG_POP, 24, PRIV)
            assert resp == 0, f"nic{k} LOG_POP refused"
            self.overflow[k] = int.from_bytes(data[16:20], "little")
            word = int.from_bytes(data[0:8], "little")
            if not word >> 63:
                return
            record = LogRecord(
                word & 0xFF, (word >> 48) & 0xFF, (word >> 32) & 0xFFFF, (word >> 24) & 0xFF, int.from_bytes(data[8:12], "little")
            )
            self.records[k].append(record)

    async def poller(self, gap=400):
        while self.running:
            for k in range(2):
                await self.pop(k)
            await self.bench.h.cycles(gap)

    def since(self, k, mark, kind=None):
        return [r for r in self.records[k][mark:] if kind is None or r.type == kind]


# BENCH


class EccBench(RecoveryBench):
    """Two NICs with background traffic, and one step per RAM that injects and checks."""

    def __init__(self, dut, seed, watchdog):
        super().__init__(dut, seed=seed, watchdog=watchdog)
        self.dut = dut
        self.rng = random.Random(seed)
        self.log_records = ErrorLog(self)
        self.intercepts = []
        self.fabric.intercept = self._intercept
        self.launch_counts = {}
        self.failures = []
        self.running = True
        self.paused = False
        self.tasks = []
        self.write_messages = []
        self.background_ops = []
        self.torn_down = set()  # (k, vi)
        self.taken = {}  # (k, vi) -> slots taken from a ring outside the background consumers

    def nic(self, k):
        return getattr(self.dut, f"g_n{k}").u_nic

    def array(self, k, ram):
        return Array(self.nic(k), ram)

    def _intercept(self, packet):
        for hook in list(self.intercepts):
            action = hook(packet)
            if action is not None:
                return action
        return None

    async def setup(self, globals_=None):
        settings = dict(ECC_GLOBALS, **(globals_ or {}))
        await super().setup(vis=BACKGROUND_VIS + VICTIM_VIS, globals_=settings, odd_vi=None, wait_quiet=True)
        self.tasks.append(cocotb.start_soon(self.log_records.poller()))

    # HOST ACCESS

    async def read64(self, k, addr, prot=PRIV):
        return await self.host(k).read64(addr, prot)

    async def counter(self, k, name):
        value, resp = await self.read64(k, R.counter_addr(name))
        assert resp == 0, f"nic{k} counter {name} refused"
        return value & 0xFFFF_FFFF

    async def ecc_counts(self, k):
        return (
            await self.counter(k, "ECC_CORRECTED"),
            await self.counter(k, "ECC_UNCORRECTED"),
            await self.overflow(k),
        )

    async def overflow(self, k):
        await self.log_records.pop(k)
        return self.log_records.overflow[k]

    async def td_status(self, k):
        value, resp = await self.read64(k, R.TD_STATUS)
        assert resp == 0
        return value

    def context_line(self, k, vi):
        """The context line as enable_vi wrote it."""
        line = bytearray(64)
        line[0:8] = (1 | PDID << 16 | asid_of(k, vi) << 32).to_bytes(8, "little")
        line[0x08:0x10] = (DESC_BASE + vi * RING_STRIDE).to_bytes(8, "little")
        line[0x10:0x18] = (5 | MBX_LOG2 << 8 | 6 << 16).to_bytes(8, "little")
        line[0x18:0x20] = mbx_ring(vi).to_bytes(8, "little")
        line[0x20:0x28] = (0x2800_0000 + vi * RING_STRIDE).to_bytes(8, "little")
        return bytes(line)

    # PACKETIZER

    async def launch(self, k, vi, chan, dst_vi, payload, va=None):
        """One packetizer launch, to the mailbox when va is None. Returns a Message that settle() finishes."""
        count = (self.launch_counts.get((k, vi, chan), 0) + 1) & 0xFFFF
        self.launch_counts[(k, vi, chan)] = count
        mailbox = va is None
        line = payload + bytes(64 - len(payload))
        command = (va or 0).to_bytes(8, "little") + R.launch_word(NODES[1 - k], dst_vi, len(payload), mailbox).to_bytes(
            4, "little"
        )
        resp = await self.host(k).write(R.chan_addr(vi, chan, R.CH_PAYLOAD), line + command)
        assert resp == 0, f"nic{k} launch on VI {vi} chan {chan} refused"
        return Message(k, vi, chan, dst_vi, payload, count)

    async def settle(self, message, timeout=20000):
        """Privileged polls, so a VI that was torn down can still be read."""
        if message.state is not None:
            return message
        deadline = self.cycle + timeout
        while True:
            value, resp = await self.read64(message.node, R.chan_addr(message.vi, message.chan, R.CH_STATUS))
            assert resp == 0, f"{message}: CH_STATUS refused"
            state, code, count = value & 7, (value >> 8) & 0xFF, value >> 16
            if count == message.count and state != R.ONGOING:
                message.state, message.code, message.final_cycle = state, code, self.cycle
                return message
            assert count == message.count, f"{message}: launch count {count}, expected {message.count}"
            if self.cycle > deadline:
                raise Watchdog(f"{message} still ONGOING at cycle {self.cycle}")
            await self.h.cycles(32)

    def unique(self, k, vi, size=40):
        self.mailboxes.serial += 1
        text = f"e{self.mailboxes.serial}:n{k}v{vi}:".encode()
        return (text * (64 // len(text) + 1))[:size]

    def ring_slots(self, k, vi):
        """Raw slot contents of a mailbox ring, published or not."""
        return [self.memory(k).read(asid_of(k, vi), mbx_ring(vi) + 64 * slot, 64) for slot in range(1 << MBX_LOG2)]

    def in_ring(self, message):
        return self.ring_slots(message.node ^ 1, message.dst_vi).count(message.slot)

    async def drain_ring(self, k, vi, prot=0):
        """Take every published slot and hand it back. Returns (MBX_TAIL resp, slots taken)."""
        boxes = self.mailboxes
        head = boxes.heads.get((k, vi), 0)
        tail, resp = await self.host(k).read64(R.user_addr(vi, R.MBX_TAIL), prot)
        if resp != 0:
            return resp, tail, []
        taken = []
        while head != tail:
            taken.append(self.memory(k).read(asid_of(k, vi), mbx_ring(vi) + (head % (1 << MBX_LOG2)) * 64, 64))
            head = (head + 1) & 0xFFFF_FFFF
        self.taken.setdefault((k, vi), []).extend(taken)
        return resp, tail, taken

    async def message_round(self, k, vi, dst_vi, chan=0):
        """A mailbox message from (k, vi) to dst_vi of the other node, settled."""
        message = await self.launch(k, vi, chan, dst_vi, self.unique(k, vi))
        return await self.settle(message)

    # BACKGROUND TRAFFIC

    async def rdma_loop(self, k):
        vi = RDMA_VIS[k]
        n = 0
        while self.running:
            await self.unpaused()
            opcode = DESC_WRITE if n % 2 == 0 else DESC_READ
            op = self.post_pair(k, vi, vi, opcode, self.rng.choice((3000, 8192, 20000)), self.rng)
            self.background_ops.append(op)
            await self.ring(k, vi)
            await self.wait_ops([op], 60000)
            n += 1

    async def mailbox_loop(self, k):
        n = 0
        while self.running:
            await self.unpaused()
            await self.mailboxes.send(k, MAILBOX_VI, n % 4, MAILBOX_VI, rng=self.rng)
            await self.h.cycles(self.rng.randint(20, 200))
            n += 1

    async def writes_loop(self, k):
        n = 0
        dst = 1 - k
        asid = asid_of(dst, WRITES_VI)
        while self.running:
            await self.unpaused()
            size = self.rng.randint(1, 64)
            va = data_va(WRITES_VI, WRITES_AREA + 64 * n + self.rng.randrange(64), half=1)
            payload = self.rng.randbytes(size)
            self.memory(dst).map(asid, va, size)
            self.model.expect_launch(k, dst, WRITES_VI, asid, va, payload)
            message = await self.launch(k, WRITES_VI, n % 4, WRITES_VI, payload, va=va)
            self.write_messages.append(message)
            await self.settle(message)
            await self.h.cycles(self.rng.randint(20, 200))
            n += 1

    async def unpaused(self):
        while self.paused:
            await self.h.cycles(100)

    async def quiesce(self):
        """Pause the loops and wait until no operation of either node is open."""
        self.paused = True
        await self.h.wait_for(lambda: all(op.record is not None for op in self.background_ops), 60000, "background RDMA")
        for message in self.write_messages + self.mailboxes.messages:
            await self.settle(message)
        await self.h.cycles(ECC_GLOBALS["DRAIN"] + 500)

    def start_background(self, mailbox_from=(0, 1)):
        self.mailboxes.start_consumers((MAILBOX_VI,))
        self.loops = []
        for k in range(2):
            self.loops.append(cocotb.start_soon(self.rdma_loop(k)))
            self.loops.append(cocotb.start_soon(self.writes_loop(k)))
        for k in mailbox_from:
            self.loops.append(cocotb.start_soon(self.mailbox_loop(k)))
        self.tasks += self.loops

    async def stop_background(self, allowed=((R.ACKED, R.ST_OK),), statuses=(R.ST_OK,)):
        """Stop the loops, let every operation finish, and check them."""
        self.running = False
        # A loop caught inside a send still launches once, so the lists are taken after every loop ends
        for loop in self.loops:
            await loop
        await self.h.wait_for(lambda: all(op.record is not None for op in self.background_ops), 60000, "background RDMA")
        for message in self.write_messages:
            await self.settle(message)
        await self.mailboxes.finish([m for m in self.mailboxes.messages if m.vi == MAILBOX_VI])
        self.mailboxes.running = False
        for message in self.write_messages:
            assert (message.state, message.code) in allowed, f"packetizer write {message}: {message.state}/{message.code}"
        self.mailboxes.check([m for m in self.mailboxes.messages if m.vi == MAILBOX_VI], allowed=allowed)
        for op in self.background_ops:
            assert op.record["status"] in statuses, f"background {op}: status {op.record['status']}"

    # STEPS

    async def step(self, title, body):
        """Run one injection. A failed check is kept and the next step runs."""
        self.log.info("STEP %s at cycle %d", title, self.cycle)
        try:
            await body()
        except AssertionError as error:
            self.log.error("STEP %s failed: %s", title, error)
            self.failures.append(f"{title}: {error}")

    def raise_failures(self):
        assert not self.failures, f"{len(self.failures)} steps failed:\n" + "\n".join(self.failures)


# INJECTION CHECKS


class Injection:
    """Counters, log and teardown state of one node around one injection."""

    def __init__(self, bench, k, ram, bits):
        self.bench = bench
        self.k = k
        self.ram = ram
        self.bits = bits
        self.array = bench.array(k, ram)

    async def __aenter__(self):
        self.before = await self.bench.ecc_counts(self.k)
        self.other_before = await self.bench.ecc_counts(1 - self.k)
        self.td_before = await self.bench.td_status(self.k)
        await self.bench.log_records.pop(self.k)
        self.mark = len(self.bench.log_records.records[self.k])
        return self

    async def __aexit__(self, *exc):
        return False

    def flip(self, index):
        self.index = index
        self.array.flip(index, self.bits)
        self.cycle = self.bench.cycle

    async def counts(self):
        after = await self.bench.ecc_counts(self.k)
        return [a - b for a, b in zip(after, self.before)]

    async def uncorrected_seen(self):
        return (await self.counts())[1] > 0

    async def check_single(self):
        """Corrected and counted, nothing uncorrectable, no ECC record."""
        corrected, uncorrected, _ = await self.counts()
        await self.bench.log_records.pop(self.k)
        records = self.bench.log_records.since(self.k, self.mark, LOG_ECC)
        assert corrected >= 1, f"{self.ram.name}: ECC_CORRECTED did not rise"
        assert uncorrected == 0, f"{self.ram.name}: ECC_UNCORRECTED rose by {uncorrected}"
        assert not records, f"{self.ram.name}: ECC record after a single-bit error: {records[0]}"
        td = await self.bench.td_status(self.k)
        assert td == self.td_before, f"{self.ram.name}: TD_STATUS {self.td_before:#x} became {td:#x}"
        self.bench.log.info("%s word %d: corrected %d times", self.ram.name, self.index, corrected)

    async def check_double(self, vi=0, codes=None, index=None, once=True, other_node=True):
        """Counted and logged as type 6 code ECC with the RAM code and index, VI when torn down."""
        corrected, uncorrected, overflow = await self.counts()
        await self.bench.log_records.pop(self.k)
        records = self.bench.log_records.since(self.k, self.mark, LOG_ECC)
        codes = codes or (self.ram.code,)
        index = self.index if index is None else index
        name = self.ram.name
        assert uncorrected >= 1, f"{name}: ECC_UNCORRECTED did not rise"
        assert records, f"{name}: no log record of type 6"
        assert uncorrected == len(records) + overflow, f"{name}: {uncorrected} counted, {len(records)} logged, {overflow} lost"
        if once:
            assert len(records) == 1, f"{name}: {len(records)} records: " + "; ".join(map(str, records[:4]))
        for record in records:
            where = f"{name}: record {record}"
            assert record.code == R.ST_ECC and record.node == NODES[self.k], where
            assert record.ram in codes, f"{where}, RAM code {record.ram:#x}, expected {[hex(c) for c in codes]}"
            if index is not False:
                assert record.index == index, f"{where}, index {record.index}, expected {index}"
            assert record.vi == vi, f"{where}, VI {record.vi}, expected {vi}"
        _, other, _ = [a - b for a, b in zip(await self.bench.ecc_counts(1 - self.k), self.other_before)]
        assert other == 0 or not other_node, f"{name}: nic{1 - self.k} counted {other} uncorrectable errors"
        self.bench.log.info("%s word %d: %d uncorrectable, records %s", name, self.index, uncorrected, [str(r) for r in records])
        return records

    async def check_no_teardown(self):
        td = await self.bench.td_status(self.k)
        assert td == self.td_before, f"{self.ram.name}: TD_STATUS {self.td_before:#x} became {td:#x}"

    async def check_teardown(self, vi, timeout=20000):
        """An ECC teardown of vi runs to done, the VI refuses user accesses and NACKs a peer's message PROT."""
        bench = self.bench
        deadline = bench.cycle + timeout
        while True:
            td = await bench.td_status(self.k)
            if not td & TD_BUSY and (td >> 8) & 0xFF == vi and td & TD_DONE:
                break
            if bench.cycle > deadline:
                raise Watchdog(f"{self.ram.name}: no ECC teardown of VI {vi} done, TD_STATUS {td:#x}")
            await bench.h.cycles(32)
        assert td & TD_ECC, f"{self.ram.name}: TD_STATUS {td:#x} without the ECC bit"
        bench.torn_down.add((self.k, vi))
        bench.model.vis[(self.k, vi)].enabled = False
        forget_ops(bench, self.k, vi)
        _, resp = await bench.host(self.k).read64(R.chan_addr(vi, 0, R.CH_STATUS), 0)
        assert resp == SLVERR, f"{self.ram.name}: user read of torn-down VI {vi} answered {resp}"
        probe = await bench.message_round(1 - self.k, vi, vi, chan=3)
        assert (probe.state, probe.code) == (R.NACKED, R.ST_PROT), f"{self.ram.name}: message to torn-down VI {vi} ended {probe.state}/{probe.code}"
        assert bench.in_ring(probe) == 0, f"{self.ram.name}: message to torn-down VI {vi} is in its ring"


def forget_ops(bench, k, vi):
    """Ops of a VI torn down before their completion have no record to wait for."""
    bench.model.ops = [op for op in bench.model.ops if (op.node, op.vi) != (k, vi) or op.record is not None]


# STEPS PER RAM


async def context_line(bench, bits, vi=8, k=0):
    async with Injection(bench, k, CONTEXT, bits) as inj:
        inj.flip(vi)
        data, resp = await bench.host(k).read(R.ctx_addr(vi), 64, PRIV)
        if bits == 1:
            assert resp == 0 and data == bench.context_line(k, vi), f"context read {resp} {data[:16].hex()}"
            await inj.check_single()
            return
        assert resp == SLVERR and data == bytes(64), f"context read answered {resp} with {data[:16].hex()}"
        await inj.check_teardown(vi)

        # A whole-line write enables the VI again
        resp = await bench.host(k).write(R.ctx_addr(vi), bench.context_line(k, vi), PRIV)
        assert resp == 0, "context line rewrite refused"
        bench.torn_down.discard((k, vi))
        message = await bench.message_round(1 - k, vi, vi, chan=2)
        assert (message.state, message.code) == (R.ACKED, R.ST_OK), f"message after re-enable ended {message.state}/{message.code}"
        assert bench.in_ring(message) == 1
        data, resp = await bench.host(k).read(R.ctx_addr(vi), 64, PRIV)
        assert resp == 0 and data == bench.context_line(k, vi), "context line after rewrite"

        await inj.check_double(vi=vi)
        refused = [r for r in bench.log_records.since(k, inj.mark, LOG_SLVERR) if r.code == REASON_CONTEXT_ECC]
        assert [r.vi for r in refused] == [vi], f"SLVERR records of reason 10 {[str(r) for r in refused]}"


async def pkt_pdid(bench, bits, vi=9, k=0):
    async with Injection(bench, k, PKT_PDID, bits) as inj:
        inj.flip(vi)
        message = await bench.message_round(k, vi, vi)
        sent = bench.fabric.sent(src=k, after=inj.cycle, pred=lambda p: p.head["src_vi"] == vi)
        if bits == 1:
            assert (message.state, message.code) == (R.ACKED, R.ST_OK), f"launch ended {message.state}/{message.code}"
            assert all(p.head["pdid"] == PDID for p in sent) and bench.in_ring(message) == 1
            await inj.check_single()
            return
        assert (message.state, message.code) == (R.NACKED, R.ST_ECC), f"launch ended {message.state}/{message.code}"
        assert not sent, f"{len(sent)} packets left for the launch, first {sent[0]}"
        await inj.check_teardown(vi)
        await inj.check_double(vi=vi)


async def pkt_code(bench, bits, vi=10, k=0, chan=1):
    async with Injection(bench, k, PKT_CODE, bits) as inj:
        # A message to a disabled VI ends NACKED PROT, which marks the word of the channel
        before = [inj.array.data(i) for i in range(inj.array.depth)]
        bad = await bench.launch(k, vi, chan, DISABLED_VI, bench.unique(k, vi))
        bad = await bench.settle(bad)
        assert (bad.state, bad.code) == (R.NACKED, R.ST_PROT), f"launch to a disabled VI ended {bad.state}/{bad.code}"
        marked = [i for i in range(inj.array.depth) if inj.array.data(i) != before[i]]
        if len(marked) > 1:
            marked = [i for i in marked if inj.array.data(i) == R.ST_PROT]
        assert len(marked) == 1, f"words changed by the completion: {marked}"
        inj.flip(marked[0])
        bench.log.info("completion code of VI %d channel %d in word %d", vi, chan, marked[0])
        value, resp = await bench.read64(k, R.chan_addr(vi, chan, R.CH_STATUS), 0)
        state, code, count = value & 7, (value >> 8) & 0xFF, value >> 16
        assert resp == 0 and state == R.NACKED and count == bad.count, f"CH_STATUS {value:#x}"
        if bits == 1:
            assert code == R.ST_PROT, f"CH_STATUS code {code}"
            await inj.check_single()
        else:
            assert code == R.ST_ECC, f"CH_STATUS code {code}, expected ECC"
            await inj.check_double()
            await inj.check_no_teardown()

        # The next completion rewrites the word
        message = await bench.message_round(k, vi, vi, chan=chan)
        assert (message.state, message.code) == (R.ACKED, R.ST_OK), f"next launch ended {message.state}/{message.code}"


async def rx_context(bench, bits, vi=11, k=1):
    async with Injection(bench, k, RX_CTX, bits) as inj:
        inj.flip(vi)
        op = bench.post_pair(1 - k, vi, vi, DESC_WRITE, 2500, bench.rng)
        if bits == 2:
            bench.model.expect_status(op, R.ST_PROT)
        await bench.ring(1 - k, vi)
        await bench.wait_ops([op], 20000)
        if bits == 1:
            await inj.check_single()
            return
        await inj.check_teardown(vi)
        await inj.check_double(vi=vi)


async def rx_chunk(bench, bits, vi=12, k=0):
    async with Injection(bench, k, RX_CHUNK, bits) as inj:
        armed = []

        def hook(packet):
            head = packet.head
            if packet.src == k and head["opcode"] == pk.READ_REQ and head["src_vi"] == vi and not armed:
                armed.append(head["read_tag"] & 0xFF)
                cocotb.start_soon(later(head["read_tag"] & 0xFF))
            return None

        async def later(chunk):
            # The READ_RESP comes after the owner's memory read, far behind this
            await bench.h.cycles(16)
            inj.flip(chunk)

        bench.intercepts.append(hook)
        op = bench.post_pair(k, vi, vi, DESC_READ, 6000, bench.rng)
        if bits == 2:
            bench.model.expect_status(op, R.ST_ECC)
        await bench.ring(k, vi)
        await bench.wait_ops([op], 30000)
        bench.intercepts.remove(hook)
        assert armed, "no READ_REQ seen"
        if bits == 1:
            await inj.check_single()
            return
        await inj.check_double(once=False)
        await inj.check_no_teardown()
        responses = bench.fabric.delivered(dst=k, opcode=pk.READ_RESP, pred=lambda p: p.head["dst_vi"] == vi)
        answers = [a for a in bench.fabric.sent(src=k) if a.opcode in (pk.ACK, pk.NACK)]
        for response in responses:
            if response.delivered_head_cycle < inj.cycle:
                continue
            replies = [a for a in answers if a.head["tag"] == response.head["tag"] and a.head_cycle > response.delivered_head_cycle]
            assert replies, f"{response} got no answer"
            assert all(a.opcode == pk.NACK and a.head["nack"] == pk.N_STALE for a in replies), f"{response} answered {replies[0]}"


async def tx_doorbell(bench, bits, ram, vi, k=0):
    async with Injection(bench, k, ram, bits) as inj:
        inj.flip(vi)
        op = bench.post_pair(k, vi, vi, DESC_WRITE, 1500, bench.rng)
        resp = await bench.host(k).write64(R.user_addr(vi, R.DB_TAIL), bench.model.vis[(k, vi)].db_tail)
        assert resp == 0, f"DB_TAIL write answered {resp}"
        if bits == 1:
            await bench.wait_ops([op], 20000)
            await inj.check_single()
            return
        await bench.h.wait_for(lambda: bench.cycle > inj.cycle + 1500, 2000)
        await inj.check_teardown(vi)
        await inj.check_double(vi=vi)
        ring = (DESC_BASE + vi * RING_STRIDE, DESC_BASE + (vi + 1) * RING_STRIDE)
        fetches = [r for r in bench.memory(k).requests if not r.write and r.asid == asid_of(k, vi) and ring[0] <= r.addr < ring[1]]
        assert not fetches, f"descriptor fetched at {fetches[0].accept_cycle} after the error"
        sent = bench.fabric.sent(src=k, after=inj.cycle, pred=lambda p: p.head["src_vi"] == vi and p.opcode == pk.WRITE)
        assert not sent, f"{len(sent)} WRITE packets of the VI left"
        assert op.record is None, f"record {op.record} for an op of a torn-down VI"
        forget_ops(bench, k, vi)


async def tx_message(bench, bits, vi=15, k=0):
    async with Injection(bench, k, TX_MSG, bits) as inj:
        op = bench.post_pair(k, vi, vi, DESC_WRITE, 1 << 16, bench.rng)
        assert op.index == 0
        armed = []

        def hook(packet):
            if packet.src == k and packet.opcode == pk.WRITE and packet.head["src_vi"] == vi and not armed:
                found = inj.array.find(op.cookie)
                armed.append(found)
                if len(found) == 1:
                    inj.flip(found[0])

        bench.fabric.on_send.append(hook)
        if bits == 2:
            bench.model.expect_status(op, R.ST_ECC)
            bench.model.expect_fields(op, cookie=0, index=0, length=0, opcode=None)
        await bench.ring(k, vi)
        await bench.h.wait_for(lambda: armed, 5000, "first packet of the message")
        bench.fabric.on_send.remove(hook)
        assert len(armed[0]) == 1, f"cookie found in message table words {armed[0]}"
        await bench.wait_ops([op], 40000)
        if bits == 1:
            await inj.check_single()
            return
        await inj.check_double(once=False)
        await inj.check_no_teardown()
        sent = bench.fabric.sent(src=k, pred=lambda p: p.head["src_vi"] == vi and p.opcode == pk.WRITE)
        bench.log.info("message lost to ECC: %d of 64 packets sent", len(sent))


async def mbx_context(bench, bits, vi=16, k=1):
    async with Injection(bench, k, MBX_CTX, bits) as inj:
        inj.flip(vi)
        message = await bench.message_round(1 - k, vi, vi)
        if bits == 1:
            assert (message.state, message.code) == (R.ACKED, R.ST_OK), f"message ended {message.state}/{message.code}"
            assert bench.in_ring(message) == 1
            await inj.check_single()
            return
        assert (message.state, message.code) == (R.NACKED, R.ST_PROT), f"message ended {message.state}/{message.code}"
        assert bench.in_ring(message) == 0
        await inj.check_teardown(vi)
        await inj.check_double(vi=vi)


async def mbx_pointer(bench, bits, ram, vi, k=1):
    """The word may be read by an MBX_TAIL read, a message arrival or an MBX_HEAD write, in that order.

    A publication or an MBX_HEAD write may rewrite a pointer without reading it,
    so each access comes only while the error is still unseen.
    """
    async with Injection(bench, k, ram, bits) as inj:
        inj.flip(vi)
        via = None
        tail, resp = await bench.host(k).read64(R.user_addr(vi, R.MBX_TAIL))
        if resp != 0:
            via = "MBX_TAIL read"
            assert tail == 0, f"refused MBX_TAIL read returned {tail:#x}"
        else:
            assert tail == 0, f"MBX_TAIL {tail}"
            message = await bench.message_round(1 - k, vi, vi)
            if await inj.uncorrected_seen():
                via = "arrival"
                assert (message.state, message.code) == (R.NACKED, R.ST_PROT), f"message ended {message.state}/{message.code}"
                assert bench.in_ring(message) <= 1
            else:
                assert (message.state, message.code) == (R.ACKED, R.ST_OK), f"message ended {message.state}/{message.code}"
                assert bench.in_ring(message) == 1
                resp = await bench.host(k).write64(R.user_addr(vi, R.MBX_HEAD), 1)
                if resp != 0:
                    via = "MBX_HEAD write"
        if bits == 1:
            assert via is None, f"{via} answered {resp}"
            await inj.check_single()
            return
        if via in ("MBX_TAIL read", "MBX_HEAD write"):
            assert resp == SLVERR, f"{via} answered {resp}"
            await bench.log_records.pop(k)
            refused = bench.log_records.since(k, inj.mark, LOG_SLVERR)
            assert [(r.code, r.vi) for r in refused] == [(R.R_RING_RANGE, vi)], f"SLVERR records {[str(r) for r in refused]}"
        bench.log.info("%s: read by the %s", ram.name, via)
        await inj.check_teardown(vi)
        await inj.check_double(vi=vi)


async def dedup_ways(bench, bits, vi=21, k=1):
    """One message per way, each set of its first copy damaged in that way."""
    injections = [Injection(bench, k, ram, bits) for ram in DEDUP_WAYS]
    for inj in injections:
        await inj.__aenter__()
    waiting = list(injections)
    sets, keys = {}, {}

    def hook(packet):
        head = packet.head
        if packet.src != 1 - k or head["opcode"] != pk.MBX or head["dst_vi"] != vi or head["tag_attempt"] or not waiting:
            return None
        number = (head["tag_index"] ^ head["tag_gen"] ^ head["src_node"] ^ head["inc"]) % NUM_SETS
        inj = waiting.pop(0)
        sets[inj.ram], keys[inj.ram] = number, tag_key(head)
        inj.flip(number)
        return None

    bench.intercepts.append(hook)
    messages = []
    for chan, inj in enumerate(injections):
        messages.append(await bench.launch(1 - k, vi, chan, vi, bench.unique(1 - k, vi)))
        await bench.h.wait_for(lambda: inj.ram in sets, 2000, "first mailbox copy")
        await bench.h.cycles(150)
    bench.intercepts.remove(hook)
    assert len(set(sets.values())) == 4, f"two messages share a set: {sets}"
    for message in messages:
        await bench.settle(message)
    await bench.h.cycles(300)
    for inj, message in zip(injections, messages):
        name = inj.ram.name
        if bits == 1:
            assert (message.state, message.code) == (R.ACKED, R.ST_OK), f"{name}: message ended {message.state}/{message.code}"
            assert bench.in_ring(message) == 1
            await inj.check_single()
            continue
        assert (message.state, message.code) == (R.TIMEOUT, R.ST_TIMEOUT), f"{name}: message ended {message.state}/{message.code}"
        assert bench.in_ring(message) == 0
        answers = bench.answers_to(1 - k, keys[inj.ram])
        assert answers and all(a.opcode == pk.NACK and a.head["nack"] == pk.N_BUSY for a in answers), f"{name}: answers {[str(a) for a in answers]}"
        bench.log.info("%s: set %d, %d copies answered NACK BUSY", name, sets[inj.ram], len(answers))
    if bits == 2:
        # The four windows overlap, so the records are checked together against the set of each way
        first = injections[0]
        _, uncorrected, overflow = await first.counts()
        await bench.log_records.pop(k)
        records = bench.log_records.since(k, first.mark, LOG_ECC)
        bench.log.info("dedup ways: %d uncorrectable, records %s", uncorrected, [str(r) for r in records])
        assert uncorrected == len(records) + overflow, f"{uncorrected} counted, {len(records)} logged, {overflow} lost"
        for inj in injections:
            mine = [r for r in records if r.ram == inj.ram.code]
            assert mine, f"{inj.ram.name}: no log record of type 6"
            assert all(r.code == R.ST_ECC and r.vi == 0 and r.node == NODES[k] and r.index == sets[inj.ram] for r in mine), f"{inj.ram.name}: records {[str(r) for r in mine]}"
        assert all(r.ram in [inj.ram.code for inj in injections] for r in records), f"records {[str(r) for r in records]}"
        await first.check_no_teardown()


async def cq_ram(bench, bits, ram, vi, k=0):
    """The word may be read by a CQ_TAIL read, the reservation, the record or a CQ_HEAD write, in that order."""
    async with Injection(bench, k, ram, bits) as inj:
        inj.flip(vi)
        via = None
        op = None
        tail, resp = await bench.host(k).read64(R.user_addr(vi, R.CQ_TAIL))
        if resp != 0:
            via = "CQ_TAIL read"
            assert tail == 0, f"refused CQ_TAIL read returned {tail:#x}"
        else:
            assert tail == 0, f"CQ_TAIL {tail}"
            op = bench.post_pair(k, vi, vi, DESC_WRITE, 700, bench.rng)
            await bench.ring(k, vi)
            deadline = bench.cycle + 8000
            while op.record is None and not await inj.uncorrected_seen():
                assert bench.cycle < deadline, "neither a record nor an error"
                await bench.h.cycles(64)
            await bench.h.cycles(64)
            if await inj.uncorrected_seen():
                via = "reservation or record"
            else:
                resp = await bench.host(k).write64(R.user_addr(vi, R.CQ_HEAD), 1)
                if resp != 0:
                    via = "CQ_HEAD write"
        if bits == 1:
            assert via is None, f"{via} answered {resp}"
            await bench.wait_ops([op], 20000)
            await inj.check_single()
            return
        if via in ("CQ_TAIL read", "CQ_HEAD write"):
            assert resp == SLVERR, f"{via} answered {resp}"
            await bench.log_records.pop(k)
            refused = bench.log_records.since(k, inj.mark, LOG_SLVERR)
            assert [(r.code, r.vi) for r in refused] == [(R.R_RING_RANGE, vi)], f"SLVERR records {[str(r) for r in refused]}"
        assert via is not None, f"{ram.name}: the word was read by no CQ_TAIL read, reservation, record or CQ_HEAD write"
        bench.log.info("%s: read by the %s, record %s", ram.name, via, op.record if op else None)
        await inj.check_teardown(vi)
        await inj.check_double(vi=vi)
        forget_ops(bench, k, vi)


async def rel_free_list(bench, bits, k=0, vis=(24, 26)):
    """With every tracking entry free, more allocations than NUM_TRACK pop each free list word once."""
    found = rel_arrays(bench.nic(k))
    bench.log.info("kh_rel SECDED arrays: %s", found)
    assert REL_FREE.path in found, f"{REL_FREE.path} not among {found}"
    # Tags come from unused indices first, so the list holds every index only after NUM_TRACK frees
    warm = [bench.post_pair(k, vi, vi, DESC_WRITE, 80 * 1024, bench.rng) for vi in vis]
    for op in warm:
        await bench.ring(k, op.vi)
    await bench.wait_ops(warm, 80000)
    await bench.quiesce()
    # The word hit is one the list will still read, two past its read pointer, because a word
    # outside the queued range is rewritten by the next free before any read
    fifo = resolve(bench.nic(k), REL_FREE.path)
    queued = int(fifo.ram_count_r.value)
    assert queued > 2, f"kh_rel free list holds {queued} words in its RAM after the warm-up"
    async with Injection(bench, k, REL_FREE, bits) as inj:
        inj.flip((int(fifo.rd_ptr_r.value) + 2) % inj.array.depth)
        ops = [bench.post_pair(k, vi, vi, DESC_WRITE, 80 * 1024, bench.rng) for vi in vis]
        for op in ops:
            bench.model.expect_status(op, None)
            await bench.ring(k, op.vi)
        await bench.wait_ops(ops, 80000)
        statuses = [op.record["status"] for op in ops]
        if bits == 1:
            assert statuses == [R.ST_OK] * len(ops), f"statuses {statuses}"
            await inj.check_single()
        else:
            assert set(statuses) <= {R.ST_OK, R.ST_ECC, R.ST_TIMEOUT}, f"statuses {statuses}"
            await inj.check_double(codes=REL_CODES, index=False, once=False)
            for record in bench.log_records.since(k, inj.mark, LOG_ECC):
                assert record.index < NUM_TRACK, f"kh_rel record index {record.index}"
    bench.paused = False


async def pkt_command(bench, bits, vi, chan, k=0):
    """The command line is written without a launch, hit, then launched by a CH_LAUNCH store alone."""
    async with Injection(bench, k, PKT_COMMAND[chan], bits) as inj:
        first = await bench.message_round(k, vi, vi, chan=chan)
        assert (first.state, first.code) == (R.ACKED, R.ST_OK), f"first launch ended {first.state}/{first.code}"

        # A mailbox launch ignores CH_DST_VA, so a marker value there finds the stored line
        marker = 0x5A5A_0000_0000 | vi << 8 | chan
        payload = bench.unique(k, vi)
        line = payload + bytes(64 - len(payload)) + marker.to_bytes(8, "little")
        resp = await bench.host(k).write(R.chan_addr(vi, chan, R.CH_PAYLOAD), line)
        assert resp == 0, f"payload and CH_DST_VA store answered {resp}"
        found = inj.array.find(marker, bits=48)
        assert found == [vi], f"CH_DST_VA of VI {vi} channel {chan} found in words {found}"
        inj.flip(vi)
        word = R.launch_word(NODES[1 - k], vi, len(payload), True)
        resp = await bench.host(k).write(R.chan_addr(vi, chan, R.CH_LAUNCH), word.to_bytes(4, "little"))
        assert resp == 0, f"CH_LAUNCH store answered {resp}"

        deadline = bench.cycle + 20000
        while True:
            value, resp = await bench.read64(k, R.chan_addr(vi, chan, R.CH_STATUS))
            state, code, count = value & 7, (value >> 8) & 0xFF, value >> 16
            if state != R.ONGOING and (state, count) != (first.state, first.count):
                break
            if bench.cycle > deadline:
                raise Watchdog(f"VI {vi} channel {chan}: CH_STATUS {value:#x} after the launch")
            await bench.h.cycles(32)
        message = Message(k, vi, chan, vi, payload, first.count + 1, state, code, bench.cycle)
        if bits == 1:
            assert (state, code, count) == (R.ACKED, R.ST_OK, first.count + 1), f"launch ended {value:#x}"
            assert bench.in_ring(message) == 1
            bench.launch_counts[(k, vi, chan)] = count
            await inj.check_single()
            return
        assert (state, code, count) == (R.NACKED, R.ST_ECC, 0), f"CH_STATUS {value:#x}, expected NACKED ECC count 0"
        sent = bench.fabric.sent(src=k, after=inj.cycle, pred=lambda p: p.head["src_vi"] == vi)
        assert not sent, f"{len(sent)} packets left for the launch, first {sent[0]}"
        assert bench.in_ring(message) == 0
        await inj.check_double(index=vi * 4 + chan)
        await inj.check_no_teardown()

        # The VI stays enabled, and a launch with the whole command line works
        _, resp = await bench.host(k).read64(R.chan_addr(vi, chan, R.CH_STATUS))
        assert resp == 0, f"user read of VI {vi} answered {resp}"
        bench.launch_counts[(k, vi, chan)] = 0
        again = await bench.message_round(k, vi, vi, chan=chan)
        assert (again.state, again.code) == (R.ACKED, R.ST_OK), f"next launch ended {again.state}/{again.code}"
        assert bench.in_ring(again) == 1


async def served_job(bench, bits, vi=12, k=0):
    """The owner's job word is hit between its first source read and the READ_RESP packets.

    The job number is not seen at the ports, so the record's index is only checked to be below NUM_SERVED.
    """
    owner = 1 - k
    async with Injection(bench, owner, TX_JOB, bits) as inj:
        op = bench.post_pair(k, vi, vi, DESC_READ, 1 << 14, bench.rng)
        if bits == 2:
            bench.model.expect_status(op, R.ST_ECC)
        asid = asid_of(owner, vi)
        requests, hits, before = [], [], []

        def outstanding():
            memory = bench.memory(owner)
            return [r for r in memory.requests if not r.write and r.asid == asid and r.sent <= r.len]

        def on_request(packet):
            if packet.src == k and packet.opcode == pk.READ_REQ and packet.head["src_vi"] == vi and not requests:
                requests.append(packet.head)
                before.extend(inj.array.data(i) for i in range(inj.array.depth))
            return None

        def on_read(req):
            if requests and not hits and not req.write and req.asid == asid:
                hits.append(None)
                cocotb.start_soon(hit(requests[0]))

        async def hit(head):
            await bench.h.cycles(4)
            # The job's word changed after the READ_REQ left, and holds the read tag and the initiator's incarnation
            marked = set(inj.array.find(head["read_tag"], bits=32)) & set(inj.array.find(INCARNATIONS[k], bits=16))
            found = [i for i in sorted(marked) if inj.array.data(i) != before[i]]
            waiting = len(outstanding())
            hits[0] = (found, waiting)
            if len(found) == 1 and waiting:
                inj.flip(found[0])

        bench.intercepts.append(on_request)
        bench.memory(owner).on_ar.append(on_read)
        await bench.ring(k, vi)
        await bench.h.wait_for(lambda: hits and hits[0] is not None, 5000, "first source read of the job")
        bench.intercepts.remove(on_request)
        bench.memory(owner).on_ar.remove(on_read)
        found, waiting = hits[0]
        assert len(found) == 1, f"read tag {requests[0]['read_tag']:#x} found in job words {found}"
        assert waiting, "no source read outstanding at the flip"
        bench.log.info("served job word %d hit with %d source reads outstanding", found[0], waiting)
        await bench.wait_ops([op], 30000)
        if bits == 1:
            await inj.check_single()
            return
        records = await inj.check_double(index=False)
        assert all(r.index < NUM_SERVED for r in records), f"job index outside 0..{NUM_SERVED - 1}: {records[0]}"
        await inj.check_no_teardown()
        tag = requests[0]["read_tag"]
        errors = bench.fabric.sent(src=owner, opcode=pk.READ_ERR, pred=lambda p: p.head["read_tag"] == tag)
        assert len(errors) == 1, f"{len(errors)} READ_ERR for read tag {tag:#x}"
        assert errors[0].head["nack"] == R.ST_ECC and errors[0].head["dst_node"] == NODES[k], f"READ_ERR {errors[0]}"


# KH_REL ENTRIES IN USE


class FirstCopies:
    """Fabric hook on the packets of one VI: their first copies are dropped, or their ACKs held."""

    def __init__(self, bench, k, vi, action):
        self.bench = bench
        self.k = k
        self.vi = vi
        self.action = action  # "drop", "hold", or "watch" to note the keys only
        self.keys = []  # (index, generation) of each first copy, in send order
        self.packets = []

    def __enter__(self):
        self.bench.intercepts.append(self.hook)
        return self

    def __exit__(self, *exc):
        self.bench.intercepts.remove(self.hook)
        return False

    def hook(self, packet):
        head = packet.head
        if packet.src == self.k and head["src_vi"] == self.vi and head["opcode"] in (pk.MBX, pk.WRITE):
            if head["tag_attempt"]:
                return None
            self.keys.append(tag_key(head))
            self.packets.append(packet)
            return "drop" if self.action == "drop" else None
        if self.action == "hold" and packet.src == 1 - self.k and head["opcode"] == pk.ACK and tag_key(head) in self.keys:
            return ("delay", ACK_HOLD)
        return None

    def copies(self, key):
        return self.bench.requests.get((self.k,) + key, [])

    async def sent(self, count):
        await self.bench.h.wait_for(lambda: len(self.keys) >= count and self.packets[-1].complete, 4000, "first copies")
        await self.bench.h.cycles(20)


async def write_launch(bench, k, vi, chan, landing=True):
    """A packetizer write of 48 bytes to VI vi of the other node, checked by the model.

    With landing False the write may be dropped before it is sent, so its bytes are allowed, not expected.
    """
    dst = 1 - k
    asid = asid_of(dst, vi)
    serial = bench.launch_counts.get((k, vi, chan), 0)
    va = data_va(vi, WRITES_AREA + 0x100 * (4 * serial + chan) + 8, half=1)
    payload = bench.rng.randbytes(48)
    bench.memory(dst).map(asid, va, len(payload))
    if landing:
        bench.model.expect_launch(k, dst, vi, asid, va, payload)
    else:
        bench.model.launches.add((k, NODES[dst], vi, va, bytes(payload)))
        bench.model.allow(dst, asid, va, len(payload))
    return await bench.launch(k, vi, chan, vi, payload, va=va)


async def rel_track(bench, bits, vi=8, k=0):
    """Tracking word of a mailbox packet whose ACK is held, hit before the ACK reads it."""
    async with Injection(bench, k, REL_TRACK, bits) as inj:
        with FirstCopies(bench, k, vi, "hold") as first:
            message = await bench.launch(k, vi, 0, vi, bench.unique(k, vi))
            await first.sent(1)
            inj.flip(first.keys[0][0])
            await bench.settle(message)
        if bits == 1:
            assert (message.state, message.code) == (R.ACKED, R.ST_OK), f"message ended {message.state}/{message.code}"
            assert bench.in_ring(message) == 1
            await inj.check_single()
            return
        assert (message.state, message.code) == (R.NACKED, R.ST_ECC), f"message ended {message.state}/{message.code}"
        assert bench.in_ring(message) <= 1
        last = max(p.tail_cycle for p in first.copies(first.keys[0]))
        assert message.final_cycle >= last + ECC_GLOBALS["DRAIN"], f"ended at {message.final_cycle}, last copy at {last}"
        await inj.check_double()
        await inj.check_no_teardown()


async def rel_depart(bench, bits, vi=9, k=0):
    """Departure time of a mailbox packet whose first copy is lost, hit before its resend."""
    async with Injection(bench, k, REL_DEPART, bits) as inj:
        with FirstCopies(bench, k, vi, "drop") as first:
            message = await bench.launch(k, vi, 0, vi, bench.unique(k, vi))
            await first.sent(1)
            inj.flip(first.keys[0][0])
            await bench.settle(message)
        copies = first.copies(first.keys[0])
        if bits == 1:
            assert (message.state, message.code) == (R.ACKED, R.ST_OK), f"message ended {message.state}/{message.code}"
            assert bench.in_ring(message) == 1 and len(copies) >= 2
            await inj.check_single()
            return
        assert (message.state, message.code) == (R.TIMEOUT, R.ST_TIMEOUT), f"message ended {message.state}/{message.code}"
        assert bench.in_ring(message) == 0
        assert len(copies) == 1, f"{len(copies)} copies left, the resend should have expired"
        await inj.check_double()
        await inj.check_no_teardown()


async def rel_next(bench, bits, vi=10, k=0):
    """Four writes lose their first copies and wait on the wheel, and the link of the second is hit."""
    async with Injection(bench, k, REL_NEXT, bits) as inj:
        with FirstCopies(bench, k, vi, "drop") as first:
            messages = [await write_launch(bench, k, vi, chan) for chan in range(4)]
            await first.sent(4)
            inj.flip(first.keys[1][0])
            if bits == 2:
                for key in first.keys:
                    bench.fabric.resend.allow(k, key[0], WHEEL_CUT, inj.cycle, inj.cycle + WHEEL_CUT + 2048)
            for message in messages:
                await bench.settle(message)
        states = [(m.state, m.code) for m in messages]
        assert states == [(R.ACKED, R.ST_OK)] * 4, f"writes ended {states}"
        # The wheel may pop an entry one interval late, and a bad link adds up to 4096 + 4 * NUM_TRACK
        settings = bench.settings
        bound = settings["TIMEOUT"] + min(settings["TIMEOUT"], settings["BACKOFF_BASE"]) + 64
        if bits == 2:
            bound += 4096 + 4 * NUM_TRACK
        for key in first.keys:
            copies = first.copies(key)
            assert len(copies) >= 2, f"tag {key}: no resend"
            late = copies[1].head_cycle - copies[0].tail_cycle
            assert late <= bound, f"tag {key}: resent {late} cycles after the first copy, bound {bound}"
        if bits == 1:
            await inj.check_single()
            return
        await inj.check_double()
        await inj.check_no_teardown()


async def rel_path(bench, bits, vi=11, k=0):
    """Path word of a write whose first copy is lost, hit before its resend."""
    async with Injection(bench, k, REL_PATH, bits) as inj:
        with FirstCopies(bench, k, vi, "drop") as first:
            message = await write_launch(bench, k, vi, 0)
            await first.sent(1)
            inj.flip(first.keys[0][0])
            await bench.settle(message)
        assert (message.state, message.code) == (R.ACKED, R.ST_OK), f"write ended {message.state}/{message.code}"
        assert len(first.copies(first.keys[0])) >= 2, "no resend"
        if bits == 1:
            await inj.check_single()
            return
        await inj.check_double()
        await inj.check_no_teardown()


async def rel_write(bench, bits, ram, vi, k=0):
    """A 4 KiB WRITE whose ACKs are held, hit in the word of its message or of its VI.

    The flip waits for the last packet to leave, because a launch may rewrite the word without reading it.
    The message record is found through the cookie in the RDMA message table. The message number is not
    seen at the ports, so the record's index is only checked to be below NUM_MSG.
    """
    async with Injection(bench, k, ram, bits) as inj:
        op = bench.post_pair(k, vi, vi, DESC_WRITE, 1 << 12, bench.rng)
        packets = (op.remote_va + op.length - 1) // 1024 - op.remote_va // 1024 + 1
        if bits == 2 and ram is REL_MSG:
            bench.model.expect_status(op, R.ST_ECC)
        with FirstCopies(bench, k, vi, "hold") as first:
            await bench.ring(k, vi)
            await first.sent(packets)
            found = bench.array(k, TX_MSG).find(op.cookie) if ram is REL_MSG else [vi]
            assert len(found) == 1, f"cookie found in message table words {found}"
            inj.flip(found[0])
            if bits == 2 and ram is REL_COUNT:
                await inj.check_teardown(vi)
                await inj.check_double(vi=vi)
                assert op.record is None, f"record {op.record} for an op of a torn-down VI"
                return
            await bench.wait_ops([op], 40000)
        if bits == 1:
            await inj.check_single()
            return
        records = await inj.check_double(index=False)
        assert all(r.index < NUM_MSG for r in records), f"message index outside 0..{NUM_MSG - 1}: {records[0]}"
        await inj.check_no_teardown()


class HeldAcks:
    """Fabric hook that holds the ACKs of the given tag keys of node k for ACK_HOLD cycles."""

    def __init__(self, bench, k, keys, hold=ACK_HOLD, attempt=None):
        self.bench = bench
        self.k = k
        self.keys = keys
        self.hold = hold
        self.attempt = attempt
        self.held = []

    def __enter__(self):
        self.bench.intercepts.append(self.hook)
        return self

    def __exit__(self, *exc):
        self.bench.intercepts.remove(self.hook)
        return False

    def hook(self, packet):
        head = packet.head
        if packet.src != 1 - self.k or head["opcode"] != pk.ACK or tag_key(head) not in self.keys:
            return None
        if self.attempt is not None and head["tag_attempt"] != self.attempt:
            return None
        self.held.append(packet)
        return ("delay", self.hold)

    def arrival(self):
        return max(p.delivered_tail_cycle for p in self.held if p.delivered_tail_cycle is not None)


async def rel_dynamic(bench, bits, vi=8, k=0):
    """Dynamic word of a mailbox packet written by its resend, hit while the ACK of the resend is held."""
    async with Injection(bench, k, REL_DYN, bits) as inj:
        with FirstCopies(bench, k, vi, "drop") as first:
            message = await bench.launch(k, vi, 0, vi, bench.unique(k, vi))
            await first.sent(1)
            key = first.keys[0]
            with HeldAcks(bench, k, [key], attempt=1) as held:
                await bench.h.wait_for(lambda: len(first.copies(key)) >= 2 and first.copies(key)[1].complete, 4000, "resend")
                await bench.h.cycles(20)
                inj.flip(key[0])
                await bench.settle(message)
        if bits == 1:
            assert (message.state, message.code) == (R.ACKED, R.ST_OK), f"message ended {message.state}/{message.code}"
            assert bench.in_ring(message) == 1
            await inj.check_single()
            return
        assert (message.state, message.code) == (R.NACKED, R.ST_ECC), f"message ended {message.state}/{message.code}"
        assert bench.in_ring(message) <= 1
        # The answer that read the word decided the failure, and the completion waits DRAIN after it
        assert held.held, "the resend's ACK was never sent"
        decided = held.arrival()
        assert message.final_cycle >= decided + ECC_GLOBALS["DRAIN"], f"ended at {message.final_cycle}, failure at {decided}"
        await inj.check_double(index=key[0])
        await inj.check_no_teardown()


async def rel_owner(bench, bits, vi=9, k=0):
    """Owner copy of a mailbox packet whose ACK is held.

    The copy is read only while the static word is lost, so one bit is paired with two in the static word
    and the failure must still reach the launching channel. Two bits in the copy alone are never read.
    """
    async with Injection(bench, k, REL_OWNER, bits) as inj:
        static = bench.array(k, REL_TRACK)
        with FirstCopies(bench, k, vi, "hold") as first:
            message = await bench.launch(k, vi, 1, vi, bench.unique(k, vi))
            await first.sent(1)
            entry = first.keys[0][0]
            inj.flip(entry)
            if bits == 1:
                static.flip(entry, 2)
            await bench.settle(message)
        if bits == 2:
            assert (message.state, message.code) == (R.ACKED, R.ST_OK), f"message ended {message.state}/{message.code}"
            corrected, uncorrected, _ = await inj.counts()
            assert uncorrected == 0, f"{inj.ram.name}: ECC_UNCORRECTED rose by {uncorrected} with the static word good"
            await inj.check_no_teardown()
            return
        assert (message.state, message.code) == (R.NACKED, R.ST_ECC), f"message ended {message.state}/{message.code}"
        assert bench.in_ring(message) <= 1
        last = max(p.tail_cycle for p in first.copies(first.keys[0]))
        assert message.final_cycle >= last + ECC_GLOBALS["DRAIN"], f"ended at {message.final_cycle}, last copy at {last}"
        corrected, _, _ = await inj.counts()
        assert corrected >= 1, f"{inj.ram.name}: ECC_CORRECTED did not rise"
        await inj.check_double(index=entry)
        await inj.check_no_teardown()


async def rel_next_pipe(bench, bits, vi=10, k=0):
    """Four writes lose their first copies. After the first lazy pop the pipeline links them again, and the
    link of the second is hit in the pipeline's next-pointer RAM."""
    settings = bench.settings
    async with Injection(bench, k, REL_NEXT_PIPE, bits) as inj:
        with FirstCopies(bench, k, vi, "drop") as first:
            messages = [await write_launch(bench, k, vi, chan) for chan in range(4)]
            await first.sent(4)
            # Popped and linked again by the pipeline at min(TIMEOUT, BACKOFF_BASE), resent at TIMEOUT
            last = first.packets[-1].head_cycle
            await bench.h.until(last + min(settings["TIMEOUT"], settings["BACKOFF_BASE"]) + 150)
            early = [key for key in first.keys if len(first.copies(key)) > 1]
            assert not early, f"resent before the flip: {early}"
            inj.flip(first.keys[1][0])
            if bits == 2:
                for key in first.keys:
                    bench.fabric.resend.allow(k, key[0], WHEEL_CUT, inj.cycle, inj.cycle + WHEEL_CUT + 2048)
            for message in messages:
                await bench.settle(message)
        states = [(m.state, m.code) for m in messages]
        assert states == [(R.ACKED, R.ST_OK)] * 4, f"writes ended {states}"
        for key in first.keys:
            assert len(first.copies(key)) >= 2, f"tag {key}: no resend"
        if bits == 1:
            await inj.check_single()
            return
        await inj.check_double()
        await inj.check_no_teardown()


async def rel_message_copy(bench, bits, vi=13, k=0):
    """Generation copy of a message record. It is read only while the record is lost, so one bit is paired
    with two in the record. Two bits in the copy alone are never read."""
    async with Injection(bench, k, REL_MSG_GEN, bits) as inj:
        record = bench.array(k, REL_MSG)
        op = bench.post_pair(k, vi, vi, DESC_WRITE, 1 << 12, bench.rng)
        packets = (op.remote_va + op.length - 1) // 1024 - op.remote_va // 1024 + 1
        if bits == 1:
            bench.model.expect_status(op, R.ST_ECC)
        with FirstCopies(bench, k, vi, "hold") as first:
            await bench.ring(k, vi)
            await first.sent(packets)
            found = bench.array(k, TX_MSG).find(op.cookie)
            assert len(found) == 1, f"cookie found in message table words {found}"
            inj.flip(found[0])
            if bits == 1:
                record.flip(found[0], 2)
            await bench.wait_ops([op], 40000)
        await inj.check_no_teardown()
        if bits == 2:
            assert op.record["status"] == R.ST_OK, f"record status {op.record['status']}"
            _, uncorrected, _ = await inj.counts()
            assert uncorrected == 0, f"{inj.ram.name}: ECC_UNCORRECTED rose by {uncorrected} with the record good"
            return
        corrected, _, _ = await inj.counts()
        assert corrected >= 1, f"{inj.ram.name}: ECC_CORRECTED did not rise"
        records = await inj.check_double(index=False)
        assert all(r.index < NUM_MSG for r in records), f"message index outside 0..{NUM_MSG - 1}: {records[0]}"


async def rel_launched(bench, bits, vi=14, k=0):
    """Launched count of a VI with two writes whose ACKs are held, hit before a third launch reads it."""
    async with Injection(bench, k, REL_LAUNCHED, bits) as inj:
        with FirstCopies(bench, k, vi, "hold") as first:
            messages = [await write_launch(bench, k, vi, chan) for chan in range(2)]
            await first.sent(2)
            inj.flip(vi)
            messages.append(await write_launch(bench, k, vi, 2, landing=bits == 1))
            if bits == 1:
                for message in messages:
                    await bench.settle(message)
                states = [(m.state, m.code) for m in messages]
                assert states == [(R.ACKED, R.ST_OK)] * 3, f"writes ended {states}"
                await inj.check_single()
                return
            done = await td_wait(bench, k, vi)
        later = bench.fabric.sent(src=k, after=done, pred=lambda p: p.head["src_vi"] == vi and p.opcode in (pk.WRITE, pk.MBX))
        assert not later, f"{len(later)} packets of VI {vi} left after its teardown was done, first {later[0]}"
        for message in messages:
            await bench.settle(message)
            assert (message.state, message.code) in ((R.NACKED, R.ST_ECC), (R.ACKED, R.ST_OK)), f"{message}: {message.state}/{message.code}"
        await inj.check_teardown(vi)
        await inj.check_double(vi=vi)


async def td_wait(bench, k, vi, timeout=20000):
    """Poll TD_STATUS until the teardown of vi is done. Returns the cycle it was seen done."""
    deadline = bench.cycle + timeout
    while True:
        td = await bench.td_status(k)
        if not td & TD_BUSY and (td >> 8) & 0xFF == vi and td & TD_DONE:
            return bench.cycle
        if bench.cycle > deadline:
            raise Watchdog(f"no teardown of VI {vi} done, TD_STATUS {td:#x}")
        await bench.h.cycles(16)


async def td_start(bench, k, vi):
    resp = await bench.host(k).write64(R.TD_START, vi, PRIV)
    assert resp == 0, f"TD_START of VI {vi} refused"
    bench.torn_down.add((k, vi))
    bench.model.vis[(k, vi)].enabled = False
    return bench.cycle


async def rel_teardown_copy(bench, bits, ram, vi, k=0):
    """Teardown copy of a count of a VI with writes whose ACKs are held, read by a TD_START of the VI."""
    async with Injection(bench, k, ram, bits) as inj:
        with FirstCopies(bench, k, vi, "hold") as first:
            for chan in range(2):
                await write_launch(bench, k, vi, chan)
            await first.sent(2)
            inj.flip(vi)
            await td_start(bench, k, vi)
            done = await td_wait(bench, k, vi)
        td = await bench.td_status(k)
        assert not td & TD_ECC, f"TD_STATUS {td:#x} shows an ECC teardown after TD_START"
        later = bench.fabric.sent(src=k, after=done, pred=lambda p: p.head["src_vi"] == vi and p.opcode in (pk.WRITE, pk.MBX))
        assert not later, f"{len(later)} packets of VI {vi} left after its teardown was done, first {later[0]}"
        if bits == 1:
            corrected, uncorrected, _ = await inj.counts()
            assert corrected >= 1 and uncorrected == 0, f"{ram.name}: corrected {corrected}, uncorrected {uncorrected}"
            return
        # The VI is torn down by TD_START, not by the error, so the record names VI 0
        await inj.check_double(vi=0, index=vi)


async def tx_reply(bench, bits, vi=15, k=0):
    """Reply word of a served 64 KiB read, hit while the job runs. A TD_START of the owner VI then ends the
    job with a READ_ERR PROT, which is built from the reply word, or from the job's table word after two bits."""
    owner = 1 - k
    async with Injection(bench, owner, TX_REPLY, bits) as inj:
        op = bench.post_pair(k, vi, vi, DESC_READ, 1 << 16, bench.rng)
        bench.model.expect_status(op, R.ST_PROT)
        asid = asid_of(owner, vi)
        requests = []

        def on_request(packet):
            if packet.src == k and packet.opcode == pk.READ_REQ and packet.head["src_vi"] == vi and not requests:
                requests.append(packet.head)
            return None

        bench.intercepts.append(on_request)
        await bench.ring(k, vi)
        await bench.h.wait_for(
            lambda: requests and any(not r.write and r.asid == asid for r in bench.memory(owner).requests), 5000, "job source read"
        )
        bench.intercepts.remove(on_request)
        tag = requests[0]["read_tag"]
        found = inj.array.find(tag, bits=32)
        assert len(found) == 1, f"read tag {tag:#x} found in reply words {found}"
        inj.flip(found[0])
        await td_start(bench, owner, vi)
        await td_wait(bench, owner, vi)
        await bench.wait_ops([op], 30000)
        errors = bench.fabric.sent(src=owner, opcode=pk.READ_ERR, pred=lambda p: p.head["read_tag"] == tag)
        assert len(errors) == 1, f"{len(errors)} READ_ERR for read tag {tag:#x}"
        head = errors[0].head
        want = {"nack": R.ST_PROT, "dst_node": NODES[k], "dst_vi": vi, "peer_inc": INCARNATIONS[k]}
        wrong = {name: head[name] for name, value in want.items() if head[name] != value}
        assert not wrong, f"READ_ERR fields {wrong}, expected {want}"
        corrected, uncorrected, _ = await inj.counts()
        if bits == 1:
            assert corrected >= 1 and uncorrected == 0, f"{inj.ram.name}: corrected {corrected}, uncorrected {uncorrected}"
            return
        records = await inj.check_double(vi=0, index=found[0])
        assert len(records) == 1


# Timers of test_ecc_double_copies and the OP_DEADLINE that the rule under Global registers gives
# for them at NUM_TRACK. Two attempts without backoff growth and a short read timeout keep the
# deadline near 70,000 cycles. The DRAIN rule keeps M below D / 2 - W - H.
DOUBLE_COPY_GLOBALS = dict(ECC_GLOBALS, BACKOFF_MAX=0, RETRY_LIMIT=2, READ_TIMEOUT=5000)


def deadline_rule(settings=DOUBLE_COPY_GLOBALS):
    t, b, r, d = settings["TIMEOUT"], settings["BACKOFF_BASE"], settings["RETRY_LIMIT"], settings["DRAIN"]
    m = d // 2 - settings["FABRIC_LAT"] - settings["RX_HOLD"]
    attempt = t + d // 2 + (r + 1) * b * (1 << settings["BACKOFF_MAX"]) + 32 * NUM_TRACK + NUM_TRACK // 8 * (d // 2 + m)
    return settings["READ_TIMEOUT"] + m + 2 * d + min(t, b) + 4096 + 4 * NUM_TRACK + r * attempt


OP_DEADLINE = 72000
DEADLINE_SLACK = 512 + 4 * NUM_VI + 4  # rounding of the stamps and one sweep of the channels


async def set_deadline(bench):
    assert OP_DEADLINE > deadline_rule(), f"OP_DEADLINE {OP_DEADLINE} breaks the rule {deadline_rule()}"
    for k in range(2):
        resp = await bench.host(k).write(R.global_addr("OP_DEADLINE"), OP_DEADLINE.to_bytes(8, "little"), PRIV)
        assert resp == 0, f"nic{k} OP_DEADLINE write refused"
        value, _ = await bench.read64(k, R.global_addr("OP_DEADLINE"))
        assert value == OP_DEADLINE, f"nic{k} OP_DEADLINE reads {value}"


async def rel_owner_both(bench, vi=18, k=0):
    """Two bits in the static word and two in its owner copy of a mailbox packet whose ACK is held.

    The packet must still end once, at its own channel, with ECC. Nothing reaches the channel from
    kh_rel, so it ends at its deadline.
    """
    async with Injection(bench, k, REL_OWNER, 2) as inj:
        static = bench.array(k, REL_TRACK)
        with FirstCopies(bench, k, vi, "hold") as first:
            store = bench.cycle
            message = await bench.launch(k, vi, 2, vi, bench.unique(k, vi))
            await first.sent(1)
            entry = first.keys[0][0]
            inj.flip(entry)
            static.flip(entry, 2)
            await bench.settle(message, timeout=OP_DEADLINE + 20000)
        assert (message.state, message.code) == (R.NACKED, R.ST_ECC), f"message ended {message.state}/{message.code}"
        # The poll that sees the end comes at most one poll after it
        head = first.packets[0].head_cycle
        assert message.final_cycle > store + OP_DEADLINE, f"ended at {message.final_cycle}, store at {store}"
        assert message.final_cycle <= head + OP_DEADLINE + DEADLINE_SLACK + 100, f"ended at {message.final_cycle}, first copy at {head}"
        assert bench.in_ring(message) <= 1
        for chan in (0, 1, 3):
            value, resp = await bench.read64(k, R.chan_addr(vi, chan, R.CH_STATUS))
            assert value & 7 == R.IDLE, f"channel {vi}.{chan} of no launch shows state {value & 7}"
        await inj.check_double(index=entry, once=False, other_node=False)
        await inj.check_no_teardown()


async def rel_message_both(bench, vi=19, k=0):
    """Two bits in a message record and two in its generation copy, for a 4 KiB WRITE whose ACKs are held.
    The WRITE must end once with ECC, at its deadline in kh_tx, and its record carries a zero cookie, index and
    length, as the ECC table gives for a record lost with its generation copy."""
    async with Injection(bench, k, REL_MSG_GEN, 2) as inj:
        record = bench.array(k, REL_MSG)
        op = bench.post_pair(k, vi, vi, DESC_WRITE, 1 << 12, bench.rng)
        packets = (op.remote_va + op.length - 1) // 1024 - op.remote_va // 1024 + 1
        bench.model.expect_status(op, R.ST_ECC)
        bench.model.expect_fields(op, cookie=0, index=0, length=0, opcode=None)
        with FirstCopies(bench, k, vi, "hold") as first:
            await bench.ring(k, vi)
            await first.sent(packets)
            found = bench.array(k, TX_MSG).find(op.cookie)
            assert len(found) == 1, f"cookie found in message table words {found}"
            inj.flip(found[0])
            record.flip(found[0], 2)
            await bench.wait_ops([op], OP_DEADLINE + 40000)
        # The deadline starts at the final count, after the last packet took its tag and no later than its first copy
        last = first.packets[-1].head_cycle
        assert bench.cycle > last + OP_DEADLINE - ECC_GLOBALS["DRAIN"] // 2, f"record seen at {bench.cycle}, last packet at {last}"
        await inj.check_double(index=False, once=False, other_node=False)
        await inj.check_no_teardown()


async def rel_job_both(bench, vi=20, k=0):
    """Two bits in the message record and two in the generation copy of a served job at the owner, while
    the ACKs of its READ_RESP packets are held.

    The data lands, so the READ ends OK. The job gets no done from kh_rel and must still end once, at its
    deadline, with one READ_ERR ECC to the initiator, which finds the chunk closed.
    """
    owner = 1 - k
    async with Injection(bench, owner, REL_MSG_GEN, 2) as inj:
        record = bench.array(owner, REL_MSG)
        op = bench.post_pair(k, vi, vi, DESC_READ, 1 << 13, bench.rng)
        packets = (op.local_va + op.length - 1) // 1024 - op.local_va // 1024 + 1
        requests, resps = [], []

        def hook(packet):
            head = packet.head
            if packet.src == k and packet.opcode == pk.READ_REQ and head["src_vi"] == vi and not requests:
                requests.append(head)
            elif packet.src == owner and packet.opcode == pk.READ_RESP and requests and head["read_tag"] == requests[0]["read_tag"]:
                if not head["tag_attempt"]:
                    resps.append(packet)
            elif packet.src == k and packet.opcode == pk.ACK and tag_key(head) in [tag_key(p.head) for p in resps]:
                return ("delay", ACK_HOLD)
            return None

        bench.intercepts.append(hook)
        try:
            await bench.ring(k, vi)
            await bench.h.wait_for(lambda: len(resps) >= packets and resps[-1].complete, 8000, "READ_RESP first copies")
            tag = requests[0]["read_tag"]
            # Reply word, low bits first: read tag 32, incarnation 16, PDID 16, VI 8, node 16
            reply = bench.array(owner, TX_REPLY)
            want = tag | INCARNATIONS[k] << 32 | vi << 64 | NODES[k] << 72
            mask = (1 << 48) - 1 | 0xFF << 64 | 0xFFFF << 72
            found = [i for i in range(reply.depth) if reply.data(i) & mask == want]
            assert len(found) == 1, f"read tag {tag:#x} found in reply words {found}"
            entry = NUM_MSG + found[0]
            inj.flip(entry)
            record.flip(entry, 2)
            await bench.wait_ops([op], 40000)
        finally:
            bench.intercepts.remove(hook)
        assert op.record["status"] == R.ST_OK, f"READ ended with status {op.record['status']}"

        def errors():
            return bench.fabric.sent(src=owner, opcode=pk.READ_ERR, pred=lambda p: p.head["read_tag"] == tag)

        await bench.h.wait_for(lambda: errors(), OP_DEADLINE + 20000, "READ_ERR at the job's deadline")
        await bench.h.cycles(4 * (NUM_MSG + NUM_SERVED) + 1000)
        sent = errors()
        assert len(sent) == 1, f"{len(sent)} READ_ERR for read tag {tag:#x}"
        head = sent[0].head
        want = {"nack": R.ST_ECC, "dst_node": NODES[k], "dst_vi": vi, "peer_inc": INCARNATIONS[k]}
        wrong = {name: head[name] for name, value in want.items() if head[name] != value}
        assert not wrong, f"READ_ERR fields {wrong}, expected {want}"
        last = resps[-1].head_cycle
        assert sent[0].head_cycle > last + OP_DEADLINE - ECC_GLOBALS["DRAIN"] // 2, f"READ_ERR at {sent[0].head_cycle}, last packet at {last}"
        await inj.check_double(index=False, once=False, other_node=False)
        await inj.check_no_teardown()


async def double_copies_together(bench):
    """The three double losses at once, each ended by its owner's deadline: the mailbox message from
    nic0, the WRITE from nic1 and the served job at nic1. The two at nic1 share the RAM code, so
    each accepts the other's records."""
    await set_deadline(bench)
    bodies = (rel_owner_both(bench, k=0), rel_message_both(bench, k=1), rel_job_both(bench, k=0))
    tasks = [cocotb.start_soon(body) for body in bodies]
    errors = []
    for task in tasks:
        try:
            await task
        except AssertionError as error:
            errors.append(str(error))
    assert not errors, "; ".join(errors)


def rel_word_steps(bench, bits):
    return [
        ("0x10 dynamic tracking word", lambda: rel_dynamic(bench, bits)),
        ("0x10 owner copy", lambda: rel_owner(bench, bits)),
        ("0x13 pipeline timer link", lambda: rel_next_pipe(bench, bits)),
        ("0x14 message generation copy", lambda: rel_message_copy(bench, bits)),
        ("0x15 launched count", lambda: rel_launched(bench, bits)),
        ("0x15 launched count, teardown copy", lambda: rel_teardown_copy(bench, bits, REL_LAUNCHED_TD, 16)),
        ("0x15 freed count, teardown copy", lambda: rel_teardown_copy(bench, bits, REL_FREED_TD, 17)),
        ("0x22 served read reply word", lambda: tx_reply(bench, bits)),
    ]


async def path_not_charged(bench, vis=(18, 19, 20, 21), k=0, target=1):
    """Writes whose first copies on one path are all lost, with the path word of one of them lost too.

    PATH_FAIL_CNT is set to the number of copies lost on the path, so the path fails only if the timeout
    that read the bad word is counted against it. One more lost copy then fails the path.
    """
    dropped = []

    def hook(packet):
        head = packet.head
        if packet.src == k and head["opcode"] == pk.WRITE and head["src_vi"] in vis and head["tag_attempt"] == 0:
            if head["path"] == target:
                dropped.append(packet)
                return "drop"
        return None

    bench.intercepts.append(hook)
    async with Injection(bench, k, REL_PATH, 2) as inj:
        start = bench.cycle
        messages = [await write_launch(bench, k, vi, chan) for vi in vis for chan in range(4)]
        firsts = lambda: bench.fabric.sent(src=k, after=start, pred=lambda p: p.head["src_vi"] in vis and p.head["tag_attempt"] == 0)
        await bench.h.wait_for(lambda: len(firsts()) >= len(messages), 4000, "first copies")
        timeout_first = min(p.head_cycle for p in dropped) + bench.settings["TIMEOUT"]
        assert bench.cycle < timeout_first - 100, f"launches took until cycle {bench.cycle}, first timeout at {timeout_first}"
        count = len(dropped)
        assert count >= 2, f"only {count} first copies on path {target}"
        resp = await bench.host(k).write64(R.global_addr("PATH_FAIL_CNT"), count, PRIV)
        assert resp == 0
        inj.flip(dropped[0].head["tag_index"])
        for message in messages:
            await bench.settle(message)
        states = [(m.state, m.code) for m in messages]
        assert states == [(R.ACKED, R.ST_OK)] * len(messages), f"writes ended {states}"
        status = await bench.read_global(k, "PATH_STATUS")
        assert not (status >> target) & 1, f"path {target} failed after {count} lost copies, one of them with a lost path word"
        await inj.check_double(index=dropped[0].head["tag_index"])

        # One more lost copy on the path makes the count
        more = []
        chan = 0
        while len(dropped) == count:
            assert len(more) < 8, f"no further write went on path {target}"
            more.append(await write_launch(bench, k, vis[0], chan))
            await bench.settle(more[-1])
            chan = (chan + 1) % 4
        deadline = bench.cycle + 2 * bench.settings["TIMEOUT"]
        while not (await bench.read_global(k, "PATH_STATUS") >> target) & 1:
            assert bench.cycle < deadline, f"path {target} not failed after {count + 1} lost copies"
            await bench.h.cycles(64)
    bench.intercepts.remove(hook)


async def drain_hold(bench, vi=8, k=0, burn_vis=range(9, 17)):
    """A resend copy of a tracked write waits in the sender for want of credits, longer than DRAIN, while
    its dynamic word is lost. The write must end NACKED with ECC and no copy may leave after that."""
    settings = bench.settings
    fabric = bench.fabric
    hold = settings["TIMEOUT"] + 600
    async with Injection(bench, k, REL_DYN, 2) as inj:
        # Credits kept back and used up one write at a time, so that exactly the first copy of the write still fits
        fabric.withhold_credits(k, vcs=(0,))
        burners = []
        slots = [(vi_burn, chan) for vi_burn in burn_vis for chan in range(4)]
        while fabric.ports[k].credits[0] > 3:
            assert slots, f"{fabric.ports[k].credits[0]} VC0 credits left after {len(burners)} writes"
            sent = len(fabric.sent(src=k))
            burners.append(await write_launch(bench, k, *slots.pop(0)))
            await bench.h.wait_for(lambda: len(fabric.sent(src=k)) > sent, 2000, "a write on the port")
            await bench.h.cycles(4)
        assert fabric.ports[k].credits[0] >= 2, f"only {fabric.ports[k].credits[0]} VC0 credits left for the write"
        with FirstCopies(bench, k, vi, "watch") as first:
            with HeldAcks(bench, k, first.keys, hold=hold):
                message = await write_launch(bench, k, vi, 0)
                await first.sent(1)
                key = first.keys[0]
                await bench.h.until(first.packets[0].head_cycle + settings["TIMEOUT"] + 200)
                assert len(first.copies(key)) == 1, "the resend left although no credit was returned"
                inj.flip(key[0])
                deadline = inj.cycle + hold + 3 * settings["DRAIN"]
                seen = None
                while bench.cycle < deadline:
                    value, resp = await bench.read64(k, R.chan_addr(vi, 0, R.CH_STATUS))
                    if value & 7 != R.ONGOING:
                        seen = bench.cycle
                        break
                    await bench.h.cycles(8)
                fabric.give_credits(k)
                await bench.settle(message)
                if seen is None:
                    seen = message.final_cycle
        for burner in burners:
            await bench.settle(burner)
        await bench.h.cycles(2 * settings["DRAIN"])
        assert (message.state, message.code) == (R.NACKED, R.ST_ECC), f"write ended {message.state}/{message.code}"
        copies = first.copies(key)
        late = [p for p in copies if p.head_cycle >= seen]
        landed = [p for p in copies if p.fate == "delivered" and p.delivered_head_cycle >= seen]
        bench.log.info(
            "write tag %s: copies left at %s, completion seen at %d", key, [p.head_cycle for p in copies], seen
        )
        assert not late and not landed, (
            f"a copy of the write left at {[p.head_cycle for p in late]} and landed at "
            f"{[p.delivered_head_cycle for p in landed]}, after its completion was seen at {seen}"
        )
        await inj.check_double(index=key[0])


SLOW_READ = 3000  # extra latency of the halted job's source reads


FAKE_NODE = 0x0C  # a node with no fabric port
FAKE_INC = 0x3C3


def fake_read(dst_vi, index, va, length=64):
    """A READ_REQ from FAKE_NODE. The initiator cannot send more reads than the owner has job slots."""
    fields = {
        "opcode": pk.READ_REQ,
        "dst_node": NODES[1],
        "src_node": FAKE_NODE,
        "dst_vi": dst_vi,
        "src_vi": 0,
        "pdid": PDID,
        "path": index % 4,
        "tag": pk.make_tag(index, 5),
        "va": va,
        "aux_va": 0x4000,
        "len": length,
        "inc": FAKE_INC,
        "read_tag": index,
    }
    return pk.as_ints(pk.build(fields))


async def served_reuse(bench, k=0, victim=8, vis=range(8, 24), fake_vi=24, gap=128):
    """Every served job slot of the owner busy with a 64 KiB READ, and the job word of one of them lost while
    its source reads, slowed in memory, are outstanding. READ_REQs from a third node then arrive one every
    gap cycles. They must be refused NACK BUSY until every source read of the halted job has returned.
    """
    owner = 1 - k
    memory = bench.memory(owner)
    async with Injection(bench, owner, TX_JOB, 2) as inj:
        ops = {vi: bench.post(k, vi, DESC_READ, 1 << 16, bench.buffer(k, vi, 0, 0), bench.buffer(owner, vi, 1, 0), vi) for vi in vis}
        bench.model.expect_status(ops[victim], R.ST_ECC)
        start = ops[victim].remote_va
        asid = asid_of(owner, victim)
        source = bench.buffer(owner, fake_vi, 1, 0)
        bench.fill(owner, fake_vi, source, 64)
        bench.model.foreign.add((owner, FAKE_NODE))
        reads = []  # [AR, last R] of the victim's source reads
        requests = {}

        def on_read(req):
            if req.write or req.asid != asid or not start <= req.addr < start + (1 << 16):
                return
            reads.append(bench.fabric.resend.reads[owner][-1])
            cocotb.start_soon(slow(req))

        async def slow(req):
            req.ready_cycle += SLOW_READ

        def on_request(packet):
            head = packet.head
            if packet.src == k and packet.opcode == pk.READ_REQ and head["tag_attempt"] == 0:
                requests.setdefault(head["src_vi"], head)
            return None

        def answers(node, key):
            return [
                a
                for a in bench.fabric.sent(src=owner)
                if a.opcode in (pk.ACK, pk.NACK) and a.head["dst_node"] == node and tag_key(a.head) == key
            ]

        def taken(vi):
            return vi in requests and any(a.opcode == pk.ACK for a in answers(NODES[k], tag_key(requests[vi])))

        before = [inj.array.data(i) for i in range(inj.array.depth)]
        memory.on_ar.append(on_read)
        bench.intercepts.append(on_request)
        try:
            # The victim's job alone first, so its word is the only one that changed
            await bench.ring(k, victim)
            await bench.h.wait_for(lambda: len(reads) >= 2, 5000, "source reads of the victim job")
            found = [i for i in range(inj.array.depth) if inj.array.data(i) != before[i]]
            assert len(found) == 1, f"job words {found} changed with one job running"
            for vi in vis:
                if vi != victim:
                    await bench.ring(k, vi)
            await bench.h.wait_for(lambda: all(taken(vi) for vi in vis), 20000, "every job slot taken")
            outstanding = [r for r in reads if r[1] is None]
            assert outstanding, "no source read of the victim outstanding"
            inj.flip(found[0])

            # Third-node READ_REQs until one is taken
            replies = []
            for index in range(200):
                bench.fabric.inject(owner, fake_read(fake_vi, index, source))
                await bench.h.cycles(gap)
                replies = answers(FAKE_NODE, (index, 5))
                if any(a.opcode == pk.ACK for a in replies):
                    break
            await bench.wait_ops(list(ops.values()), 150000)
        finally:
            memory.on_ar.remove(on_read)
            bench.intercepts.remove(on_request)

        returned = max(r[1] for r in outstanding)
        refused = [a for a in bench.fabric.sent(src=owner, opcode=pk.NACK) if a.head["dst_node"] == FAKE_NODE]
        accepted = [a for a in replies if a.opcode == pk.ACK]
        others = [op.record_cycle for vi, op in ops.items() if vi != victim]
        bench.log.info(
            "halted job word %d: flip at %d, its source reads back at %d; %d third-node READ_REQs refused, one taken at %s;"
            " first other READ done at %d",
            found[0], inj.cycle, returned, len(refused), accepted[0].head_cycle if accepted else None, min(others),
        )
        assert all(a.head["nack"] == pk.N_BUSY for a in refused), f"third-node READ_REQ refused with {refused[0]}"
        assert refused, "no third-node READ_REQ was refused BUSY, so not every job slot was busy"
        assert accepted, "no third-node READ_REQ was taken"
        assert min(others) > accepted[0].head_cycle, f"another READ ended at {min(others)}, so its slot may have been the one taken"
        assert accepted[0].head_cycle > returned, (
            f"third-node READ_REQ taken at {accepted[0].head_cycle}, the halted job's last source read returned at {returned}"
        )
        await inj.check_double(index=False)
        await inj.check_no_teardown()


def rel_steps(bench, bits):
    return [
        ("0x10 tracking word", lambda: rel_track(bench, bits)),
        ("0x11 departure time", lambda: rel_depart(bench, bits)),
        ("0x13 timer link", lambda: rel_next(bench, bits)),
        ("0x14 message record", lambda: rel_write(bench, bits, REL_MSG, 13)),
        ("0x15 freed count", lambda: rel_write(bench, bits, REL_COUNT, 14)),
        ("0x16 path of the last copy", lambda: rel_path(bench, bits)),
    ]


# TESTS


async def run_steps(
    bench, steps, allowed=((R.ACKED, R.ST_OK),), statuses=(R.ST_OK,), mailbox_from=(0, 1), early=False, globals_=None
):
    """Background traffic, the steps, then the end checks. With early set, a failed step ends the test at once,
    for steps that leave an operation with no end."""
    await bench.setup(globals_)
    bench.start_background(mailbox_from)
    await bench.h.cycles(600)
    for title, body in steps:
        await bench.step(title, body)
    if early:
        bench.raise_failures()
    await bench.stop_background(allowed, statuses)
    bench.log_records.running = False
    await bench.finish(timeout=40000)
    for (k, vi), entries in bench.mailboxes.entries.items():
        assert len(entries) == len(set(entries)), f"nic{k} VI {vi}: a message is in its ring twice"
    # The log is read often enough never to fill, so LOG_OVERFLOW holds only the uncorrectable errors that a
    # unit found while its last record had not yet entered the log, such as two words of one entry read together
    for k in range(2):
        overflow = await bench.overflow(k)
        uncorrected = await bench.counter(k, "ECC_UNCORRECTED")
        logged = len(bench.log_records.since(k, 0, LOG_ECC))
        assert overflow == uncorrected - logged, (
            f"nic{k} LOG_OVERFLOW {overflow}, with {uncorrected} uncorrectable errors and {logged} type 6 records"
        )
    bench.raise_failures()


def single_steps(bench):
    steps = [
        ("0x01 context line", lambda: context_line(bench, 1)),
        ("0x08 PDID copy", lambda: pkt_pdid(bench, 1)),
        ("0x09 completion codes", lambda: pkt_code(bench, 1)),
        ("0x18 receive context", lambda: rx_context(bench, 1)),
        ("0x19 read chunk table", lambda: rx_chunk(bench, 1)),
        ("0x20 descriptor context", lambda: tx_doorbell(bench, 1, TX_CTX, 13)),
        ("0x20 descriptor pointers", lambda: tx_doorbell(bench, 1, TX_PTR, 14)),
        ("0x21 message table", lambda: tx_message(bench, 1)),
        ("0x28 mailbox context", lambda: mbx_context(bench, 1)),
    ]
    steps += [(f"0x29 {ram.name}", lambda ram=ram, vi=vi: mbx_pointer(bench, 1, ram, vi)) for ram, vi in zip(MBX_PTRS, range(17, 21))]
    steps += [("0x2A-0x2D dedup ways", lambda: dedup_ways(bench, 1))]
    steps += [(f"{ram.code:#04x} {ram.name}", lambda ram=ram, vi=vi: cq_ram(bench, 1, ram, vi)) for ram, vi in zip(CQ_RAMS, range(22, 28))]
    return steps


@cocotb.test()
async def test_ecc_single(dut):
    bench = EccBench(dut, seed=901, watchdog=200000)
    await run_steps(bench, single_steps(bench))


@cocotb.test()
async def test_ecc_double_context(dut):
    bench = EccBench(dut, seed=902, watchdog=200000)
    steps = [
        ("0x01 context line", lambda: context_line(bench, 2)),
        ("0x08 PDID copy", lambda: pkt_pdid(bench, 2)),
        ("0x18 receive context", lambda: rx_context(bench, 2)),
        ("0x20 descriptor context", lambda: tx_doorbell(bench, 2, TX_CTX, 13)),
        ("0x20 descriptor pointers", lambda: tx_doorbell(bench, 2, TX_PTR, 14)),
        ("0x28 mailbox context", lambda: mbx_context(bench, 2)),
    ]
    steps += [(f"0x29 {ram.name}", lambda ram=ram, vi=vi: mbx_pointer(bench, 2, ram, vi)) for ram, vi in zip(MBX_PTRS, range(17, 21))]
    await run_steps(bench, steps)


@cocotb.test()
async def test_ecc_double_cq(dut):
    bench = EccBench(dut, seed=903, watchdog=200000)
    steps = [(f"{ram.code:#04x} {ram.name}", lambda ram=ram, vi=vi: cq_ram(bench, 2, ram, vi)) for ram, vi in zip(CQ_RAMS, range(22, 28))]
    await run_steps(bench, steps)


@cocotb.test()
async def test_ecc_double_tables(dut):
    bench = EccBench(dut, seed=904, watchdog=200000)
    steps = [
        ("0x09 completion codes", lambda: pkt_code(bench, 2)),
        ("0x19 read chunk table", lambda: rx_chunk(bench, 2)),
        ("0x21 message table", lambda: tx_message(bench, 2)),
        ("0x2A-0x2D dedup ways", lambda: dedup_ways(bench, 2)),
    ]
    # Node 0 sends no background mailbox traffic, so no other message meets a poisoned set of node 1
    await run_steps(bench, steps, mailbox_from=(1,))


@cocotb.test()
async def test_ecc_single_rel(dut):
    bench = EccBench(dut, seed=906, watchdog=200000)
    await run_steps(bench, [("kh_rel free list", lambda: rel_free_list(bench, 1))])


@cocotb.test()
async def test_ecc_double_rel(dut):
    bench = EccBench(dut, seed=905, watchdog=200000)
    allowed = ((R.ACKED, R.ST_OK), (R.NACKED, R.ST_ECC), (R.TIMEOUT, R.ST_TIMEOUT))
    statuses = (R.ST_OK, R.ST_ECC, R.ST_TIMEOUT)
    await run_steps(bench, [("kh_rel free list", lambda: rel_free_list(bench, 2))], allowed, statuses)


@cocotb.test()
async def test_ecc_command(dut):
    bench = EccBench(dut, seed=907, watchdog=200000)
    steps = [
        ("0x0A command line, one bit", lambda: pkt_command(bench, 1, 8, 1)),
        ("0x0A command line, two bits", lambda: pkt_command(bench, 2, 9, 2)),
    ]
    await run_steps(bench, steps)


@cocotb.test()
async def test_ecc_served(dut):
    bench = EccBench(dut, seed=908, watchdog=200000)
    steps = [
        ("0x22 served read job, one bit", lambda: served_job(bench, 1, vi=12)),
        ("0x22 served read job, two bits", lambda: served_job(bench, 2, vi=13)),
    ]
    await run_steps(bench, steps)


@cocotb.test()
async def test_ecc_single_rel_live(dut):
    bench = EccBench(dut, seed=909, watchdog=200000)
    found = rel_arrays(bench.nic(0))
    bench.log.info("kh_rel SECDED arrays: %s", found)
    for ram in (REL_TRACK, REL_DEPART, REL_MSG, REL_COUNT, REL_PATH):
        assert ram.path in found, f"{ram.path} not among {found}"
    await run_steps(bench, rel_steps(bench, 1))


@cocotb.test()
async def test_ecc_double_rel_live(dut):
    bench = EccBench(dut, seed=910, watchdog=200000)
    await run_steps(bench, rel_steps(bench, 2))


@cocotb.test()
async def test_ecc_double_copies(dut):
    bench = EccBench(dut, seed=916, watchdog=300000)
    steps = [("0x10 and 0x14 words with both copies lost", lambda: double_copies_together(bench))]
    await run_steps(bench, steps, early=True, globals_=DOUBLE_COPY_GLOBALS)


@cocotb.test()
async def test_ecc_path_not_charged(dut):
    bench = EccBench(dut, seed=913, watchdog=200000)
    await bench.setup()
    await bench.step("0x16 timeout not charged to a path", lambda: path_not_charged(bench))
    await bench.finish(timeout=40000)
    bench.raise_failures()


@cocotb.test()
async def test_ecc_served_reuse(dut):
    bench = EccBench(dut, seed=915, watchdog=300000)
    # Retries enough for the late READ_REQ to outlast the halted job's slowed reads, and
    # D > 2 * (W + H + M) with M the slowed reads of up to 3,600 cycles
    await bench.setup(globals_={"RETRY_LIMIT": 12, "READ_TIMEOUT": 200000, "DRAIN": 8192})
    await bench.step("0x22 job slot reused after its source reads", lambda: served_reuse(bench))
    await bench.finish(timeout=60000)
    bench.raise_failures()


@cocotb.test()
async def test_ecc_drain_hold(dut):
    bench = EccBench(dut, seed=914, watchdog=200000)
    await bench.setup()
    await drain_hold(bench)
    await bench.finish(timeout=40000)


@cocotb.test()
async def test_ecc_single_rel_words(dut):
    bench = EccBench(dut, seed=911, watchdog=300000)
    await run_steps(bench, rel_word_steps(bench, 1))


@cocotb.test()
async def test_ecc_double_rel_words(dut):
    bench = EccBench(dut, seed=912, watchdog=300000)
    await run_steps(bench, rel_word_steps(bench, 2))
