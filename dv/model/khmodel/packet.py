import zlib

FLIT = 64
MAX_PAYLOAD_FLITS = 16

WRITE, MBX, READ_REQ, READ_RESP, READ_ERR, ACK, NACK = range(1, 8)
OPCODE_NAMES = {1: "WRITE", 2: "MBX", 3: "READ_REQ", 4: "READ_RESP", 5: "READ_ERR", 6: "ACK", 7: "NACK"}
VC_OF = {WRITE: 0, MBX: 0, READ_REQ: 0, READ_RESP: 1, READ_ERR: 1, ACK: 1, NACK: 1}

# NACK codes on the wire
N_PROT, N_FAULT, N_FULL, N_BUSY, N_STALE = 1, 2, 3, 4, 5

# Head flit layout: name -> (first byte, bytes)
LAYOUT = {
    "opcode": (0, 1),
    "nack": (1, 1),
    "dst_node": (2, 2),
    "src_node": (4, 2),
    "dst_vi": (6, 1),
    "src_vi": (7, 1),
    "pdid": (8, 2),
    "path": (10, 1),
    "flags": (11, 1),
    "tag": (12, 4),
    "va": (16, 8),
    "aux_va": (24, 8),
    "len": (32, 4),
    "inc": (36, 2),
    "peer_inc": (38, 2),
    "read_tag": (40, 4),
    "crc": (60, 4),
}


def tag_fields(tag):
    """(index, generation, attempt) of a transaction tag."""
    return tag & 0xFFF, (tag >> 12) & 0xFFFF, (tag >> 28) & 0xF


def make_tag(index, gen, attempt=0):
    return ((attempt & 0xF) << 28) | ((gen & 0xFFFF) << 12) | (index & 0xFFF)


def encode_head(fields):
    raw = bytearray(FLIT)
    for name, value in fields.items():
        first, size = LAYOUT[name]
        raw[first : first + size] = int(value).to_bytes(size, "little")
    return raw


def decode_head(raw):
    head = {name: int.from_bytes(raw[first : first + size], "little") for name, (first, size) in LAYOUT.items()}
    head["reserved"] = bytes(raw[44:60])
    return head


def lane_of_first_byte(opcode, va):
    return 0 if opcode == MBX else va % FLIT


def payload_flits(opcode, va, length):
    if opcode not in (WRITE, MBX, READ_RESP) or length == 0:
        return 0
    return -(-(lane_of_first_byte(opcode, va) + length) // FLIT)


def crc32(head_raw, payload_raws):
    """zlib CRC-32 over the head with bytes 60..63 zero, then every payload flit."""
    zeroed = bytes(head_raw[:60]) + bytes(4)
    return zlib.crc32(zeroed + b"".join(bytes(p) for p in payload_raws)) & 0xFFFFFFFF


def build(fields, payload=b""):
    """List of 64-byte flits (bytes) of one packet with its CRC filled in."""
    fields = dict(fields)
    fields.setdefault("len", len(payload))
    opcode = fields["opcode"]
    count = payload_flits(opcode, fields.get("va", 0), fields["len"])
    if count > MAX_PAYLOAD_FLITS:
        raise ValueError("payload needs more than 16 flits")
    body = bytearray(count * FLIT)
    lane = lane_of_first_byte(opcode, fields.get("va", 0))
    body[lane : lane + len(payload)] = payload
    flits = [bytes(body[k * FLIT : (k + 1) * FLIT]) for k in range(count)]
    fields["crc"] = 0
    head = encode_head(fields)
    head[60:64] = crc32(head, flits).to_bytes(4, "little")
    return [bytes(head)] + flits


def parse(flits):
    """(head, payload, crc_ok) of a packet given as 64-byte flits or 512-bit ints."""
    raws = [f if isinstance(f, (bytes, bytearray)) else int(f).to_bytes(FLIT, "little") for f in flits]
    head = decode_head(raws[0])
    ok = crc32(raws[0], raws[1:]) == head["crc"]
    payload = b""
    if head["opcode"] in (WRITE, MBX, READ_RESP) and len(raws) > 1:
        lane = lane_of_first_byte(head["opcode"], head["va"])
        payload = b"".join(raws[1:])[lane : lane + head["len"]]
    return head, payload, ok


def as_ints(flits):
    return [int.from_bytes(f, "little") for f in flits]
