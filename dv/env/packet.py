import zlib
from enum import IntEnum

FLIT_BYTES = 64
FLIT_BITS = FLIT_BYTES * 8
MAX_PAYLOAD_FLITS = 16
RX_CREDITS = 64
PAGE_BYTES = 4096

# ENUMS FROM KH_PKG


class Opcode(IntEnum):
    NONE = 0
    WRITE = 1
    MBX = 2
    READ_REQ = 3
    READ_RESP = 4
    READ_ERR = 5
    ACK = 6
    NACK = 7


class Nack(IntEnum):
    NONE = 0
    PROT = 1
    FAULT = 2
    FULL = 3
    BUSY = 4
    STALE = 5


class Status(IntEnum):
    OK = 0
    PROT = 1
    FAULT = 2
    SRC_FAULT = 3
    TIMEOUT = 4
    FULL = 5
    BUSY = 6
    BAD_DESC = 7
    FLUSHED = 8
    ECC = 9
    STALE = 10


class ChanState(IntEnum):
    IDLE = 0
    ONGOING = 1
    ACKED = 2
    NACKED = 3
    TIMEOUT = 4


class MemFault(IntEnum):
    NONE = 0
    PAGE = 1
    PERM = 2
    OTHER = 3


# HEAD FLIT LAYOUT
# (name, first byte, size in bytes), every field little-endian
HEAD_FIELDS = (
    ("opcode", 0, 1),
    ("nack", 1, 1),
    ("dst_node", 2, 2),
    ("src_node", 4, 2),
    ("dst_vi", 6, 1),
    ("src_vi", 7, 1),
    ("pdid", 8, 2),
    ("path", 10, 1),
    ("flags", 11, 1),
    ("tag", 12, 4),
    ("va", 16, 8),
    ("aux_va", 24, 8),
    ("len", 32, 4),
    ("inc", 36, 2),
    ("peer_inc", 38, 2),
    ("read_tag", 40, 4),
    ("reserved", 44, 16),
    ("crc", 60, 4),
)
HEAD_FIELD_NAMES = tuple(name for name, _, _ in HEAD_FIELDS)

# Tag {attempt, generation, index}
TAG_INDEX_W = 12
TAG_GEN_W = 16
TAG_ATTEMPT_W = 4

# Read tag {chunk generation, chunk index}
RTAG_INDEX_W = 8
RTAG_GEN_W = 24

PAYLOAD_OPCODES = (Opcode.WRITE, Opcode.MBX, Opcode.READ_RESP)
VC1_OPCODES = (Opcode.READ_RESP, Opcode.READ_ERR, Opcode.ACK, Opcode.NACK)


def opcode_vc(opcode):
    return 1 if opcode in VC1_OPCODES else 0


def packet_class(opcode):
    """Drop class of a packet: request, answer or read."""
    if opcode in (Opcode.ACK, Opcode.NACK):
        return "answer"
    if opcode in (Opcode.READ_RESP, Opcode.READ_ERR):
        return "read"
    return "request"


def tag_pack(index, gen, attempt=0):
    return (
        (attempt & ((1 << TAG_ATTEMPT_W) - 1)) << (TAG_INDEX_W + TAG_GEN_W)
        | (gen & ((1 << TAG_GEN_W) - 1)) << TAG_INDEX_W
        | (index & ((1 << TAG_INDEX_W) - 1))
    )


def tag_unpack(tag):
    return (
        tag & ((1 << TAG_INDEX_W) - 1),
        (tag >> TAG_INDEX_W) & ((1 << TAG_GEN_W) - 1),
        (tag >> (TAG_INDEX_W + TAG_GEN_W)) & ((1 << TAG_ATTEMPT_W) - 1),
    )


def read_tag_pack(index, gen):
    return ((gen & ((1 << RTAG_GEN_W) - 1)) << RTAG_INDEX_W) | (index & ((1 << RTAG_INDEX_W) - 1))


def read_tag_unpack(read_tag):
    return read_tag & ((1 << RTAG_INDEX_W) - 1), read_tag >> RTAG_INDEX_W


# FLIT CONVERSION


def flit_to_bytes(flit):
    return int(flit).to_bytes(FLIT_BYTES, "little")


def bytes_to_flit(data):
    assert len(data) == FLIT_BYTES
    return int.from_bytes(bytes(data), "little")


def head_to_bytes(fields):
    """Pack a head dict into 64 bytes. Missing fields are zero."""
    fields = dict(fields)
    if "tag" not in fields and any(k in fields for k in ("tag_index", "tag_gen", "tag_attempt")):
        fields["tag"] = tag_pack(fields.get("tag_index", 0), fields.get("tag_gen", 0), fields.get("tag_attempt", 0))
    unknown = set(fields) - set(HEAD_FIELD_NAMES) - {"tag_index", "tag_gen", "tag_attempt"}
    if unknown:
        raise KeyError(f"unknown head fields {sorted(unknown)}")
    raw = bytearray(FLIT_BYTES)
    for name, first, size in HEAD_FIELDS:
        value = int(fields.get(name, 0))
        if value < 0 or value >= 1 << (8 * size):
            raise ValueError(f"head field {name} = {value:#x} does not fit {size} bytes")
        raw[first : first + size] = value.to_bytes(size, "little")
    return bytes(raw)


