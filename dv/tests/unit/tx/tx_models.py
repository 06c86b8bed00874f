"""Struct packing and Python models of the units around kh_tx."""

import random
from collections import deque

from cocotb.triggers import FallingEdge, ReadOnly


class Struct:
    """Packed struct given MSB first as (name, width) pairs."""

    def __init__(self, *fields):
        self.fields = list(fields)
        self.width = sum(w for _, w in fields)

    def pack(self, **values):
        out = 0
        for name, width in self.fields:
            out = (out << width) | (values.get(name, 0) & ((1 << width) - 1))
        return out

    def bits(self, name):
        """Bit positions of one field in the packed value."""
        low = 0
        for field, width in reversed(self.fields):
            if field == name:
                return range(low, low + width)
            low += width
        raise KeyError(name)

    def unpack(self, value):
        out = {}
        for name, width in reversed(self.fields):
            out[name] = value & ((1 << width) - 1)
            value >>= width
        return out


OWNER = Struct(("kind", 2), ("slot", 8), ("number", 24))
TAG = Struct(("attempt", 4), ("gen", 16), ("index", 12))
DESC = Struct(
    ("err_code", 8), ("opcode", 8), ("dst_node", 16), ("dst_vi", 8), ("src_vi", 8), ("pdid", 16), ("tag", 32),
    ("va", 48), ("aux_va", 48), ("len", 32), ("read_tag", 32), ("peer_inc", 16), ("owner", 34),
    ("msg_gen", 16), ("retransmit", 1), ("avoid_valid", 1), ("avoid_path", 4),
    ("first_time", 32), ("req_time", 25),
)
RB_REQ = Struct(
    ("valid", 1), ("write", 1), ("priv", 1), ("region", 4), ("vi", 8), ("chan", 2), ("line", 6),
    ("wdata", 512), ("wstrb", 64),
)
RB_RSP = Struct(("err", 1), ("rdata", 512))
CFG = Struct(
    ("op_deadline", 31), ("node_id", 16), ("incarnation", 16), ("timeout", 24), ("backoff_base", 24), ("backoff_max", 4),
    ("retry_limit", 4), ("lifetime", 32), ("fabric_lat", 24), ("rx_hold", 24), ("read_timeout", 32),
    ("path_fail_cnt", 8), ("path_holddown", 24), ("path_enable", 16), ("drain", 24),
    ("lifetime_written", 1),
)
TEARDOWN = Struct(("ecc", 1), ("valid", 1), ("vi", 8))
ECC_RPT = Struct(("corrected", 3), ("uncorrected", 3), ("ram", 8), ("index", 16), ("disable_vi", 1))
TAG_OFFER = Struct(("index", 12), ("gen", 16))
BEAT = Struct(("data", 512), ("last", 1))
RESEND = Struct(("owner", 34), ("tag", 32), ("avoid_path", 4), ("first_time", 32))
FINAL = Struct(("slot", 8), ("gen", 16), ("count", 24))
MSG_REF = Struct(("slot", 8), ("gen", 16), ("dead", 1))
MSG_DONE = Struct(("slot", 8), ("gen", 16), ("status", 8))
CQ_REC = Struct(("vi", 8), ("cookie", 64), ("desc_index", 32), ("opcode", 8), ("status", 8), ("len", 32))
JOB = Struct(
    ("src_va", 48), ("dst_va", 48), ("len", 32), ("peer_node", 16), ("peer_vi", 8), ("vi", 8),
    ("pdid", 16), ("peer_inc", 16), ("read_tag", 32), ("path", 4),
)
TABLE_ENTRY = Struct(
    ("cut_va", 48), ("other_va", 48), ("len", 32), ("node", 16), ("dst_vi", 8), ("src_vi", 8), ("pdid", 16),
    ("asid", 16), ("read_tag", 32), ("peer_inc", 16), ("cookie", 64), ("desc_index", 32), ("opcode", 8),
    ("alloc_time", 32),
)
REPLY_WORD = Struct(("node", 16), ("peer_vi", 8), ("pdid", 16), ("peer_inc", 16), ("read_tag", 32))
CHUNK_OFFER = Struct(("index", 8), ("gen", 24))
CHUNK_OPEN = Struct(
    ("index", 8), ("gen", 24), ("va", 48), ("len", 32), ("vi", 8), ("asid", 16), ("msg_slot", 8),
    ("msg_gen", 16),
)
MEM_REQ = Struct(("addr", 48), ("len", 8), ("asid", 16), ("tag", 8))
RBEAT = Struct(("tag", 8), ("data", 512), ("last", 1), ("fault", 2))

