import cocotb
from recovery_tb import RECOVERY_GLOBALS, RULE_GLOBALS, RecoveryBench, tag_key
from rdma_tb import asid_of, data_va

from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_WRITE

NUM_TRACK = 128
RETRY_LIMIT = 5
SOURCE_GLOBALS = dict(RECOVERY_GLOBALS, **RULE_GLOBALS, RETRY_LIMIT=RETRY_LIMIT)
READ_GROUP = 128  # bursts of one source read, against a backoff of at least 2 * NUM_TRACK

# Local and remote buffers share their offset in the line, so every packet of a WRITE reads lines of its own
WRITE_VI, WRITE_DST = 1, 2
WRITE_OFFSET = 0x10
WRITE_LENGTH = 8 << 10
TARGET = 3  # packet of the WRITE whose resends meet the source faults
SIBLINGS = (1, 6)  # packets of the same WRITE whose first copies are lost too
EARLY_VI, EARLY_DST = 3, 4
LATE_VI, LATE_DST = 5, 6
OTHER_LENGTH = 4 << 10
OTHER_LOST = (0, 2)  # packets of the other WRITEs whose first copies are lost


def retry_bound(settings):
    """The right side of the OP_DEADLINE rule for one operation with no read chunk, M at its D rule limit."""
    t, b, r, d = settings["TIMEOUT"], settings["BACKOFF_BASE"], settings["RETRY_LIMIT"], settings["DRAIN"]
    x = settings["BACKOFF_MAX"]
    m = d // 2 - settings["FABRIC_LAT"] - settings["RX_HOLD"]
    attempt = t + d // 2 + (r + 1) * b * (1 << x) + 32 * NUM_TRACK + NUM_TRACK // 8 * (d // 2 + m)
    return m + 2 * d + min(t, b) + 4096 + 4 * NUM_TRACK + r * attempt