def bytes_to_head(raw):
    head = {}
    for name, first, size in HEAD_FIELDS:
        head[name] = int.from_bytes(raw[first : first + size], "little")
    head["tag_index"], head["tag_gen"], head["tag_attempt"] = tag_unpack(head["tag"])
    return head


def pack_head(fields):
    return bytes_to_flit(head_to_bytes(fields))


def unpack_head(flit):
    return bytes_to_head(flit_to_bytes(flit))


# PAYLOAD PLACEMENT


def payload_offset(head):
    """Byte lane of the first payload byte. A mailbox packet starts at lane 0."""
    if head.get("opcode", 0) == Opcode.MBX:
        return 0
    return int(head.get("va", 0)) % FLIT_BYTES


def payload_flit_count(head):
    """Payload flits that follow the head, from opcode, VA and length."""
    if head.get("opcode", 0) not in PAYLOAD_OPCODES:
        return 0
    length = int(head.get("len", 0))
    if length == 0:
        return 0
    return (payload_offset(head) + length + FLIT_BYTES - 1) // FLIT_BYTES


def packet_flit_count(head):
    return 1 + payload_flit_count(head)


def place_payload(head, payload):
    """Payload flits as bytes, each byte at lane (offset + i) mod 64, pads zero."""
    count = payload_flit_count(head)
    buf = bytearray(count * FLIT_BYTES)
    offset = payload_offset(head)
    buf[offset : offset + len(payload)] = payload
    return [bytes(buf[k * FLIT_BYTES : (k + 1) * FLIT_BYTES]) for k in range(count)]


def packet_crc(head_raw, payload_raw):
    """CRC-32 over the head with its CRC field zero, then every payload flit byte."""
    head_zero = bytearray(head_raw)
    head_zero[60:64] = bytes(4)
    crc = zlib.crc32(bytes(head_zero))
    for flit in payload_raw:
        crc = zlib.crc32(flit, crc)
    return crc & 0xFFFFFFFF


# PACKETS


def build_packet(fields, payload=b"", crc=None):
    """Flits of a packet as 512-bit ints, head first.

    The head length defaults to the payload length. A READ_REQ names its
    length in the head and carries no payload. crc overrides the computed
    value, to build a corrupted packet.
    """
    fields = dict(fields)
    payload = bytes(payload)
    if "len" not in fields:
        fields["len"] = len(payload)
    opcode = fields.get("opcode", 0)
    if opcode in PAYLOAD_OPCODES:
        if fields["len"] != len(payload):
            raise ValueError(f"len {fields['len']} differs from payload length {len(payload)}")
        if payload_flit_count(fields) > MAX_PAYLOAD_FLITS:
            raise ValueError(f"payload of {len(payload)} bytes at lane {payload_offset(fields)} needs too many flits")
    elif payload:
        raise ValueError(f"opcode {opcode} carries no payload")
    fields["crc"] = 0
    head_raw = head_to_bytes(fields)
    payload_raw = place_payload(fields, payload)
    fields["crc"] = packet_crc(head_raw, payload_raw) if crc is None else crc
    head_raw = head_to_bytes(fields)
    return [bytes_to_flit(head_raw)] + [bytes_to_flit(flit) for flit in payload_raw]


def parse_packet(flits):
    """Return (head dict, payload bytes, crc_ok) of a packet given as flits."""
    raws = [flit_to_bytes(flit) for flit in flits]
    head = bytes_to_head(raws[0])
    crc_ok = packet_crc(raws[0], raws[1:]) == head["crc"]
    payload = b""
    if head["opcode"] in PAYLOAD_OPCODES and len(raws) > 1:
        joined = b"".join(raws[1:])
        offset = payload_offset(head)
        payload = joined[offset : offset + head["len"]]
    return head, payload, crc_ok


def well_formed(head, flit_count):
    """True when the flit count matches what the head announces."""
    return flit_count == packet_flit_count(head)


def describe(head):
    """Short text for logs."""
    try:
        opcode = Opcode(head["opcode"]).name
    except ValueError:
        opcode = f"op{head['opcode']}"
    text = (
        f"{opcode} {head['src_node']}.{head['src_vi']}->{head['dst_node']}.{head['dst_vi']}"
        f" path {head['path']} tag {head['tag_index']}/{head['tag_gen']}/{head['tag_attempt']}"
        f" va {head['va']:#x} len {head['len']}"
    )
    if head["opcode"] == Opcode.NACK:
        text += f" nack {head['nack']}"
    return text