OP_WRITE, OP_READ_REQ, OP_READ_RESP, OP_READ_ERR = 1, 3, 4, 5
OWN_MSG, OWN_SERVED, OWN_CHUNK = 1, 2, 3
ST_OK, ST_SRC_FAULT, ST_TIMEOUT, ST_BAD_DESC, ST_PROT, ST_ECC = 0, 3, 4, 7, 1, 9
ECC_RAM_TX_CTX, ECC_RAM_TX_MSG, ECC_RAM_TX_JOB = 0x20, 0x21, 0x22
RB_DOORBELL, RB_CONTEXT = 4, 7
MFLT_PAGE, MFLT_PERM = 1, 2


def mem_byte(addr):
    """Background memory content, a fixed function of the address."""
    return ((addr * 131) ^ (addr >> 7) ^ (addr >> 17)) & 0xFF


def payload_flits(va, length):
    return 0 if length == 0 else ((va % 64) + length + 63) // 64


def split(cut_va, length, unit):
    """Offsets and lengths of pieces cut at unit boundaries of cut_va."""
    out = []
    offset = 0
    while offset < length:
        room = unit - ((cut_va + offset) % unit)
        size = min(room, length - offset)
        out.append((offset, size))
        offset += size
    return out


class Memory:
    """Read clients of kh_axi_m: fixed latency, one R beat per cycle, per-page faults."""

    def __init__(self, latency=40):
        self.latency = latency
        self.lines = {}  # line address -> 64 bytes written by the test
        self.faults = {}  # page -> [code, remaining count or None]
        self.pending = deque()  # (due, client, tag, addr, beats)
        self.reads = []  # (client, addr, beats)
        self.returned = []  # (cycle, client, line address) of every R beat
        self.cycle = 0
        self.busy = None
        self.open = {}  # client -> reads without their last beat
        self.spans = []  # [client, AR cycle, last R cycle or None] of every read

    def write(self, addr, data):
        for i, byte in enumerate(data):
            line = (addr + i) & ~63
            buf = self.lines.setdefault(line, bytearray(mem_byte(line + j) for j in range(64)))
            buf[(addr + i) % 64] = byte

    def line(self, addr):
        if addr in self.lines:
            return bytes(self.lines[addr])
        return bytes(mem_byte(addr + j) for j in range(64))

    def byte(self, addr):
        return self.line(addr & ~63)[addr % 64]

    def fault(self, addr, code, count=None):
        self.faults[addr >> 12] = [code, count]

    def request(self, client, req):
        assert req["addr"] % 64 == 0
        beats = req["len"] + 1
        assert beats <= 16, "burst over 16 beats"
        assert (req["addr"] >> 12) == ((req["addr"] + beats * 64 - 1) >> 12), "burst crosses 4 KiB"
        self.reads.append((client, req["addr"], beats))
        code = 0
        entry = self.faults.get(req["addr"] >> 12)
        if entry:
            code = entry[0]
            if entry[1] is not None:
                entry[1] -= 1
                if entry[1] <= 0:
                    del self.faults[req["addr"] >> 12]
        self.open[client] = self.open.get(client, 0) + 1
        span = [client, self.cycle, None]
        self.spans.append(span)
        self.pending.append([self.cycle + self.latency, client, req["tag"], req["addr"], beats, code, 0, span])

    def beat(self):
        """The R beat of this cycle, or None."""
        if self.busy is None and self.pending and self.pending[0][0] <= self.cycle:
            self.busy = self.pending.popleft()
        if self.busy is None:
            return None
        due, client, tag, addr, beats, code, index, span = self.busy
        data = int.from_bytes(self.line(addr + 64 * index), "little")
        last = index == beats - 1
        self.returned.append((self.cycle, client, addr + 64 * index))
        self.busy[6] += 1
        if last:
            self.busy = None
            self.open[client] -= 1
            span[2] = self.cycle
        return client, RBEAT.pack(tag=tag, data=data, last=int(last), fault=code)


