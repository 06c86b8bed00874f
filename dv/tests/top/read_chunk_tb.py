import cocotb
from rdma_tb import RdmaBench, data_va
from read_resend_tb import WHEEL_SLACK, copy_mismatches, tag_key, wait_record

from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import CHUNK_BYTES, DESC_READ

VI, OWNER_VI = 1, 2
# The first READ_REQ times out while later chunks of its READ are open
CHUNK_GLOBALS = {"TIMEOUT": 2048}
CHUNK_INDEX_MASK = 0xFF  # read_tag bits 7:0
# A short first chunk up to a 64 KiB boundary of the local VA, then more whole
# chunks than the small build's 16 read chunks, so later chunks wait for the
# entries that earlier ones free
HEAD_BYTES = 0x2C0
WHOLE_CHUNKS = 17
TAIL_BYTES = 0x1A3
LENGTH = HEAD_BYTES + WHOLE_CHUNKS * CHUNK_BYTES + TAIL_BYTES


def chunk_cuts():
    """(offset, size) of every chunk of the READ."""
    cuts = [(0, HEAD_BYTES)]
    cuts += [(HEAD_BYTES + n * CHUNK_BYTES, CHUNK_BYTES) for n in range(WHOLE_CHUNKS)]
    cuts.append((HEAD_BYTES + WHOLE_CHUNKS * CHUNK_BYTES, TAIL_BYTES))
    return cuts


class FirstAckLoss:
    """Loses the answer to the first copy of the first chunk's READ_REQ."""

    def __init__(self, bench, local_va):
        self.local_va = local_va
        self.first = None  # (index, gen) of the first chunk's READ_REQ
        self.dropped = []
        bench.fabric.intercept = self.intercept

    def intercept(self, packet):
        head = packet.head
        if packet.src == 0 and head["opcode"] == pk.READ_REQ and head["tag_attempt"] == 0:
            if self.first is None and head["aux_va"] == self.local_va:
                self.first = tag_key(head)
            return None
        if packet.src == 1 and head["opcode"] in (pk.ACK, pk.NACK) and head["tag_attempt"] == 0:
            if tag_key(head) == self.first:
                self.dropped.append(packet)
                return "drop"
        return None


def first_copies(fabric):
    """First copy of every READ_REQ of node 0, by its chunk's aux_va."""
    out = {}
    for packet in fabric.sent(src=0, opcode=pk.READ_REQ):
        if packet.head["tag_attempt"] == 0:
            out.setdefault(packet.head["aux_va"], packet)
    return out


def cut_problems(firsts, local_va, remote_va):
    """First READ_REQ copies whose fields are not the chunk cut at 64 KiB boundaries of the local VA."""
    problems = []
    for offset, size in chunk_cuts():
        packet = firsts.get(local_va + offset)
        if packet is None:
            problems.append(f"no READ_REQ with aux_va {local_va + offset:#x}")
            continue
        head = packet.head
        if head["va"] != remote_va + offset or head["len"] != size:
            problems.append(
                f"READ_REQ of aux_va {local_va + offset:#x}: va {head['va']:#x} len {head['len']},"
                f" expected va {remote_va + offset:#x} len {size}"
            )
    return problems


@cocotb.test()
async def test_read_req_resend_in_later_chunk(dut):
    bench = RdmaBench(dut, seed=1701)
    await bench.setup(vis=range(1, 3), globals_=CHUNK_GLOBALS)
    timeout = CHUNK_GLOBALS["TIMEOUT"]

    # One READ of 19 chunks
    local_va = data_va(VI, CHUNK_BYTES - HEAD_BYTES)
    remote_va = data_va(OWNER_VI, 0x3A1, half=1)
    loss = FirstAckLoss(bench, local_va)
    op = bench.post(0, VI, DESC_READ, LENGTH, local_va, remote_va, OWNER_VI)
    await bench.ring(0, VI)
    await wait_record(bench, op, timeout=100000)

    # Every READ_REQ copy, for the log
    for packet in bench.fabric.sent(src=0, opcode=pk.READ_REQ):
        head = packet.head
        bench.log.info(
            "READ_REQ at %d tag %s/%d read tag %#x va %#x aux_va %#x len %d",
            packet.head_cycle,
            tag_key(head),
            head["tag_attempt"],
            head["read_tag"],
            head["va"],
            head["aux_va"],
            head["len"],
        )

    # Field checks come first, as the case can fail them before the READ ends
    firsts = first_copies(bench.fabric)
    problems = copy_mismatches(bench.fabric) + cut_problems(firsts, local_va, remote_va)
    if op.record["status"] != R.ST_OK:
        problems.append(f"{op}: record status {op.record['status']}, expected OK")
    if problems:
        raise AssertionError("READ_REQ copies of a multi-chunk READ: " + "; ".join(problems))

    # The case was reached: the first READ_REQ fell due while a later chunk held its chunk index.
    # Its resend then either repeats the first copy's fields (checked above) or is cancelled.
    assert loss.first is not None and loss.dropped, "the first chunk's READ_REQ answer was not dropped"
    copies = [p for p in bench.fabric.sent(src=0, opcode=pk.READ_REQ) if tag_key(p.head) == loss.first]
    due = copies[0].head_cycle + timeout
    if len(copies) >= 2:
        resend = copies[1].head_cycle
        assert due <= resend <= due + WHEEL_SLACK + 64, f"first READ_REQ resent at {resend}, due {due}"
    landed = {}
    for packet in bench.fabric.delivered(dst=0, opcode=pk.READ_RESP):
        tag = packet.head["read_tag"]
        landed[tag] = max(landed.get(tag, 0), packet.delivered_tail_cycle)
    first_chunk = firsts[local_va]
    reuses = [
        packet
        for aux_va, packet in firsts.items()
        if aux_va != local_va
        and packet.head["read_tag"] & CHUNK_INDEX_MASK == first_chunk.head["read_tag"] & CHUNK_INDEX_MASK
        and packet.head_cycle < due
        and landed.get(packet.head["read_tag"], 0) > due
    ]
    assert reuses, f"no later chunk held the first chunk's index when its READ_REQ fell due at {due}"
    bench.log.info(
        "first READ_REQ %s left at %d, fell due at %d, %d copies in all, read tag reused at %d; record AW %d",
        loss.first,
        copies[0].head_cycle,
        due,
        len(copies),
        reuses[0].head_cycle,
        op.record_aw,
    )
    await bench.finish()
