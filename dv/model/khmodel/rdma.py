from dataclasses import dataclass, field

from . import packet as pk
from . import regs as R
from .scoreboard import Scoreboard

M32 = (1 << 32) - 1
VA_MASK = (1 << 48) - 1
PACKET_BYTES = 1024
CHUNK_BYTES = 1 << 16
DESC_BYTES = 64
RECORD_BYTES = 32
BAD_NODE = 0xFFFF
LINE_BYTES = 64
# Bursts of one source read leave back to back, and two reads of one packet are a backoff apart
READ_GROUP = 128

# Descriptor and CQ record opcodes
DESC_WRITE = 1
DESC_READ = 2


def descriptor(opcode, length, local_va, remote_va, remote_node, remote_vi, cookie):
    raw = bytearray(DESC_BYTES)
    raw[0] = opcode & 0xFF
    raw[4:8] = (length & M32).to_bytes(4, "little")
    raw[8:16] = (local_va & VA_MASK).to_bytes(8, "little")
    raw[16:24] = (remote_va & VA_MASK).to_bytes(8, "little")
    raw[24:26] = (remote_node & 0xFFFF).to_bytes(2, "little")
    raw[26] = remote_vi & 0xFF
    raw[32:40] = (cookie & ((1 << 64) - 1)).to_bytes(8, "little")
    return bytes(raw)


def parse_record(raw):
    return {
        "cookie": int.from_bytes(raw[0:8], "little"),
        "index": int.from_bytes(raw[8:12], "little"),
        "opcode": raw[12],
        "status": raw[13],
        "phase": raw[14] & 1,
        "length": int.from_bytes(raw[16:20], "little"),
    }


@dataclass
class Vi:
    """What the model knows of one VI of one node."""

    node: int  # port index
    vi: int
    enabled: bool
    pdid: int
    asid: int
    desc_base: int = 0
    desc_log2: int = 0
    cq_base: int = 0
    cq_log2: int = 0
    db_tail: int = 0  # descriptors posted
    cq_tail: int = 0  # records seen in memory, in position order
    cq_head: int = 0
    records: dict = field(default_factory=dict)  # position -> parsed record


@dataclass(eq=False)
class Op:
    """One posted descriptor and everything seen of it."""

    node: int  # initiator port
    vi: int
    index: int  # descriptor position
    opcode: int
    length: int
    local_va: int
    remote_va: int
    remote_node: int  # node ID
    remote_vi: int
    cookie: int
    status: int = None  # expected
    source: bytes = b""  # data as posted
    dst_port: int = None  # port whose memory receives the data
    dst_asid: int = None
    dst_va: int = None
    old: bytes = b""  # destination before the operation
    sent: bool = False  # any packet seen
    data_done: int = -1  # cycle by which every packet was answered or landed
    record: dict = None
    record_cycle: int = None
    record_aw: int = None
    fields: dict = field(default_factory=dict)  # record fields named by the test, None for unchecked

    @property
    def carries_data(self):
        return self.status is not None and self.opcode in (DESC_WRITE, DESC_READ) and self.length > 0

    def __str__(self):
        kind = {DESC_WRITE: "WRITE", DESC_READ: "READ"}.get(self.opcode, f"op{self.opcode}")
        return (
            f"port{self.node} VI {self.vi} desc {self.index} {kind} len {self.length} "
            f"local {self.local_va:#x} remote {self.remote_node:#x}.{self.remote_vi} {self.remote_va:#x}"
        )