class ServedJobModel:
    """READ_RESP packets, READ_ERR and ECC report of a served read job, from the specification."""

    def __init__(self, num_msg):
        self.num_msg = num_msg

    def head(self, job):
        """Header fields of every packet to the job's initiator."""
        return dict(dst_node=job["peer_node"], dst_vi=job["peer_vi"], src_vi=job["vi"], pdid=job["pdid"],
                    read_tag=job["read_tag"], peer_inc=job["peer_inc"])

    def responses(self, job, mem):
        """Packet number, destination VA, length and payload of each READ_RESP."""
        out = []
        for number, (offset, size) in enumerate(split(job["dst_va"], job["len"], 1024)):
            payload = bytes(mem.byte(job["src_va"] + offset + i) for i in range(size))
            out.append(dict(number=number, va=job["dst_va"] + offset, len=size, payload=payload))
        return out

    def read_err(self, job, status):
        """Descriptor fields of the READ_ERR that ends the job."""
        fields = self.head(job)
        fields.update(opcode=OP_READ_ERR, err_code=status, va=0, len=0, tag=0)
        return fields

    def ecc_report(self, slot):
        """Report of an uncorrectable read of the job held in table entry `slot`."""
        return dict(uncorrected=1, ram=ECC_RAM_TX_JOB, index=slot - self.num_msg, disable_vi=0)

    def source_lines(self, job):
        first = job["src_va"] & ~63
        return range(first, job["src_va"] + job["len"], 64)


class Packet:
    def __init__(self, desc, cycle):
        self.desc = desc
        self.owner = OWNER.unpack(desc["owner"])
        self.tag = TAG.unpack(desc["tag"])
        self.beats = []
        self.cycle = cycle
        self.done = False
        self.need = payload_flits(desc["va"], desc["len"]) if desc["opcode"] in (OP_WRITE, OP_READ_RESP) else 0

    def payload(self):
        raw = b"".join(b.to_bytes(64, "little") for b in self.beats)
        low = self.desc["va"] % 64
        return raw[low : low + self.desc["len"]], raw


class DoorbellModel:
    """DB_TAIL and DB_HEAD of one VI as the specification gives them."""

    def __init__(self, log2):
        self.size = 1 << log2
        self.tail = 0

    def merged(self, value, strb):
        out = self.tail
        for b in range(4):
            if strb >> b & 1:
                out = (out & ~(0xFF << 8 * b)) | (value & (0xFF << 8 * b))
        return out

    def write_tail(self, value, strb, heads):
        """Outcome of a DB_TAIL write (True when refused), the same for every head it may meet."""
        new = self.merged(value, strb)
        refused = {((new - head) & 0xFFFFFFFF) > self.size for head in heads}
        assert len(refused) == 1, "outcome depends on fetch timing"
        refused = refused.pop() and strb & 0xF != 0
        if strb & 0xF and not refused:
            self.tail = new
        return refused


def secded_width(data_w):
    """Stored width of a SECDED word (Hsiao code, check bits above the data)."""
    return data_w + (data_w + (data_w - 1).bit_length() + 1 - 1).bit_length() + 1


def flip(array, index, bits):
    """Flips code bits of one word in the behavioural array of a RAM."""
    word = int(array[index].value)
    for bit in bits:
        word ^= 1 << bit
    array[index].value = word
