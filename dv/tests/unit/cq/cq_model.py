"""Reference model of one NIC's completion queues, written from the CQ rules of the specification."""

from dataclasses import dataclass, field

M32 = (1 << 32) - 1
RECORD_BYTES = 32
MAX_LOG2 = 16

# Memory fault codes on BUSER
FAULT_NONE = 0
FAULT_PAGE = 1
FAULT_PERM = 2
FAULT_OTHER = 3

LOG_MSG_FAILED = 8
HEAD_FREE_DELAY = 3  # cycles from a CQ_HEAD write request until its slots can be reserved
ENABLE_DELAY = 2  # cycles from a context write request until the VI is enabled


@dataclass
class Record:
    vi: int
    cookie: int
    desc_index: int
    opcode: int
    status: int
    length: int
    index: int = None
    accept_cycle: int = None
    attempts: int = 0
    last_b_cycle: int = None
    final: str = None  # "ok" or "failed"
    final_cycle: int = None
    fault: int = FAULT_NONE

    def image(self, phase):
        raw = bytearray(RECORD_BYTES)
        raw[0:8] = self.cookie.to_bytes(8, "little")
        raw[8:12] = self.desc_index.to_bytes(4, "little")
        raw[12] = self.opcode
        raw[13] = self.status
        raw[14] = phase & 1
        raw[16:20] = self.length.to_bytes(4, "little")
        return bytes(raw)


@dataclass
class Ring:
    enable: bool = False
    enable_cycle: int = None  # cycle from which records and reservations count
    disable_cycle: int = None
    asid: int = 0
    base: int = 0  # byte address, 32-byte aligned
    log2: int = 0
    head: int = 0
    head_writes: list = field(default_factory=list)  # (cycle the slots free, new head)
    reserved: int = 0
    records: list = field(default_factory=list)  # by index
    tail_seen: int = 0

    @property
    def size(self):
        return 1 << min(self.log2, MAX_LOG2)

    def enabled_at(self, cycle, reserving=False):
        """Records count before the teardown cycle, reservations up to and including it."""
        if self.enable_cycle is None or cycle < self.enable_cycle:
            return False
        if self.disable_cycle is None:
            return True
        return cycle <= self.disable_cycle if reserving else cycle < self.disable_cycle

    def freed_head(self, cycle):
        """Head as far as reservations can see it in this cycle."""
        head = self.freed_base
        for free_cycle, value in self.head_writes:
            if free_cycle <= cycle:
                head = value
        return head

    def address(self, index):
        return self.base + (index % self.size) * RECORD_BYTES

    def phase(self, index):
        return 1 if ((index >> min(self.log2, MAX_LOG2)) & 1) == 0 else 0


class CqModel:
    """Per-VI ring state, record order and retry rules."""

    def __init__(self, num_vi, node_id=0, retry_limit=8, backoff_base=4096):
        self.num_vi = num_vi
        self.node_id = node_id
        self.retry_limit = retry_limit
        self.backoff_base = backoff_base
        self.reset()

    def reset(self):
        self.rings = [Ring() for _ in range(self.num_vi)]
        for ring in self.rings:
            ring.freed_base = 0
        self.by_cookie = {}
        self.done_ok = 0
        self.failed = []

    @property
    def limit(self):
        return self.retry_limit if self.retry_limit else 1

    # CONTEXT
    def context_write(self, vi, cycle, enable, asid, base, log2):
        """A whole-line context write of a disabled VI."""
        ring = self.rings[vi]
        assert not ring.enabled_at(cycle + ENABLE_DELAY), "context write to an enabled VI"
        ring.asid, ring.base, ring.log2 = asid, base & ~(RECORD_BYTES - 1) & ((1 << 48) - 1), min(log2, MAX_LOG2)
        if enable:
            ring.enable = True
            ring.enable_cycle = cycle + ENABLE_DELAY
            ring.disable_cycle = None
            ring.head = ring.reserved = ring.tail_seen = 0
            ring.freed_base = 0
            ring.head_writes = []
            ring.records = []

    def teardown(self, vi, cycle):
        ring = self.rings[vi]
        ring.enable = False
        ring.disable_cycle = cycle

    def ecc_disable(self, vi, event_cycle, record=None):
        """Uncorrectable word met by an event taken in event_cycle: the VI is disabled as by a teardown in
        the next cycle, and a record that read the word is dropped."""
        self.teardown(vi, event_cycle + 1)
        if record is not None:
            ring = self.rings[vi]
            assert ring.records and ring.records[-1] is record
            ring.records.pop()
            del self.by_cookie[record.cookie]

    # RESERVATION
    def reserve_ready(self, vi, cycle):
        """Ready for a reservation of this VI in this cycle."""
        if vi >= self.num_vi:
            return True
        ring = self.rings[vi]
        if not ring.enabled_at(cycle, reserving=True):
            return True
        return ((ring.reserved - ring.freed_head(cycle)) & M32) < ring.size

    def reserve(self, vi, cycle):
        if vi < self.num_vi and self.rings[vi].enabled_at(cycle, reserving=True):
            self.rings[vi].reserved += 1

    def may_post(self, vi):
        """kh_tx posts a record only into a slot it has reserved."""
        ring = self.rings[vi]
        return len(ring.records) < ring.reserved

    # RECORDS
    def accept(self, record, cycle):
        """Record taken at the port. Returns True when it is kept and will be written."""
        if record.vi >= self.num_vi:
            return False
        ring = self.rings[record.vi]
        if not ring.enabled_at(cycle):
            return False
        record.index = len(ring.records)
        record.accept_cycle = cycle
        ring.records.append(record)
        self.by_cookie[record.cookie] = record
        return True

    def expected_write(self, record):
        ring = self.rings[record.vi]
        return ring.address(record.index), ring.asid, record.image(ring.phase(record.index))

    def b_response(self, record, fault, cycle):
        """Returns "ok", "retry" or "failed"."""
        record.attempts += 1
        record.last_b_cycle = cycle
        if fault == FAULT_NONE:
            record.final, record.final_cycle = "ok", cycle
            self.done_ok += 1
            return "ok"
        if fault == FAULT_PAGE and record.attempts < self.limit:
            return "retry"
        record.final, record.final_cycle, record.fault = "failed", cycle, fault
        self.failed.append(record)
        return "failed"

    def log_record(self, record):
        return {"kind": LOG_MSG_FAILED, "vi": record.vi, "node": self.node_id, "tag": record.index,
                "code": record.fault}

    # REGISTERS
    def tail_allowed(self, vi, request_cycle):
        """Largest CQ_TAIL a read at this cycle may show: every record below it has its final B."""
        tail = 0
        for record in self.rings[vi].records:
            if record.final is None or record.final_cycle >= request_cycle:
                break
            tail += 1
        return tail

    def head_write(self, vi, value, cycle, tail_bound):
        """A CQ_HEAD write, judged against the highest tail the design may hold. Returns ok or None when
        the outcome depends on a tail not yet observed."""
        ring = self.rings[vi]
        diff = (value - ring.head) & M32
        if diff <= ((ring.tail_seen - ring.head) & M32):
            ok = True
        elif diff > ((tail_bound - ring.head) & M32):
            ok = False
        else:
            return None
        if ok:
            ring.head = value
            ring.head_writes.append((cycle + HEAD_FREE_DELAY, value))
        return ok

    def outstanding(self, vi):
        return [r for r in self.rings[vi].records if r.final is None]
