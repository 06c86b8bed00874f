"""Packet packing and expected behaviour of kh_fmt, written from the interface specification."""

import zlib

FLIT_BYTES = 64
MAX_PAYLOAD_FLITS = 16
MAX_PKT_FLITS = 17

WRITE, MBX, READ_REQ, READ_RESP, READ_ERR, ACK, NACK = range(1, 8)
PAYLOAD_OPS = (WRITE, MBX, READ_RESP)
VC1_OPS = (READ_RESP, READ_ERR, ACK, NACK)
TRACKED_OPS = (WRITE, MBX, READ_REQ, READ_RESP)

# Counter indices
RX_PACKETS, RX_CRC_ERR, RX_BAD_OPCODE, RX_BAD_LEN, RX_BAD_NODE, RX_BAD_VI, RX_BAD_FRAMING = range(5, 12)
LOG_RX_DROP = 2


# PACKED STRUCTS
# Each struct is a list of (name, width), first field in the most significant bits.
def struct_width(spec):
    return sum(width for _, width in spec)


def pack(spec, values):
    word = 0
    for name, width in spec:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name} = {value:#x} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(spec, word):
    out = {}
    for name, width in reversed(spec):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


TX_DESC = [
    ("opcode", 8), ("dst_node", 16), ("dst_vi", 8), ("src_vi", 8), ("pdid", 16), ("tag", 32),
    ("va", 48), ("aux_va", 48), ("len", 32), ("read_tag", 32), ("peer_inc", 16), ("owner", 34),
    ("msg_gen", 16), ("retransmit", 1), ("avoid_valid", 1), ("avoid_path", 4), ("first_time", 32),
    ("req_time", 25),
]
BEAT = [("data", 512), ("last", 1)]
ANSWER = [("nack", 1), ("code", 8), ("dst_node", 16), ("dst_vi", 8), ("src_vi", 8), ("path", 4),
          ("tag", 32), ("inc", 16)]
LAUNCH = [("tag", 32), ("first", 1), ("path", 4), ("owner", 34), ("msg_gen", 16), ("mbx", 1),
          ("vi", 8), ("time_stamp", 32)]
SIDE = [("nflits", 5), ("tracked", 1), ("tag", 32), ("mbx", 1), ("first_time", 32), ("first", 1), ("req_time", 25)]
FLIT = [("head", 1), ("tail", 1), ("data", 512)]
ANSWER_RX = [("nack", 1), ("code", 8), ("tag", 32), ("inc", 16), ("path", 4), ("src_node", 16)]
LOG_REC = [("kind", 8), ("vi", 8), ("node", 16), ("tag", 32), ("code", 8)]
CFG = [("node_id", 16), ("incarnation", 16), ("timeout", 24), ("backoff_base", 24), ("backoff_max", 4),
       ("retry_limit", 4), ("lifetime", 32), ("fabric_lat", 24), ("rx_hold", 24), ("read_timeout", 32),
       ("path_fail_cnt", 8), ("path_holddown", 24), ("path_enable", 16), ("drain", 24),
       ("lifetime_written", 1)]


# HEAD FLIT
# (name, first byte, bytes), little-endian
HEAD = [
    ("opcode", 0, 1), ("nack", 1, 1), ("dst_node", 2, 2), ("src_node", 4, 2), ("dst_vi", 6, 1),
    ("src_vi", 7, 1), ("pdid", 8, 2), ("path", 10, 1), ("flags", 11, 1), ("tag", 12, 4),
    ("va", 16, 8), ("aux_va", 24, 8), ("len", 32, 4), ("inc", 36, 2), ("peer_inc", 38, 2),
    ("read_tag", 40, 4), ("crc", 60, 4),
]


def head_bytes(fields):
    raw = bytearray(FLIT_BYTES)
    for name, first, size in HEAD:
        raw[first:first + size] = int(fields.get(name, 0)).to_bytes(size, "little")
    return bytes(raw)


def head_fields(raw):
    return {name: int.from_bytes(raw[first:first + size], "little") for name, first, size in HEAD}


def to_int(raw):
    return int.from_bytes(raw, "little")


def to_bytes(word):
    return int(word).to_bytes(FLIT_BYTES, "little")


def lane(opcode, va):
    return 0 if opcode == MBX else va % FLIT_BYTES


def payload_count(opcode, va, length):
    if opcode not in PAYLOAD_OPS or length == 0:
        return 0
    return (lane(opcode, va) + length + FLIT_BYTES - 1) // FLIT_BYTES


def place(opcode, va, payload):
    """Payload flits as bytes: byte i at lane (VA + i) mod 64, pad bytes zero."""
    count = payload_count(opcode, va, len(payload))
    buf = bytearray(count * FLIT_BYTES)
    start = lane(opcode, va)
    buf[start:start + len(payload)] = payload
    return [bytes(buf[k * FLIT_BYTES:(k + 1) * FLIT_BYTES]) for k in range(count)]


def seal(fields, payload_flits, bad_crc=False):
    """Flits of a packet as (head, tail, data int); CRC over the zero-CRC head then the payload."""
    fields = dict(fields, crc=0)
    crc = zlib.crc32(head_bytes(fields))
    for flit in payload_flits:
        crc = zlib.crc32(flit, crc)
    if bad_crc:
        crc ^= 1 << (crc % 32)
    fields["crc"] = crc & 0xFFFFFFFF
    raws = [head_bytes(fields)] + list(payload_flits)
    return [(int(k == 0), int(k == len(raws) - 1), to_int(raw)) for k, raw in enumerate(raws)]


# RX EXPECTATION
def length_ok(head):
    op, length, va = head["opcode"], head["len"], head["va"]
    if op in (WRITE, READ_RESP):
        return 1 <= length <= 1024 and (va % 64) + length <= 1024
    if op == MBX:
        return 1 <= length <= 64
    if op == READ_REQ:
        return 1 <= length <= 65536
    return length == 0


def judge_head(head, vc, node_id, num_vi):
    """First failed head check, or None."""
    op = head["opcode"]
    if op not in ((WRITE, MBX, READ_REQ) if vc == 0 else VC1_OPS):
        return RX_BAD_OPCODE
    if not length_ok(head):
        return RX_BAD_LEN
    if head["dst_node"] != node_id:
        return RX_BAD_NODE
    if head["dst_vi"] >= num_vi:
        return RX_BAD_VI
    return None


def consumer_of(op):
    if op == MBX:
        return "mbx"
    if op in (WRITE, READ_REQ):
        return "rx0"
    if op in (READ_RESP, READ_ERR):
        return "rx1"
    return None


class RxModel:
    """Expected outcome of one VC's flit stream (framing, checks, forwarding).

    Forwarded flits carry the index of the input flit they came from, or None
    for the zero flit that ends a packet cut by a head inside it.
    """

    def __init__(self, vc, node_id, num_vi):
        self.vc = vc
        self.node_id = node_id
        self.num_vi = num_vi
        self.in_pkt = False
        self.discard = False
        self.flits = []
        self.forward = None
        self.open = False
        self.expect = 0
        self.head = None
        self.fail = None
        self.out = {"rx0": [], "rx1": [], "mbx": []}  # (head, tail, data, input index)
        self.verdicts = {"rx0": [], "rx1": [], "mbx": []}
        self.counts = {}
        self.answers = []
        self.drops = []

    def _count(self, counter, head=None):
        self.counts[counter] = self.counts.get(counter, 0) + 1
        if counter != RX_PACKETS:
            head = head or {}
            self.drops.append({"kind": LOG_RX_DROP, "vi": head.get("dst_vi", 0), "node": head.get("src_node", 0),
                               "tag": head.get("tag", 0), "code": counter})

    def _crc_ok(self):
        raws = [to_bytes(data) for _, _, data in self.flits]
        head = bytearray(raws[0])
        head[60:64] = bytes(4)
        crc = zlib.crc32(bytes(head))
        for raw in raws[1:]:
            crc = zlib.crc32(raw, crc)
        return crc == self.head["crc"]

    def _end(self, framing):
        if framing:
            self._count(RX_BAD_FRAMING, self.head)
        elif not self._crc_ok():
            self._count(RX_CRC_ERR, self.head)
        elif self.fail == RX_BAD_OPCODE:
            self._count(RX_BAD_OPCODE, self.head)
        elif self.fail == RX_BAD_LEN or len(self.flits) != self.expect:
            self._count(RX_BAD_LEN, self.head)
        elif self.fail is not None:
            self._count(self.fail, self.head)
        else:
            self._count(RX_PACKETS)
            if self.head["opcode"] in (ACK, NACK):
                self.answers.append({
                    "nack": int(self.head["opcode"] == NACK), "code": self.head["nack"], "tag": self.head["tag"],
                    "inc": self.head["inc"], "path": self.head["path"] & 0xF, "src_node": self.head["src_node"],
                })
        self.in_pkt = False

    def _emit(self, head, tail, data, index):
        self.out[self.forward].append((head, tail, data, index))
        if tail:
            self.open = False

    def step(self, flit, index):
        head, tail, data = flit
        if head and self.in_pkt:
            # Cut packet: ends at the consumer with a zero tail flit, counted as framing
            if self.open:
                self._emit(0, 1, 0, None)
                self.verdicts[self.forward].append(0)
            self._end(framing=True)
        if head:
            self.discard = False
            self.head = head_fields(to_bytes(data))
            self.flits = [flit]
            fail = judge_head(self.head, self.vc, self.node_id, self.num_vi)
            self.fail = fail
            length_good = fail is None or fail in (RX_BAD_NODE, RX_BAD_VI)
            self.expect = 1 + payload_count(self.head["opcode"], self.head["va"], self.head["len"]) if length_good else -1
            dest = consumer_of(self.head["opcode"])
            self.forward = dest if fail is None and dest is not None else None
            self.in_pkt = True
            self.open = self.forward is not None
            if self.open:
                last = tail or self.expect == 1
                self._emit(1, int(last), data, index)
                if last:
                    self.verdicts[self.forward].append(int(bool(tail) and self.expect == 1 and self._crc_ok()))
            if tail:
                self._end(framing=False)
            return
        if not self.in_pkt:
            if not self.discard:
                self._count(RX_BAD_FRAMING)
            self.discard = not tail
            return
        position = len(self.flits)  # 0-based index of this flit
        if position == MAX_PKT_FLITS:
            self.flits.append(flit)
            self.discard = not tail
            self._end(framing=True)
            return
        self.flits.append(flit)
        if self.open:
            last = bool(tail) or position == self.expect - 1
            self._emit(0, int(last), data, index)
            if last:
                good = bool(tail) and len(self.flits) == self.expect and self._crc_ok()
                self.verdicts[self.forward].append(int(good))
        if tail:
            self._end(framing=False)


