import random

import cocotb
from env import cover
from env.packet import RX_CREDITS
from rdma_tb import MBX_LOG2, NODES, PDID, asid_of
from recovery_tb import KIB64, TRACKED, RecoveryBench, mbx_ring, tag_key

from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_READ, DESC_WRITE

B_HOLD = 2000


async def counter_deltas(bench, k, before):
    after = await bench.counters(k, tuple(before))
    return {name: after[name] - before[name] for name in before}


def longest_run(cycles):
    """Longest run of consecutive cycles in a sorted list."""
    best = run = 0
    last = None
    for cycle in cycles:
        run = run + 1 if last is not None and cycle == last + 1 else 1
        best = max(best, run)
        last = cycle
    return best


# RECEIVE HOLD BOUND

# D > 2 * (W + H + M), where M is the longest memory write time, the hold included
HOLD_GLOBALS = {"LIFETIME": 6000, "FABRIC_LAT": 400, "RX_HOLD": 512, "DRAIN": 6144, "TIMEOUT": 1024}
HOLD_COUNTERS = ("MBX_HOLD_DROP", "MBX_DUP", "MBX_DELIVERED", "MBX_NACK_FULL", "RETRANSMIT", "STALE_ANSWER")
STRANGER = 0x0C  # a sender with no port, whose answers go nowhere
FILL_VIS = (1, 2, 3, 4)
MESSAGE_VIS = (5, 6)


def stranger_message(dst_vi, index, payload):
    head = {
        "opcode": pk.MBX,
        "dst_node": NODES[1],
        "src_node": STRANGER,
        "dst_vi": dst_vi,
        "pdid": PDID,
        "path": index % 4,
        "tag": pk.make_tag(index, 11),
        "inc": 0x33,
    }
    return pk.as_ints(pk.build(head, payload))


