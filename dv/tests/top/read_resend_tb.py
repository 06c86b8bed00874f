import cocotb
from rdma_tb import PRIV, RdmaBench, data_va

from env.harness import Watchdog
from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_READ

TRACKED = (pk.WRITE, pk.MBX, pk.READ_REQ, pk.READ_RESP)
# Fields that every copy of a tracked packet repeats from its first copy
SAME_FIELDS = ("opcode", "dst_node", "src_node", "dst_vi", "src_vi", "pdid", "va", "aux_va", "len", "inc", "peer_inc", "read_tag")
# A's READ_REQ must time out while it is still tracked, well after A completed
READ_GLOBALS = {"TIMEOUT": 2048, "READ_TIMEOUT": 30000}
VI, OWNER_VI = 1, 2
# The lazy wheel pops an entry within min(TIMEOUT, BACKOFF_BASE), and the resend is requested within 64 more
WHEEL_SLACK = 512 + 64
SETTLE = 400


def tag_key(head):
    return head["tag_index"], head["tag_gen"]


class ReadPair:
    """READ A of VI 1 on node 0 whose READ_REQ ACK is lost, and optionally a READ B held open by the owner."""

    def __init__(self, bench):
        self.bench = bench
        self.a_key = None  # (index, gen) of A's READ_REQ
        self.a_read_tag = None
        self.b_read_tag = None
        self.b = None
        self.dropped = []
        bench.fabric.intercept = self.intercept

    def intercept(self, packet):
        head = packet.head
        if packet.src == 0 and head["opcode"] == pk.READ_REQ and head["tag_attempt"] == 0:
            if self.a_key is None:
                self.a_key = tag_key(head)
                self.a_read_tag = head["read_tag"]
            elif self.b is not None and self.b_read_tag is None and head["aux_va"] == self.b.local_va:
                self.b_read_tag = head["read_tag"]
            return None
        if packet.src != 1 or head["tag_attempt"] != 0:
            return None
        if head["opcode"] in (pk.ACK, pk.NACK) and tag_key(head) == self.a_key:
            # Answers to A's READ_REQ are lost. The ACKs of its READ_RESPs leave node 0
            self.dropped.append(packet)
            return "drop"
        if head["opcode"] == pk.READ_RESP and self.b_read_tag is not None and head["read_tag"] == self.b_read_tag:
            self.dropped.append(packet)
            return "drop"
        return None

    def a_copies(self):
        return [
            p
            for p in self.bench.fabric.sent(src=0, opcode=pk.READ_REQ)
            if tag_key(p.head) == self.a_key
        ]


def copy_mismatches(fabric):
    """Copies of a tracked packet whose fields differ from its first copy's."""
    first = {}
    out = []
    for packet in fabric.sent():
        if packet.opcode not in TRACKED:
            continue
        key = (packet.src, packet.head["inc"]) + tag_key(packet.head)
        if key not in first:
            first[key] = packet
            continue
        want = first[key].head
        wrong = {name: packet.head[name] for name in SAME_FIELDS if packet.head[name] != want[name]}
        if wrong:
            fields = ", ".join(f"{name} {value:#x} (first copy {want[name]:#x})" for name, value in wrong.items())
            out.append(f"{packet} at cycle {packet.head_cycle}: {fields}")
    return out


async def wait_record(bench, op, timeout=20000):
    deadline = bench.cycle + timeout
    while op.record is None:
        await bench.consume(op.node, op.vi)
        bench.raise_errors()
        if bench.cycle > deadline:
            raise Watchdog(f"{op}: no CQ record by cycle {bench.cycle}")
        await bench.h.cycles(16)


async def stale_answers(bench):
    value, resp = await bench.host(0).read64(R.counter_addr("STALE_ANSWER"), PRIV)
    assert resp == 0, "STALE_ANSWER read refused"
    return value & 0xFFFF_FFFF


