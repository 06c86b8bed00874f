import sys
from pathlib import Path
from types import SimpleNamespace

DV = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "model"))

from khmodel import packet as pk  # noqa: E402
from khmodel import regs as R  # noqa: E402
from khmodel.rdma import DESC_WRITE, RdmaModel  # noqa: E402

NODES = (0x0A, 0x0B)
INCS = (0x11, 0x22)
PDID = 0x55


class FlatMemory:
    def __init__(self, fill=0):
        self.fill = fill

    def read(self, asid, va, size):
        return bytes((self.fill + va + i) & 0xFF for i in range(size))


def setup():
    model = RdmaModel(NODES, INCS)
    model.add_vi(0, 1, True, PDID, 0x101, 0x2000_0000, 4, 0x2800_0000, 4)
    model.add_vi(1, 1, True, PDID, 0x201, 0x2000_0000, 4, 0x2800_0000, 4)
    op, _, _ = model.post(0, 1, DESC_WRITE, 100, 0x1000, 0x5000, NODES[1], 1, 7, [FlatMemory(), FlatMemory(3)])
    return model, op


def write_copy(op, attempt, corrupt=False):
    head = {
        "opcode": pk.WRITE,
        "dst_node": NODES[1],
        "src_node": NODES[0],
        "dst_vi": 1,
        "src_vi": 1,
        "pdid": PDID,
        "tag": pk.make_tag(4, 9, attempt),
        "va": op.remote_va,
        "inc": INCS[0],
    }
    flits = pk.as_ints(pk.build(head, op.source))
    packet = SimpleNamespace(src=0, flits=list(flits), corrupted=False)
    if corrupt:
        # The fabric flips a bit of the copy in flight and keeps what it flipped
        packet.corrupted, packet.corrupt_flit, packet.corrupt_bit = True, 1, 77
        packet.flits[1] ^= 1 << 77
    return packet


def ack(attempt, inc=INCS[0]):
    head = {"opcode": pk.ACK, "dst_node": NODES[0], "src_node": NODES[1], "dst_vi": 1, "tag": pk.make_tag(4, 9, attempt), "inc": inc}
    return SimpleNamespace(dst=0, flits=pk.as_ints(pk.build(head)))


def test_corrupted_copy_is_parsed_as_sent():
    model, op = setup()
    model.on_send(write_copy(op, 0, corrupt=True))
    assert not model.errors
    assert op.sent


def test_first_ack_finishes_later_acks_ignored():
    model, op = setup()
    model.on_send(write_copy(op, 0))
    model.on_send(write_copy(op, 1))
    model.on_deliver(ack(1), 500)
    model.on_deliver(ack(0), 900)
    model.on_deliver(ack(1), 1200)
    assert op.data_done == 500
    assert not model.errors


def test_ack_of_a_copy_never_sent():
    model, op = setup()
    model.on_send(write_copy(op, 0))
    model.on_deliver(ack(3), 400)
    assert any("attempt 3" in error for error in model.errors)


def test_ack_of_another_incarnation_matches_nothing():
    model, op = setup()
    model.on_send(write_copy(op, 0))
    model.on_deliver(ack(0, inc=0x99), 300)
    assert op.data_done == -1
    model.on_deliver(ack(0), 350)
    assert op.data_done == 350
    assert op.status == R.ST_OK