class RdmaModel:
    """Descriptor rings, packets, memory contents and CQ records of RDMA between the NICs of one fabric."""

    def __init__(self, node_ids, incarnations, num_vi=32, num_path=4):
        self.node_ids = list(node_ids)
        self.incarnations = list(incarnations)
        self.num_vi = num_vi
        self.num_path = num_path
        self.vis = {}  # (port, vi) -> Vi
        self.ops = []
        self.errors = []
        self.regions = {}  # (port, asid) -> [(start, end, op)]
        self.cq_rings = {}  # (port, asid) -> [Vi]
        self.tags = {}  # (port, index, gen) -> Op of a tracked request
        self.copies = {}  # (port, inc, index, gen) -> attempts sent of a tracked packet
        self.acked = set()  # (port, inc, index, gen) whose first ACK has arrived
        self.read_tags = {}  # (initiator port, read_tag) -> Op
        self.free_areas = []  # (port, asid, start, end) that other traffic may write, such as mailbox rings
        self.launches = set()  # (port, dst node, dst VI, va, payload) of packetizer writes
        self.foreign = set()  # (owner port, node) whose READ_RESPs serve a node off the fabric, not modelled
        self.retry_limit = None  # RETRY_LIMIT of the run, set by a bench that checks source faults
        self.sources = {}  # (port, inc, index, gen) -> (asid, first byte, end, op) of a WRITE or READ_RESP
        self.source_faults = {}  # (port, inc, index, gen) -> [AR cycle, last R cycle] of resend reads since its last copy

    def error(self, text):
        self.errors.append(text)

    # SETUP

    def add_vi(self, node, vi, enabled, pdid, asid, desc_base=0, desc_log2=0, cq_base=0, cq_log2=0):
        entry = Vi(node, vi, enabled, pdid, asid, desc_base, desc_log2, cq_base, cq_log2)
        self.vis[(node, vi)] = entry
        if enabled:
            self.cq_rings.setdefault((node, asid), []).append(entry)
        return entry

    def allow(self, port, asid, start, size):
        """Let other traffic write an area, whose contents the test checks itself."""
        self.free_areas.append((port, asid, start, start + size))

    def expect_data(self, port, asid, va, data):
        """Data that a sender outside the model writes, checked like an op's destination."""
        op = Op(None, None, None, DESC_WRITE, len(data), 0, va, 0, 0, 0, status=R.ST_OK, source=bytes(data))
        op.record = {"status": R.ST_OK}
        op.old = bytes(len(data))
        self.regions.setdefault((port, asid), []).append((va, va + len(data), op))

    def expect_launch(self, port, dst_port, dst_vi, asid, va, data):
        """A packetizer write from port: its WRITE packet is no RDMA op, and its bytes are checked at the destination."""
        self.launches.add((port, self.node_ids[dst_port], dst_vi, va, bytes(data)))
        self.expect_data(dst_port, asid, va, data)

    def port_of(self, node_id):
        return self.node_ids.index(node_id) if node_id in self.node_ids else None

    # POSTING

    def post(self, node, vi, opcode, length, local_va, remote_va, remote_node, remote_vi, cookie, memories):
        """Record a descriptor, predict its outcome. Returns (op, descriptor address, descriptor bytes)."""
        ctx = self.vis[(node, vi)]
        op = Op(node, vi, ctx.db_tail, opcode, length, local_va, remote_va, remote_node, remote_vi, cookie)
        ctx.db_tail = (ctx.db_tail + 1) & M32
        self.ops.append(op)
        remote = self.port_of(remote_node)
        if opcode not in (DESC_WRITE, DESC_READ) or remote_vi >= self.num_vi or remote_node == BAD_NODE:
            op.status = R.ST_BAD_DESC
        elif length == 0:
            op.status = R.ST_OK
        elif remote is None:
            op.status = None  # no prediction for a node off the fabric
        else:
            owner = self.vis.get((remote, remote_vi))
            if owner is None or not owner.enabled or owner.pdid != ctx.pdid:
                op.status = R.ST_PROT
            else:
                op.status = R.ST_OK
            if opcode == DESC_WRITE:
                op.source = memories[node].read(ctx.asid, local_va, length)
                op.dst_port, op.dst_asid, op.dst_va = remote, owner.asid if owner else None, remote_va
            else:
                op.source = memories[remote].read(owner.asid, remote_va, length) if owner else b""
                op.dst_port, op.dst_asid, op.dst_va = node, ctx.asid, local_va
            if op.dst_asid is not None:
                op.old = memories[op.dst_port].read(op.dst_asid, op.dst_va, length)
                self.regions.setdefault((op.dst_port, op.dst_asid), []).append((op.dst_va, op.dst_va + length, op))
        address = ctx.desc_base + (op.index % (1 << ctx.desc_log2)) * DESC_BYTES
        raw = descriptor(opcode, length, local_va, remote_va, remote_node, remote_vi, cookie)
        return op, address, raw

    def expect_status(self, op, status):
        """A test that arranged faults names the outcome itself."""
        op.status = status

    def expect_fields(self, op, **fields):
        """Record fields that an error replaces, such as the zeros of a message lost to ECC."""
        op.fields.update(fields)

    # FABRIC

    def on_send(self, packet):
        if packet.src is None:
            return
        # The fabric may have corrupted the copy in flight, so parse what the NIC sent
        head, payload, ok = pk.parse(Scoreboard.original_flits(packet))
        opcode = head["opcode"]
        if not ok:
            self.error(f"port{packet.src} sent a bad CRC: {pk.OPCODE_NAMES.get(opcode)}")
            return
        if opcode == pk.WRITE:
            op = self._match(packet.src, head, payload, DESC_WRITE)
        elif opcode == pk.READ_REQ:
            op = self._match(packet.src, head, payload, DESC_READ)
        elif opcode == pk.READ_RESP:
            op = self._match_resp(packet.src, head, payload)
        else:
            return
        if op is not None:
            op.sent = True
            index, gen, attempt = pk.tag_fields(head["tag"])
            key = (packet.src, head["inc"], index, gen)
            self.tags[(packet.src, index, gen)] = op
            self._check_attempt(op, key, attempt)
            self.copies.setdefault(key, []).append(attempt)
            if opcode in (pk.WRITE, pk.READ_RESP):
                self.sources[key] = self._source_of(packet.src, op, head) + (op,)
            if head["path"] >= self.num_path:
                self.error(f"{op}: path {head['path']}")

    def _source_of(self, port, op, head):
        """(asid, first byte, end) of the memory a WRITE or READ_RESP copy is read from."""
        if head["opcode"] == pk.WRITE:
            first = op.local_va + head["va"] - op.remote_va
            asid = self.vis[(op.node, op.vi)].asid
        else:
            first = op.remote_va + head["va"] - op.local_va
            owner = self.vis.get((port, op.remote_vi))
            asid = owner.asid if owner else None
        return asid, first, first + head["len"]

    def _check_attempt(self, op, key, attempt):
        """A resend whose source read page-faulted is an attempt without a copy, so the next copy skips it."""
        faults = self.source_faults.pop(key, [])
        sent = self.copies.get(key)
        if not sent:
            return
        skipped = attempt - sent[-1] - 1
        if skipped < len(faults):
            self.error(
                f"{op}: copy with attempt {attempt} after attempt {sent[-1]} and {len(faults)} resends whose"
                f" source read faulted, each of them an attempt"
            )
        if self.retry_limit is not None and attempt >= self.retry_limit:
            self.error(f"{op}: copy with attempt {attempt}, RETRY_LIMIT {self.retry_limit}")

    def on_read(self, port, req, now):
        """A source read burst of port returned. Returns the tracked packet key of a resend it faulted, or None.

        A page fault makes the resend an attempt without a copy. Once the
        attempts reach RETRY_LIMIT that way, or on any other fault, the
        operation ends with SRC_FAULT.
        """
        if req.write or not req.fault:
            return None
        start = req.addr & ~(LINE_BYTES - 1)
        end = start + (req.len + 1) * LINE_BYTES
        found = []
        for key, (asid, first, last, op) in self.sources.items():
            if key[0] != port or asid != req.asid or key in self.acked or op.record is not None:
                continue
            if first & ~(LINE_BYTES - 1) <= start and end <= -(-last // LINE_BYTES) * LINE_BYTES:
                found.append((key, op))
        if len(found) != 1:
            return None
        key, op = found[0]
        faults = self.source_faults.setdefault(key, [])
        if faults and req.valid_cycle - faults[-1][0] < READ_GROUP:
            faults[-1][1] = now
            return key
        faults.append([req.valid_cycle, now])
        used = self.copies[key][-1] + 1 + len(faults)
        if self.retry_limit is not None and used > self.retry_limit:
            self.error(
                f"{op}: resend source read at cycle {req.valid_cycle} after {used - 1} attempts,"
                f" RETRY_LIMIT {self.retry_limit}"
            )
        if req.fault != R.MF_PAGE or (self.retry_limit is not None and used >= self.retry_limit):
            self._fail_source(op)
        return key

    def _fail_source(self, op):
        if op.status == R.ST_OK:
            op.status = R.ST_SRC_FAULT

    def _candidates(self, port, head, opcode):
        for op in self.ops:
            if op.node != port or op.opcode != opcode or op.record is not None or not op.length:
                continue
            if op.remote_node != head["dst_node"] or op.remote_vi != head["dst_vi"] or op.vi != head["src_vi"]:
                continue
            yield op

    def _match(self, port, head, payload, opcode):
        """A WRITE or READ_REQ of an initiator: check its cut, fields and payload against a posted op."""
        found = []
        for op in self._candidates(port, head, opcode):
            offset = head["va"] - op.remote_va
            if not 0 <= offset < op.length or offset + head["len"] > op.length:
                continue
            if opcode == DESC_WRITE and payload != op.source[offset : offset + head["len"]]:
                continue
            if opcode == DESC_READ and head["aux_va"] != op.local_va + offset:
                continue
            found.append((op, offset))
        if not found and (port, head["dst_node"], head["dst_vi"], head["va"], bytes(payload)) in self.launches:
            return None
        if not found:
            self.error(f"port{port} sent {pk.OPCODE_NAMES[head['opcode']]} va {head['va']:#x} len {head['len']} of no op")
            return None
        op, offset = found[0]
        ctx = self.vis[(op.node, op.vi)]
        if head["pdid"] != ctx.pdid or head["src_node"] != self.node_ids[port]:
            self.error(f"{op}: pdid {head['pdid']:#x} src_node {head['src_node']:#x}")
        if op.status == R.ST_BAD_DESC:
            self.error(f"{op}: a packet left for a bad descriptor")
        if opcode == DESC_WRITE:
            self._check_cut(op, offset, head["len"], op.remote_va, PACKET_BYTES, "WRITE")
        else:
            self._check_cut(op, offset, head["len"], op.local_va, CHUNK_BYTES, "READ_REQ")
            self.read_tags[(port, head["read_tag"])] = op
        return op

    def _match_resp(self, port, head, payload):
        """A READ_RESP from an owner: placed at the initiator's VA, cut at its 1 KiB boundaries."""
        initiator = self.port_of(head["dst_node"])
        if initiator is None and (port, head["dst_node"]) in self.foreign:
            return None
        op = self.read_tags.get((initiator, head["read_tag"]))
        if op is None:
            self.error(f"port{port} sent READ_RESP with read tag {head['read_tag']:#x} of no READ_REQ")
            return None
        offset = head["va"] - op.local_va
        if not 0 <= offset < op.length or offset + head["len"] > op.length:
            self.error(f"{op}: READ_RESP va {head['va']:#x} len {head['len']} outside the read")
            return None
        if payload != op.source[offset : offset + head["len"]]:
            self.error(f"{op}: READ_RESP at offset {offset:#x} carries wrong data")
        if head["dst_vi"] != op.vi or head["peer_inc"] != self.incarnations[op.node]:
            self.error(f"{op}: READ_RESP to VI {head['dst_vi']} peer_inc {head['peer_inc']:#x}")
        self._check_cut(op, offset, head["len"], op.local_va, PACKET_BYTES, "READ_RESP")
        return op

    def _check_cut(self, op, offset, length, base, unit, kind):
        start = base + offset
        end = start + length
        starts_ok = offset == 0 or start % unit == 0
        ends_ok = offset + length == op.length or end % unit == 0
        inside = (start // unit) == ((end - 1) // unit)
        if not (starts_ok and ends_ok and inside and length > 0):
            self.error(f"{op}: {kind} at offset {offset:#x} len {length} not cut at {unit}-byte boundaries")

    def on_deliver(self, packet, now):
        """The first ACK of a tracked WRITE packet finishes it. A late or duplicate ACK proves nothing new."""
        head, _, ok = pk.parse(packet.flits)
        if not ok or head["opcode"] != pk.ACK or packet.dst is None:
            return
        index, gen, attempt = pk.tag_fields(head["tag"])
        key = (packet.dst, head["inc"], index, gen)
        attempts = self.copies.get(key)
        if attempts is None:
            return
        if attempt not in attempts:
            self.error(f"port{packet.dst}: ACK of attempt {attempt} of tag {index}/{gen}, copies sent {attempts}")
        if key in self.acked:
            return
        self.acked.add(key)
        op = self.tags.get((packet.dst, index, gen))
        if op is not None and op.opcode == DESC_WRITE:
            op.data_done = max(op.data_done, now)

    # MEMORY

    def on_write(self, port, event):
        """Every byte that lands must belong to an op's destination or to a CQ ring."""
        written = event.bytes_written()
        if not written:
            return
        regions = self.regions.get((port, event.asid), [])
        rest = {}
        mismatched = set()  # ops of which some byte of this beat is not the data
        touched = set()
        for va, value in written.items():
            covering = [(start, op) for start, end, op in regions if start <= va < end]
            if not covering:
                rest[va] = value
                continue
            if not any(op.source[va - start] == value for start, op in covering):
                self.error(f"port{port} asid {event.asid:#x} byte {va:#x} = {value:#x} is no posted data")
            for start, op in covering:
                touched.add(op)
                if op.source[va - start] != value:
                    mismatched.add(op)
        # A READ's data is visible once the last beat that carries only its bytes has its B response
        for op in touched - mismatched:
            if op.opcode == DESC_READ:
                op.data_done = max(op.data_done, event.cycle)
        for area_port, asid, start, end in self.free_areas:
            if area_port == port and asid == event.asid:
                rest = {va: value for va, value in rest.items() if not start <= va < end}
        if rest:
            self._on_record(port, event, rest)

    def _on_record(self, port, event, written):
        for ctx in self.cq_rings.get((port, event.asid), []):
            size = RECORD_BYTES << ctx.cq_log2
            if not ctx.cq_base <= event.va < ctx.cq_base + size:
                continue
            for slot in sorted({(va - ctx.cq_base) // RECORD_BYTES for va in written}):
                first = ctx.cq_base + slot * RECORD_BYTES
                raw = bytes(written.get(first + i, 0) for i in range(RECORD_BYTES))
                self._record(ctx, slot, parse_record(raw), event)
            return
        low = min(written)
        self.error(f"port{port} asid {event.asid:#x} wrote {len(written)} bytes at {low:#x}, outside every buffer and ring")

    def _record(self, ctx, slot, record, event):
        ops = [
            op
            for op in self.ops
            if op.node == ctx.node and op.vi == ctx.vi and op.index == record["index"] and op.record is None
        ]
        if not ops:
            self.error(f"port{ctx.node} VI {ctx.vi} CQ slot {slot}: record {record} of no pending descriptor")
            return
        op = ops[0]
        op.record = record
        op.record_cycle = event.cycle
        op.record_aw = event.aw_valid_cycle
        op.record_slot = slot
        want = {
            "cookie": op.cookie,
            "opcode": op.opcode,
            "length": op.length,
        }
        if op.status is not None:
            want["status"] = op.status
        want.update(op.fields)
        for name, value in want.items():
            if value is not None and record[name] != value:
                self.error(f"{op}: CQ record {name} = {record[name]:#x}, expected {value:#x}")
        if op.data_done >= 0 and event.aw_valid_cycle <= op.data_done:
            self.error(f"{op}: CQ record AW at cycle {event.aw_valid_cycle}, data visible only at {op.data_done}")

    # END CHECKS

    def check_records(self, ctx, memory, tail):
        """Records 0 .. tail-1 of a VI's ring, read from memory: each position's phase, one record per op."""
        size = 1 << ctx.cq_log2
        for position in range(ctx.cq_tail, tail):
            raw = memory.read(ctx.asid, ctx.cq_base + (position % size) * RECORD_BYTES, RECORD_BYTES)
            record = parse_record(raw)
            phase = 1 ^ ((position >> ctx.cq_log2) & 1)
            if record["phase"] != phase:
                self.error(f"port{ctx.node} VI {ctx.vi} CQ position {position}: phase {record['phase']}, expected {phase}")
            ctx.records[position] = record
        ctx.cq_tail = max(ctx.cq_tail, tail)

    def pending(self):
        return [op for op in self.ops if op.record is None]

    def final_checks(self, memories):
        """Every op has one record, every destination byte holds what some op wrote or its old value."""
        for op in self.ops:
            if op.record is None:
                self.error(f"{op}: no CQ record")
        for ctx in self.vis.values():
            if not ctx.enabled:
                continue
            mine = [op for op in self.ops if op.node == ctx.node and op.vi == ctx.vi]
            if ctx.cq_tail != len(mine):
                self.error(f"port{ctx.node} VI {ctx.vi}: CQ tail {ctx.cq_tail}, {len(mine)} descriptors posted")
            indices = sorted(r["index"] for r in ctx.records.values())
            if indices != sorted(op.index for op in mine):
                self.error(f"port{ctx.node} VI {ctx.vi}: record indices {indices}")
        for (port, asid), regions in self.regions.items():
            for start, end, op in regions:
                seen = memories[port].read(asid, start, end - start)
                others = [(s, e, o) for s, e, o in regions if o is not op and s < end and start < e]
                if op.record is not None and op.record["status"] == R.ST_OK and not others:
                    if seen != op.source:
                        first = next(i for i in range(len(seen)) if seen[i] != op.source[i])
                        self.error(f"{op}: destination byte {first:#x} is {seen[first]:#x}, expected {op.source[first]:#x}")
                    continue
                # Overlapping or failed: each byte holds a value some op wrote there, or its old value
                for i in range(len(seen)):
                    va = start + i
                    covering = [(start, op)] + [(s, o) for s, e, o in others if s <= va < e]
                    allowed = {o.source[va - s] for s, o in covering}
                    if not any(o.record is not None and o.record["status"] == R.ST_OK for _, o in covering):
                        allowed.add(op.old[i])
                    if seen[i] not in allowed:
                        self.error(f"{op}: destination byte {va:#x} is {seen[i]:#x}, allowed {sorted(allowed)}")
                        break