async def complete_a(bench, pair):
    a = bench.post(0, VI, DESC_READ, 1434, data_va(VI, 0xE1), data_va(OWNER_VI, 0x55A, half=1), OWNER_VI)
    await bench.ring(0, VI)
    await wait_record(bench, a)
    assert a.record["status"] == R.ST_OK, f"{a}: record status {a.record['status']}"
    copies = pair.a_copies()
    assert copies and pair.dropped, "A's READ_REQ answer was not dropped"
    due = copies[0].head_cycle + bench.settings["TIMEOUT"]
    assert a.record_aw < due, f"{a}: record at {a.record_aw}, after its READ_REQ timed out at {due}"
    bench.log.info("A: READ_REQ tag %s left at %d, record AW %d, timeout due %d", pair.a_key, copies[0].head_cycle, a.record_aw, due)
    return a, due


def a_problems(bench, pair, a):
    problems = []
    late = [p for p in pair.a_copies() if p.head_cycle > a.record_aw]
    if late:
        first = late[0]
        problems.append(
            f"A's READ_REQ (tag {pair.a_key[0]}/{pair.a_key[1]}) sent again with attempt"
            f" {first.head['tag_attempt']} at cycle {first.head_cycle}, after A's CQ record at {a.record_aw}"
        )
    problems += copy_mismatches(bench.fabric)
    return problems


async def setup(dut, seed):
    bench = RdmaBench(dut, seed=seed)
    await bench.setup(vis=range(1, 3), globals_=READ_GLOBALS)
    bench.settings = dict(READ_GLOBALS)
    return bench


@cocotb.test()
async def test_read_req_resend_other_read(dut):
    bench = await setup(dut, 1601)
    pair = ReadPair(bench)
    a, due = await complete_a(bench, pair)

    # READ B on the same VI, its READ_RESPs lost once so it is open when A's READ_REQ times out
    b = bench.post(0, VI, DESC_READ, 1818, data_va(VI, 0x1266), data_va(OWNER_VI, 0x1841, half=1), OWNER_VI)
    pair.b = b
    await bench.ring(0, VI)
    await bench.h.until(due + WHEEL_SLACK + SETTLE)
    assert pair.b_read_tag is not None, "B's READ_REQ did not leave"
    open_at_due = b.record is None
    await wait_record(bench, b, timeout=4 * bench.settings["TIMEOUT"])
    bench.log.info(
        "B: read tag %#x (A's %#x), %d packets dropped, record AW %s (A's READ_REQ due %d)",
        pair.b_read_tag,
        pair.a_read_tag,
        len(pair.dropped),
        b.record_aw,
        due,
    )
    assert open_at_due and b.record_aw > due, f"B completed at {b.record_aw}, before A's READ_REQ timed out at {due}"

    problems = a_problems(bench, pair, a)
    if problems:
        raise AssertionError("READ_REQ resend after its READ completed: " + "; ".join(problems))
    await bench.finish()


@cocotb.test()
async def test_read_req_timeout_not_stale(dut):
    bench = await setup(dut, 1602)
    pair = ReadPair(bench)
    a, due = await complete_a(bench, pair)

    before = await stale_answers(bench)
    start = bench.cycle
    await bench.h.until(due + WHEEL_SLACK + SETTLE)
    after = await stale_answers(bench)
    answers = [p for p in bench.fabric.delivered(dst=0, after=start) if p.opcode in (pk.ACK, pk.NACK)]
    bench.log.info("STALE_ANSWER %d before A's READ_REQ timeout, %d after, %d answers reached node 0", before, after, len(answers))

    problems = a_problems(bench, pair, a)
    if after - before > len(answers):
        problems.append(
            f"STALE_ANSWER rose by {after - before} from cycle {start} to {bench.cycle} over A's READ_REQ timeout"
            f" at {due}, while {len(answers)} answers reached node 0"
        )
    if problems:
        raise AssertionError("READ_REQ timeout after its READ completed: " + "; ".join(problems))
    await bench.finish()
