import random
import re
import sys
import zlib
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from env import packet  # noqa: E402
from env.packet import (  # noqa: E402
    Opcode,
    build_packet,
    flit_to_bytes,
    pack_head,
    parse_packet,
    payload_flit_count,
    tag_pack,
    tag_unpack,
    unpack_head,
)
from env.sim import RTL, run  # noqa: E402

HERE = Path(__file__).resolve().parent
PKG = (RTL / "pkg" / "kh_pkg.sv").read_text()


# PACKAGE CROSS-CHECKS


def _param(name):
    return int(re.search(rf"\b{name}\s*=\s*(\d+)", PKG).group(1))


def _width(text):
    """Width of a packed field type as declared in kh_head_t."""
    text = text.strip()
    if text in ("kh_nack_e", "kh_opcode_e"):
        return 8
    if text == "kh_tag_t":
        return _param("TAG_ATTEMPT_W") + _param("TAG_GEN_W") + _param("TAG_INDEX_W")
    match = re.fullmatch(r"logic\s*\[(.+):0\]", text)
    high = match.group(1)
    for name in re.findall(r"[A-Z_]+_W", high):
        high = high.replace(name, str(_param(name)))
    return eval(high, {}) + 1


def test_head_layout_matches_package():
    body = PKG.split("} kh_head_t;")[0].rsplit("typedef struct packed {", 1)[1]
    fields = re.findall(r"^\s*(\w+(?:\s*\[[^\]]+\])?)\s+(\w+);", body, re.M)
    # Declared from byte 63 down, so the last field sits at bit 0
    position = 0
    layout = {}
    for kind, name in reversed(fields):
        width = _width(kind)
        layout[name] = (position // 8, width // 8)
        position += width
    assert position == 512
    assert layout == {name: (first, size) for name, first, size in packet.HEAD_FIELDS}


@pytest.mark.parametrize(
    "enum_name, cls, prefix",
    [
        ("kh_opcode_e", packet.Opcode, "OP_"),
        ("kh_nack_e", packet.Nack, "NACK_"),
        ("kh_status_e", packet.Status, "ST_"),
        ("kh_chan_state_e", packet.ChanState, "CH_"),
        ("kh_mem_fault_e", packet.MemFault, "MFLT_"),
    ],
)
def test_enums_match_package(enum_name, cls, prefix):
    body = PKG.split(f"}} {enum_name};")[0].rsplit("typedef enum", 1)[1]
    values = {name[len(prefix) :]: int(value) for name, value in re.findall(r"(\w+)\s*=\s*\d+'d(\d+)", body)}
    assert values == {member.name: member.value for member in cls}


def test_tag_fields():
    assert tag_pack(0xABC, 0x1234, 0x5) == 0x5_1234_ABC
    assert tag_unpack(0x5_1234_ABC) == (0xABC, 0x1234, 0x5)


# PACKETS


def test_head_bytes_little_endian():
    flit = pack_head({"opcode": Opcode.MBX, "dst_node": 0x1234, "va": 0x0102030405, "crc": 0xDEADBEEF})
    raw = flit_to_bytes(flit)
    assert raw[0] == 2 and raw[2:4] == b"\x34\x12"
    assert raw[16:21] == bytes([5, 4, 3, 2, 1])
    assert raw[60:64] == bytes.fromhex("efbeadde")
    assert flit & 0xFF == 2 and (flit >> (8 * 60)) == 0xDEADBEEF
    assert unpack_head(flit)["dst_node"] == 0x1234


def test_payload_placement_and_crc():
    payload = bytes(range(1, 101))
    fields = {"opcode": Opcode.WRITE, "va": 0x1000 + 0x3C, "path": 3, "dst_node": 9}
    flits = build_packet(fields, payload)
    assert len(flits) == 1 + 3  # lanes 60..159
    raws = [flit_to_bytes(f) for f in flits]
    assert raws[1][:60] == bytes(60) and raws[1][60:] == payload[:4]
    assert raws[2] == payload[4:68]
    assert raws[3][:32] == payload[68:] and raws[3][32:] == bytes(32)
    head = bytearray(raws[0])
    crc = int.from_bytes(head[60:64], "little")
    head[60:64] = bytes(4)
    assert crc == zlib.crc32(bytes(head) + b"".join(raws[1:]))
    parsed, data, ok = parse_packet(flits)
    assert ok and data == payload and parsed["path"] == 3 and parsed["len"] == 100


def test_mailbox_starts_at_lane_zero():
    flits = build_packet({"opcode": Opcode.MBX, "va": 0x20}, b"\xAA" * 10)
    assert len(flits) == 2
    assert flit_to_bytes(flits[1]) == b"\xAA" * 10 + bytes(54)


def test_flit_counts():
    assert payload_flit_count({"opcode": Opcode.WRITE, "va": 0, "len": 1024}) == 16
    assert payload_flit_count({"opcode": Opcode.WRITE, "va": 1, "len": 1024}) == 17
    assert payload_flit_count({"opcode": Opcode.READ_REQ, "va": 0, "len": 4096}) == 0
    assert payload_flit_count({"opcode": Opcode.ACK}) == 0
    assert len(build_packet({"opcode": Opcode.READ_REQ, "len": 65536})) == 1
    with pytest.raises(ValueError):
        build_packet({"opcode": Opcode.WRITE, "va": 1}, bytes(1024))


def test_corruption_fails_crc():
    rng = random.Random(3)
    for _ in range(200):
        length = rng.randint(1, 1024 - 63)
        flits = build_packet({"opcode": Opcode.WRITE, "va": rng.randrange(1 << 48)}, rng.randbytes(length))
        index = rng.randrange(len(flits))
        flits[index] ^= 1 << rng.randrange(512)
        assert not parse_packet(flits)[2]


def test_roundtrip_random_heads():
    rng = random.Random(4)
    for _ in range(200):
        fields = {name: rng.getrandbits(8 * size) for name, _, size in packet.HEAD_FIELDS if name != "crc"}
        fields["opcode"] = Opcode.ACK
        head, payload, ok = parse_packet(build_packet(fields))
        assert ok and payload == b""
        assert all(head[name] == value for name, value in fields.items())


# MODELS ON THE LOOPBACK


def test_models_on_loopback():
    run(
        toplevel="kh_env_loop",
        sources=[RTL / "pkg" / "kh_pkg.sv", HERE / "kh_env_loop.sv"],
        module="env_selftest",
        test_dir=HERE,
        build_name="venv/env",
        seed=7,
    )