def packet_starts(remote_va, length):
    """Destination VA of every packet of a WRITE, cut at destination 1 KiB boundaries."""
    starts = [remote_va]
    va = (remote_va // 1024 + 1) * 1024
    while va < remote_va + length:
        starts.append(va)
        va += 1024
    return starts


class SourceFaultBench(RecoveryBench):
    """Two NICs, one WRITE packet whose resends meet page faults on their source reads, and other
    resends around them."""

    def __init__(self, dut, seed, faults):
        super().__init__(dut, seed=seed, watchdog=200000)
        self.faults = faults  # resend reads of the target to fault, None for every one
        self.lost = set()  # (src VI, destination VA) whose first copy is dropped
        self.target = None  # (src VI, destination VA, source first byte, end)
        self.target_head = None
        self.episodes = []  # [first AR, last AR] of each faulted read of the target
        self.fault_keys = []  # (first R cycle, key) of each burst the model took as a resend fault
        self.fabric.intercept = self._intercept
        self.memory(0).read_faults.append(self._choose_fault)
        for k in range(2):
            self.memory(k).on_read.append(lambda req, now, k=k: self._on_read(k, req, now))

    async def setup(self):
        await super().setup(vis=range(1, 7), globals_=SOURCE_GLOBALS)
        self.model.retry_limit = RETRY_LIMIT

    # FABRIC AND MEMORY

    def _intercept(self, packet):
        head = packet.head
        if packet.src != 0 or packet.opcode != pk.WRITE or head["tag_attempt"]:
            return None
        place = (head["src_vi"], head["va"])
        if self.target is not None and place == self.target[:2]:
            self.target_head = head
        return "drop" if place in self.lost else None

    def _choose_fault(self, req):
        if self.target_head is None or req.asid != asid_of(0, WRITE_VI):
            return None
        _, _, first, end = self.target
        if not (first <= req.addr and req.addr + 64 * (req.len + 1) <= end):
            return None
        now = req.valid_cycle
        if self.episodes and now - self.episodes[-1][1] < READ_GROUP:
            self.episodes[-1][1] = now
            return R.MF_PAGE
        if self.faults is not None and len(self.episodes) >= self.faults:
            return None
        self.episodes.append([now, now])
        return R.MF_PAGE

    def _on_read(self, k, req, now):
        key = self.model.on_read(k, req, now)
        if key is not None:
            port, inc, index, gen = key
            self.fabric.resend.source_fault(port, inc, index, gen, now)
            self.fault_keys.append((now - req.len, key))

    # WORK

    def post_write(self, vi, dst, length, lost, slot=0):
        local = data_va(vi, 0x20000 * slot + WRITE_OFFSET)
        remote = data_va(dst, 0x20000 * slot + WRITE_OFFSET, half=1)
        starts = packet_starts(remote, length)
        self.lost |= {(vi, starts[n]) for n in lost}
        op = self.post(0, vi, DESC_WRITE, length, local, remote, dst)
        return op, starts

    async def run(self):
        """The target WRITE and an early WRITE at once, a late WRITE once the first source fault is seen."""
        await self.setup()
        target, starts = self.post_write(WRITE_VI, WRITE_DST, WRITE_LENGTH, SIBLINGS + (TARGET,))
        first = target.local_va + starts[TARGET] - target.remote_va
        self.target = (WRITE_VI, starts[TARGET], first, first + starts[TARGET + 1] - starts[TARGET])
        early, _ = self.post_write(EARLY_VI, EARLY_DST, OTHER_LENGTH, OTHER_LOST)
        self.start = self.cycle
        await self.ring(0, WRITE_VI)
        await self.ring(0, EARLY_VI)
        await self.h.wait_for(lambda: self.episodes, 20000, "a faulted source read of the target's resend")
        late, _ = self.post_write(LATE_VI, LATE_DST, OTHER_LENGTH, OTHER_LOST)
        await self.ring(0, LATE_VI)
        ops = [target, early, late]
        await self.wait_ops(ops, 60000)
        await self.finish(timeout=20000)
        return target, early, late

    # CHECKS

    def target_copies(self):
        key = (0,) + tag_key(self.target_head)
        return sorted(self.requests.get(key, []), key=lambda p: p.head_cycle)

    def check_one_record(self, op):
        ctx = self.model.vis[(op.node, op.vi)]
        records = [r for r in ctx.records.values() if r["index"] == op.index]
        assert len(records) == 1, f"{op}: {len(records)} CQ records"

    def check_other_resends(self, window):
        """Resends of other packets of node 0 that left while the target was faulting must have been judged
        and be within the bound."""
        low, high = window
        key = tag_key(self.target_head)
        others = [
            r
            for r in self.fabric.resend.seen
            if r.port == 0 and (r.head["tag_index"], r.head["tag_gen"]) != key and low <= r.depart <= high
        ]
        assert others, f"no other resend left between cycles {low} and {high}"
        wrong = [r for r in others if r.verdict != "ok"]
        assert not wrong, f"{len(wrong)} of {len(others)} other resends not within the bound, first {wrong[0].verdict}"
        self.log.info("%d other resends left during the source faults, all within the bound", len(others))

    def check_backoffs(self, reads):
        """Each read after a faulted one starts no earlier than BACKOFF_BASE after that fault returned."""
        base = SOURCE_GLOBALS["BACKOFF_BASE"]
        faults = sorted({cycle for cycle, key in self.fault_keys})
        for (fault, _), (start, _) in zip(self.episodes, reads[1:]):
            returned = min(c for c in faults if c >= fault)
            assert start >= returned + base, f"source read at {start}, {start - returned} cycles after the fault at {returned}"


def target_reads(bench):
    """[first AR, last AR] of every read of the target's lines after its first copy left, grouped."""
    _, _, first, end = bench.target
    after = bench.target_copies()[0].head_cycle
    groups = []
    for req in bench.memory(0).requests:
        if req.write or req.asid != asid_of(0, WRITE_VI) or req.valid_cycle <= after:
            continue
        if not (first <= req.addr and req.addr + 64 * (req.len + 1) <= end):
            continue
        if groups and req.valid_cycle - groups[-1][1] < READ_GROUP:
            groups[-1][1] = req.valid_cycle
        else:
            groups.append([req.valid_cycle, req.valid_cycle])
    return groups


@cocotb.test()
async def test_src_fault_then_ok(dut):
    """Two resends of a lost WRITE packet meet a page fault on their source read, the third reads its data."""
    faults = 2
    bench = SourceFaultBench(dut, seed=1101, faults=faults)
    target, early, late = await bench.run()

    for op in (target, early, late):
        assert op.record["status"] == R.ST_OK, f"{op}: status {op.record['status']}"
        bench.check_one_record(op)
    copies = bench.target_copies()
    attempts = [p.head["tag_attempt"] for p in copies]
    assert attempts == [0, 1 + faults], f"target copies with attempts {attempts}, expected [0, {1 + faults}]"
    assert len(bench.episodes) == faults, f"{len(bench.episodes)} faulted source reads, {faults} chosen"
    reads = target_reads(bench)
    assert len(reads) == faults + 1, f"{len(reads)} source reads of the target after its first copy"
    bench.check_backoffs(reads)
    final = [r for r in bench.fabric.resend.seen if r.head["tag"] == copies[-1].head["tag"] and r.port == 0]
    assert final and final[0].verdict == "ok", f"target resend judged {final[0].verdict if final else 'never'}"
    bench.check_other_resends((bench.episodes[0][0], copies[-1].head_cycle))


@cocotb.test()
async def test_src_fault_every_read(dut):
    """Every resend read of a lost WRITE packet page-faults: the WRITE ends SRC_FAULT once, within the retry bound."""
    bench = SourceFaultBench(dut, seed=1102, faults=None)
    target, early, late = await bench.run()

    assert target.status == R.ST_SRC_FAULT, f"the model expects status {target.status} for the target WRITE"
    assert target.record["status"] == R.ST_SRC_FAULT, f"{target}: status {target.record['status']}"
    for op in (early, late):
        assert op.record["status"] == R.ST_OK, f"{op}: status {op.record['status']}"
    for op in (target, early, late):
        bench.check_one_record(op)
    copies = bench.target_copies()
    attempts = [p.head["tag_attempt"] for p in copies]
    assert attempts == [0], f"target copies with attempts {attempts}, expected only the lost first copy"
    assert len(bench.episodes) == RETRY_LIMIT - 1, f"{len(bench.episodes)} faulted source reads, RETRY_LIMIT {RETRY_LIMIT}"
    bench.check_backoffs(target_reads(bench))

    # The failed packet waits out the drain after its unanswered first copy
    earliest = copies[0].head_cycle + SOURCE_GLOBALS["DRAIN"]
    assert target.record_aw > earliest, f"CQ record AW at {target.record_aw}, drain ends at {earliest}"
    bound = retry_bound(SOURCE_GLOBALS)
    took = target.record_cycle - bench.start
    bench.log.info("target WRITE ended SRC_FAULT %d cycles after its doorbell, bound %d", took, bound)
    assert took <= bound, f"SRC_FAULT record {took} cycles after the doorbell, retry bound {bound}"
    bench.check_other_resends((bench.episodes[0][0], bench.episodes[-1][1]))