@cocotb.test()
async def test_mailbox_hold_drop(dut):
    bench = RecoveryBench(dut, seed=901, watchdog=120000)
    rng = random.Random(901)
    await bench.setup(vis=FILL_VIS + MESSAGE_VIS, globals_=HOLD_GLOBALS)
    settings = bench.settings
    boxes = bench.mailboxes
    boxes.start_consumers(MESSAGE_VIS)
    before = [await bench.counters(k, HOLD_COUNTERS) for k in range(2)]

    # The receiver's memory takes no write and returns no B response for a while. Messages from a
    # stranger take every pending entry of the mailbox, so the messages of node 0 behind them wait
    memory = bench.memory(1)
    memory.hold_aw(B_HOLD)
    memory.hold_b(B_HOLD)
    hold_start = bench.cycle
    fills = {}
    for n in range(8 * len(FILL_VIS)):
        vi = FILL_VIS[n % len(FILL_VIS)]
        payload = f"stranger {n} to VI {vi} ".encode() * 2
        fills.setdefault(vi, []).append(payload + bytes(64 - len(payload)))
        bench.fabric.inject(1, stranger_message(vi, n, payload), delay=4 + 3 * n)
    await bench.h.cycles(8 * len(FILL_VIS) * 3 + 20)
    senders = [cocotb.start_soon(boxes.sender(0, vi, vi, 8, rng, gap=(0, 20))) for vi in MESSAGE_VIS]
    for task in senders:
        await task
    await boxes.finish(timeout=60000)
    await bench.finish(timeout=30000)
    boxes.check(allowed=((R.ACKED, R.ST_OK), (R.TIMEOUT, R.ST_TIMEOUT)))

    receiver = await counter_deltas(bench, 1, before[1])
    sender = await counter_deltas(bench, 0, before[0])
    bench.log.info("receiver %s, sender %s, memory held from cycle %d", receiver, sender, hold_start)
    assert receiver["MBX_HOLD_DROP"] > 0, "no mailbox packet was held past H"

    # Each stranger message is in its ring at most once, and exactly once when it was ACKed
    acked = {p.head["tag"] for p in bench.fabric.sent(src=1, opcode=pk.ACK) if p.head["dst_node"] == STRANGER}
    for vi, payloads in fills.items():
        ring = [memory.read(asid_of(1, vi), mbx_ring(vi) + 64 * slot, 64) for slot in range(1 << MBX_LOG2)]
        for n, payload in enumerate(payloads):
            times = ring.count(payload)
            tag = pk.make_tag(FILL_VIS.index(vi) + len(FILL_VIS) * n, 11)
            assert times <= 1 and (times == 1 or tag not in acked), f"stranger message {n} of VI {vi} in its ring {times} times"

    # A copy dropped for the hold bound gets no answer, and its message is sent again or times out
    answers = {}
    for p in bench.fabric.sent(src=1):
        if p.opcode in (pk.ACK, pk.NACK):
            answers.setdefault((p.head["dst_node"], p.head["tag"]), []).append(p)
    unanswered = [
        p
        for p in bench.fabric.delivered(dst=1, opcode=pk.MBX)
        if not [a for a in answers.get((p.head["src_node"], p.head["tag"]), []) if a.head_cycle > p.delivered_head_cycle]
    ]
    assert len(unanswered) >= receiver["MBX_HOLD_DROP"], f"{len(unanswered)} copies unanswered, {receiver}"
    assert len(unanswered) <= receiver["MBX_HOLD_DROP"] + receiver["MBX_DUP"], f"{len(unanswered)} unanswered, {receiver}"
    mine = [p for p in unanswered if p.src == 0]
    assert mine, "no copy of node 0 was dropped"
    for p in mine:
        copies = bench.requests[(0,) + tag_key(p.head)]
        later = [c for c in copies if c.head_cycle > p.head_cycle]
        acked = [a for a in bench.answers_to(0, tag_key(p.head)) if a.opcode == pk.ACK]
        message = [m for m in boxes.messages if m.slot[: p.head["len"]] == p.parsed()[1]]
        # An ACK of another copy also ends it, such as when this copy was a duplicate of a pending one
        assert later or acked or (message and message[0].state == R.TIMEOUT), f"{p} dropped and never sent again"
        if later:
            cover.hit("mailbox copy dropped for the hold bound, then sent again")
    stop = settings["LIFETIME"] - settings["FABRIC_LAT"] - settings["RX_HOLD"]
    for copies in bench.requests.values():
        if copies[0].opcode == pk.MBX:
            assert copies[-1].head_cycle - copies[0].head_cycle <= stop, f"{copies[0]}: copy after the retry stop"


# B RESPONSES HELD, ONE WAY

# TIMEOUT and H stay above the hold and the ACK backlog, so no copy is sent twice and none is dropped.
# D > 2 * (W + H + M) for writes of up to 3,800 cycles, the B hold included
ONE_WAY_GLOBALS = {
    "TIMEOUT": 16384,
    "RX_HOLD": 6000,
    "FABRIC_LAT": 400,
    "LIFETIME": 16384,
    "DRAIN": 20480,
}
ONE_WAY_COUNTERS = ("RETRANSMIT", "TIMEOUT", "ACK_RX", "STALE_ANSWER", "ANSWER_DROPPED", "RX_HOLD_DROP", "WRITE_RX")
ONE_WAY_BYTES = 128 * 1024
ACK_RUN_MIN = 100


@cocotb.test()
async def test_b_hold_ack_burst(dut):
    bench = RecoveryBench(dut, seed=902, watchdog=100000)
    rng = random.Random(902)
    await bench.setup(vis=(1,), globals_=ONE_WAY_GLOBALS, wait_quiet=False)
    before = [await bench.counters(k, ONE_WAY_COUNTERS) for k in range(2)]
    op = bench.post_pair(0, 1, 1, DESC_WRITE, ONE_WAY_BYTES, rng)

    # The receiver's memory holds every B response. The fabric also holds the answers toward the sender
    # until the receiver stops sending them (its VC1 credits run out), and delivers each ACK twice, so
    # that more than a credit window of them reach the sender back to back
    bench.memory(1).hold_b(B_HOLD)
    bench.fabric.hold(0, 1 << 30)
    bench.fabric.intercept = lambda packet: "duplicate" if packet.src == 1 and packet.opcode == pk.ACK else None
    await bench.ring_all()

    def acks_sent():
        return len(bench.fabric.sent(src=1, opcode=pk.ACK))

    # No tracked packet leaves within D of reset
    await bench.h.wait_for(lambda: acks_sent() >= RX_CREDITS, ONE_WAY_GLOBALS["DRAIN"] + 20000, "a credit window of ACKs")
    count = -1
    while count != acks_sent():
        count = acks_sent()
        await bench.h.cycles(300)
    bench.log.info("%d ACKs held in the fabric", count)
    bench.fabric.release(0)
    await bench.wait_ops([op], 30000)
    await bench.finish(timeout=20000)

    sender = await counter_deltas(bench, 0, before[0])
    receiver = await counter_deltas(bench, 1, before[1])
    acks = sorted(p.delivered_tail_cycle for p in bench.fabric.delivered(dst=0, opcode=pk.ACK))
    run = longest_run(acks)
    bench.log.info("sender %s, receiver %s, %d ACKs, longest back-to-back run %d", sender, receiver, len(acks), run)
    assert run >= ACK_RUN_MIN, f"longest run of ACKs back to back is {run}"
    sent = [p for copies in bench.requests.values() for p in copies if p.src == 0]
    assert sender["RETRANSMIT"] == 0 and sender["TIMEOUT"] == 0, f"sender {sender}"
    assert all(len(copies) == 1 for copies in bench.requests.values()), "a packet was sent twice"
    duplicates = [p for p in bench.fabric.delivered(dst=0, opcode=pk.ACK) if p.duplicate_of is not None]
    assert sender["ACK_RX"] == len(sent), f"sender {sender}, {len(sent)} packets"
    assert sender["STALE_ANSWER"] == len(duplicates), f"sender {sender}, {len(duplicates)} duplicate ACKs"
    assert receiver["RX_HOLD_DROP"] == 0 and receiver["WRITE_RX"] == len(sent), f"receiver {receiver}"
    assert sender["ANSWER_DROPPED"] == 0 and receiver["ANSWER_DROPPED"] == 0
    assert op.record["status"] == R.ST_OK


# B RESPONSES HELD, BOTH WAYS, UNDER READS

BOTH_WAYS_HOLD = 3000


@cocotb.test()
async def test_b_hold_reads_both_ways(dut):
    bench = RecoveryBench(dut, seed=903, watchdog=120000)
    rng = random.Random(903)
    await bench.setup(vis=(1, 2, 3), wait_quiet=False)
    ops = []
    for k in range(2):
        for vi in (1, 2):
            ops.append(bench.post_pair(k, vi, vi, DESC_READ, KIB64, rng))
        ops.append(bench.post_pair(k, 3, 3, DESC_WRITE, KIB64 // 2, rng))
    await bench.ring_all()

    def streaming():
        return all(len(bench.fabric.sent(src=k, opcode=pk.READ_RESP)) >= 8 for k in range(2))

    await bench.h.wait_for(streaming, 20000, "READ_RESP traffic both ways")
    for k in range(2):
        bench.memory(k).hold_b(BOTH_WAYS_HOLD)
    held_at = bench.cycle
    await bench.wait_ops(ops, 100000)
    await bench.finish(timeout=20000)
    for op in ops:
        assert op.record["status"] == R.ST_OK, f"{op}: status {op.record['status']}"
    last = max(op.record_cycle for op in ops)
    retries = sum(len(copies) > 1 for copies in bench.requests.values() if copies[0].opcode in TRACKED)
    bench.log.info("B held both ways from cycle %d, last record %d cycles later, %d packets resent", held_at, last - held_at, retries)
