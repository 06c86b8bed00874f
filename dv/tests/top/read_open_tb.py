import random

import cocotb
from rdma_tb import NODES, PDID, PRIV, asid_of, data_va
from read_resend_tb import copy_mismatches, wait_record
from recovery_tb import RULE_GLOBALS, TRACKED, RecoveryBench, tag_key

from env.harness import Watchdog
from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_READ

# Teardown timers of the recovery bench. READ_TIMEOUT stays above the owner's
# worst retry time of RETRY_LIMIT timeouts and a drain
OPEN_GLOBALS = dict(RULE_GLOBALS, RETRY_LIMIT=4, READ_TIMEOUT=12000)
# Still above 4 timeouts of 1,024 cycles, a drain of 3,072 and the owner's source read
SHORT_READ_TIMEOUT = 8192
OWNED_VIS = range(1, 7)
ODD_VI = 7  # another PDID on both nodes
DISABLED_VI = 9  # never enabled on node 1
CHUNK_INDEX_MASK = 0xFF  # read_tag bits 7:0
BUFFER_BYTES = 0x1000  # one buffer per READ, so no READ crosses a 64 KiB boundary
MIN_READ, MAX_READ = 64, 2048
SWEEP = range(-8, 9)  # cycles of TD_START or an answer against a READ_REQ head
SETTLE = 400
PROMPT_CYCLES = 2000


# HELPERS


class Buffers:
    """A fresh local and remote buffer for every READ, 4 KiB apart in each VI's data area."""

    def __init__(self):
        self.slots = {}

    def take(self, k, vi, half, offset):
        slot = self.slots.get((k, vi, half), 0)
        self.slots[(k, vi, half)] = slot + 1
        return data_va(vi, BUFFER_BYTES * slot + offset, half=half)


class Aim:
    """Issue time of a store whose W beat should land on a given cycle, learnt from the beats seen."""

    def __init__(self):
        self.bias = 0

    def issue(self, target, lead):
        return target - lead - self.bias

    def learn(self, seen, wanted):
        self.bias += seen - wanted


async def start(dut, seed, globals_=None, odd_vi=None, watchdog=400000):
    bench = RecoveryBench(dut, seed=seed, watchdog=watchdog)
    settings = dict(OPEN_GLOBALS, **(globals_ or {}))
    await bench.setup(vis=OWNED_VIS, globals_=settings, odd_vi=odd_vi, wait_quiet=False)

    # No tracked packet leaves within D of reset, and a calibration must not see that hold
    await bench.h.until(bench.settings["DRAIN"] + 512)
    bench.reads_done = []
    bench.memory(0).on_read.append(lambda req, now: bench.reads_done.append((req, now)))
    return bench


def post_read(bench, buffers, rng, vi, owner_vi):
    size = rng.randint(MIN_READ, MAX_READ)
    local = buffers.take(0, vi, 0, rng.randrange(0x400))
    remote = buffers.take(1, owner_vi, 1, rng.randrange(0x400))
    return bench.post(0, vi, DESC_READ, size, local, remote, owner_vi)


async def ring(bench, vi):
    """DB_TAIL store of node 0, timed by its W beat."""
    tail = bench.model.vis[(0, vi)].db_tail
    result = await bench.host(0).launch(R.user_addr(vi, R.DB_TAIL), tail.to_bytes(8, "little"))
    assert result.resp == 0, f"DB_TAIL write of VI {vi} refused"
    return result.w_cycle


async def ring_together(bench, vis):
    """Doorbells of several VIs issued at once. Returns the issue cycle and each W beat cycle."""
    issued = bench.cycle
    tasks = [cocotb.start_soon(ring(bench, vi)) for vi in vis]
    return issued, [await task for task in tasks]


def read_req(bench, op):
    """First copy of the READ_REQ of a one-chunk READ, or None."""
    for packet in bench.fabric.sent(src=op.node, opcode=pk.READ_REQ):
        head = packet.head
        if head["src_vi"] == op.vi and head["aux_va"] == op.local_va and head["tag_attempt"] == 0:
            return packet
    return None


async def wait_read_req(bench, op, timeout=4000):
    await bench.h.wait_for(lambda: read_req(bench, op) is not None, timeout, f"READ_REQ of {op}")
    return read_req(bench, op)


async def launch_delay(bench, buffers, rng, vi, owner_vi):
    """Cycles from the doorbell's W beat to the READ_REQ head of a READ on an idle node."""
    op = post_read(bench, buffers, rng, vi, owner_vi)
    _, (w_cycle,) = await ring_together(bench, [vi])
    await wait_record(bench, op)
    return read_req(bench, op).head_cycle - w_cycle


async def counter(bench, name):
    return (await bench.counters(0, (name,)))[name]


def prot_nack(bench, op):
    request = read_req(bench, op)
    if request is None:
        return None
    nacks = [a for a in bench.answers_to(0, tag_key(request.head)) if a.opcode == pk.NACK and a.head["nack"] == pk.N_PROT]
    return nacks[0] if nacks else None


# TEARDOWN AGAINST A READ LAUNCH

SURVIVOR, SURVIVOR_OWNER = 1, 2
VICTIM_OWNER = 3
VICTIMS = range(ODD_VI, 32)
# Further back, TD_START also meets the return of the victim's descriptor read
TD_SWEEP = (-24, -20, -16) + tuple(range(-12, 9))
TD_POLL = 4


async def wait_teardown(bench, vi, timeout=40000):
    """Poll TD_STATUS until busy clears. Returns the word and the cycle by which done was seen."""
    deadline = bench.cycle + timeout
    while True:
        value, resp = await bench.host(0).read64(R.TD_STATUS, PRIV)
        assert resp == 0, "TD_STATUS read refused"
        if not value & 1:
            return value, bench.cycle
        if bench.cycle > deadline:
            raise Watchdog(f"teardown of VI {vi} still busy at cycle {bench.cycle}")
        await bench.h.cycles(TD_POLL)


def teardown_problems(bench, vi, victim, td_cycle, done):
    """What the Teardown section forbids, seen for one victim READ."""
    drain = bench.settings["DRAIN"]
    problems = []
    if victim.record is not None:
        problems.append(f"CQ record with status {victim.record['status']} at {victim.record_aw}, TD_START at {td_cycle}")

    # Copies of the VI: none leaves or lands after done, none is sent again
    copies = [p for p in bench.fabric.sent(src=0) if p.opcode in TRACKED and p.head["src_vi"] == vi]
    for packet in copies:
        if packet.head_cycle > done:
            problems.append(f"{packet} left at {packet.head_cycle}, after done")
        elif packet.fate == "delivered" and packet.delivered_tail_cycle > done:
            problems.append(f"{packet} arrived at {packet.delivered_tail_cycle}, after done")
        if packet.head["tag_attempt"]:
            problems.append(f"{packet} sent again at {packet.head_cycle}, after TD_START")
        if not bench.answered(0, packet) and done < packet.head_cycle + drain:
            problems.append(f"done by {done}, less than D after the unanswered {packet} left at {packet.head_cycle}")

    # READ_RESPs for the VI get NACK PROT
    answers = [a for a in bench.fabric.sent(src=0) if a.opcode in (pk.ACK, pk.NACK) and a.head["dst_node"] == NODES[1]]
    for packet in bench.fabric.delivered(dst=0, opcode=pk.READ_RESP, pred=lambda p: p.head["dst_vi"] == vi):
        replies = [a for a in answers if a.head["tag"] == packet.head["tag"] and a.head_cycle > packet.delivered_head_cycle]
        if not replies or any(a.opcode != pk.NACK or a.head["nack"] != pk.N_PROT for a in replies):
            problems.append(f"{packet} arrived at {packet.delivered_head_cycle} and got {[str(a) for a in replies]}")

    # Nothing of the VI reaches memory once done shows
    asid = asid_of(0, vi)
    memory = bench.memory(0)
    after = [r.accept_cycle for r in memory.requests if r.asid == asid and r.accept_cycle > done]
    after += [w.cycle for w in memory.writes if w.asid == asid and w.cycle > done]
    after += [now for req, now in bench.reads_done if req.asid == asid and now > done]
    if after:
        problems.append(f"{len(after)} memory accesses or responses of the VI after done, first at {min(after)}")
    return problems


async def teardown_case(bench, buffers, rng, aim, vi, offset, delay):
    """READs of vi and of the survivor, doorbells in adjacent beats, TD_START of vi offset cycles from the launch."""
    await bench.enable_vi(0, vi)
    victim = post_read(bench, buffers, rng, vi, VICTIM_OWNER)
    bench.model.expect_status(victim, None)
    survivor = post_read(bench, buffers, rng, SURVIVOR, SURVIVOR_OWNER)
    stale_before = await counter(bench, "STALE_ANSWER")

    issued, (victim_w, _) = await ring_together(bench, [vi, SURVIVOR])
    expected = victim_w + delay
    await bench.h.until(aim.issue(expected + offset, victim_w - issued))
    result = await bench.host(0).launch(R.TD_START, bytes([vi]) + bytes(7), PRIV)
    assert result.resp == 0, f"TD_START of VI {vi} refused"
    td_cycle = result.w_cycle
    aim.learn(td_cycle - expected, offset)

    td, done = await wait_teardown(bench, vi)
    await wait_record(bench, survivor)
    await bench.h.wait_for(bench.fabric.quiet, 20000, "fabric empty")
    await bench.h.cycles(SETTLE)
    stale = await counter(bench, "STALE_ANSWER") - stale_before

    # The achieved offset counts from the READ_REQ head when it left, else from the calibrated launch
    victim_req = read_req(bench, victim)
    survivor_req = read_req(bench, survivor)
    launch = victim_req.head_cycle if victim_req is not None else expected
    seen = td_cycle - launch
    survivor_seen = td_cycle - survivor_req.head_cycle
    descriptor = [now for req, now in bench.reads_done if req.asid == asid_of(0, vi)]
    bench.log.info(
        "VI %d: doorbell %d, descriptor read back %s, READ_REQ %s (calibrated %d), survivor READ_REQ %d, TD_START %d"
        " (%+d, survivor %+d), done by %d, survivor record %d",
        vi,
        victim_w,
        descriptor,
        victim_req.head_cycle if victim_req is not None else "not sent",
        expected,
        survivor_req.head_cycle,
        td_cycle,
        seen,
        survivor_seen,
        done,
        survivor.record_aw,
    )

    problems = []
    if td & 0x7 != 0x2 or (td >> 8) & 0xFF != vi:
        problems.append(f"TD_STATUS {td:#x}")
    problems += teardown_problems(bench, vi, victim, td_cycle, done)

    # Answers to the VI's fenced entries count as stale
    keys = {tag_key(p.head) for p in bench.fabric.sent(src=0) if p.opcode in TRACKED and p.head["src_vi"] == vi}
    late = [a for key in keys for a in bench.answers_to(0, key) if a.delivered_tail_cycle > td_cycle]
    if stale != len(late):
        problems.append(f"STALE_ANSWER rose by {stale}, {len(late)} answers for the VI after TD_START")
    if survivor.record is None or survivor.record["status"] != R.ST_OK:
        problems.append(f"survivor {survivor}: record {survivor.record}")
    bench.model.vis[(0, vi)].enabled = False
    case = (vi, seen, victim, td_cycle, done)
    return seen, survivor_seen, case, [f"VI {vi} at {seen:+d}: {text}" for text in problems]


@cocotb.test()
async def test_teardown_meets_read_open(dut):
    bench = await start(dut, 2101)
    rng = random.Random(2101)
    buffers = Buffers()
    aim = Aim()
    delay = await launch_delay(bench, buffers, rng, SURVIVOR, SURVIVOR_OWNER)
    bench.log.info("READ_REQ head %d cycles after the doorbell's W beat", delay)

    # One victim VI per offset, and the missed offsets again on the spare VIs
    victims = iter(VICTIMS)
    reached, survivor_reached, cases, problems = {}, set(), [], []
    wanted = list(TD_SWEEP)
    while wanted:
        offset = wanted.pop(0)
        vi = next(victims, None)
        if vi is None:
            break
        seen, survivor_seen, case, found = await teardown_case(bench, buffers, rng, aim, vi, offset, delay)
        reached.setdefault(seen, vi)
        survivor_reached.add(survivor_seen)
        cases.append(case)
        problems += found
        if offset not in reached and offset not in wanted:
            wanted.append(offset)
    bench.log.info("offsets reached %s, survivor offsets %s", sorted(reached), sorted(survivor_reached))

    # A victim chunk left open by the teardown would close at its read timeout, so wait that out
    await bench.h.until(cases[-1][3] + bench.settings["READ_TIMEOUT"] + 2 * SETTLE)
    for vi, seen, victim, td_cycle, done in cases:
        found = [f"VI {vi} at {seen:+d}: {text}" for text in teardown_problems(bench, vi, victim, td_cycle, done)]
        problems += [text for text in found if text not in problems]

    # Victim READs end with no record, so they leave the model's completion checks
    victim_ops = [case[2] for case in cases]
    bench.model.ops = [op for op in bench.model.ops if op not in victim_ops]
    problems += copy_mismatches(bench.fabric)
    await bench.finish(timeout=20000)
    if problems:
        raise AssertionError("teardown against READ launch: " + "; ".join(problems[:12]))
    missed = [offset for offset in TD_SWEEP if offset not in reached]
    assert not missed, f"TD_START never met the READ launch at offsets {missed}"
    assert min(survivor_reached) < 0 < max(survivor_reached), f"survivor offsets {sorted(survivor_reached)}"


# BACK-TO-BACK OPENS

READS_PER_VI = 4
ROUNDS = 2
MEET_CYCLES = 4


def owner_of(vi):
    return OWNED_VIS[vi % len(OWNED_VIS)]


@cocotb.test()
async def test_back_to_back_read_opens(dut):
    bench = await start(dut, 2201)
    rng = random.Random(2201)
    buffers = Buffers()
    ops = []
    for round_ in range(ROUNDS):
        batch = [post_read(bench, buffers, rng, vi, owner_of(vi)) for _ in range(READS_PER_VI) for vi in OWNED_VIS]
        ops += batch
        await ring_together(bench, OWNED_VIS)
        if round_ < ROUNDS - 1:
            # The next round opens while this one's data lands and its chunks close
            first = bench.cycle
            await bench.h.wait_for(
                lambda: len(bench.fabric.delivered(dst=0, opcode=pk.READ_RESP, after=first)) >= 4,
                4000,
                "READ_RESPs of the first round",
            )
    await bench.wait_ops(ops, 60000)

    requests = [read_req(bench, op) for op in ops]
    heads = sorted(p.head_cycle for p in requests)
    gaps = sorted({b - a for a, b in zip(heads, heads[1:])})
    indices = [p.head["read_tag"] & CHUNK_INDEX_MASK for p in requests]
    reused = len(indices) - len(set(indices))

    # An open meets a close when a READ_REQ leaves within a few cycles of another READ's last data write
    meets = [
        request.head_cycle - other.data_done
        for op, request in zip(ops, requests)
        for other in ops
        if other is not op and abs(request.head_cycle - other.data_done) <= MEET_CYCLES
    ]
    bench.log.info(
        "%d READs, READ_REQ gaps %s cycles, %d chunk indices opened again, opens at %s cycles from another READ's last"
        " write",
        len(ops),
        gaps[:8],
        reused,
        sorted(meets),
    )

    problems = copy_mismatches(bench.fabric)
    problems += [f"{op}: record {op.record}" for op in ops if op.record is None or op.record["status"] != R.ST_OK]
    await bench.finish()
    assert not problems, "back-to-back READs: " + "; ".join(problems[:12])
    assert reused, "no chunk index was opened twice"
    assert meets, f"no READ_REQ left within {MEET_CYCLES} cycles of another READ's last write"


# REFUSED READ_REQ


@cocotb.test()
async def test_refused_read_closes_early(dut):
    bench = await start(dut, 2301, odd_vi=ODD_VI)
    bench.model.add_vi(1, DISABLED_VI, False, PDID, asid_of(1, DISABLED_VI))
    rng = random.Random(2301)
    buffers = Buffers()
    aim = Aim()
    refused_vi, good_vi, sibling_vi = 1, 2, 3
    delay = await launch_delay(bench, buffers, rng, good_vi, 4)

    # Doorbell to the NACK PROT's arrival for a refused READ
    first = post_read(bench, buffers, rng, refused_vi, ODD_VI)
    _, (w_cycle,) = await ring_together(bench, [refused_vi])
    await wait_record(bench, first)
    nack = prot_nack(bench, first)
    assert nack is not None, f"{first}: no NACK PROT reached node 0"
    gap = nack.delivered_tail_cycle - w_cycle
    bench.log.info("READ_REQ %d and NACK PROT %d cycles after the doorbell", delay, gap)

    # A refused READ with a sibling opened right behind it, then a good READ opened offset cycles from the NACK
    reached, refused_ops, problems = set(), [first], []
    for offset in SWEEP:
        owner = ODD_VI if offset % 2 else DISABLED_VI
        refused = post_read(bench, buffers, rng, refused_vi, owner)
        sibling = post_read(bench, buffers, rng, sibling_vi, 5)
        good = post_read(bench, buffers, rng, good_vi, 4)
        issued, (refused_w, _) = await ring_together(bench, [refused_vi, sibling_vi])
        wanted = refused_w + gap + offset
        await bench.h.until(aim.issue(wanted - delay, refused_w - issued))
        good_w = await ring(bench, good_vi)
        aim.learn(good_w + delay, wanted)
        for op in (refused, sibling, good):
            await wait_record(bench, op)
        refused_ops.append(refused)

        nack = prot_nack(bench, refused)
        good_req = read_req(bench, good)
        if nack is None:
            problems.append(f"{refused}: no NACK PROT reached node 0")
            continue
        seen = good_req.head_cycle - nack.delivered_tail_cycle
        reached.add(seen)
        late = refused.record_aw - nack.delivered_tail_cycle
        bench.log.info(
            "owner VI %d: NACK PROT at %d, record %d later, good READ_REQ at %+d, sibling READ_REQ %d",
            owner,
            nack.delivered_tail_cycle,
            late,
            seen,
            read_req(bench, sibling).head_cycle,
        )
        if late >= PROMPT_CYCLES:
            problems.append(f"{refused}: CQ record {late} cycles after the NACK PROT")

    # NACK PROT is never retried
    for op in refused_ops:
        request = read_req(bench, op)
        copies = [p for p in bench.fabric.sent(src=0, opcode=pk.READ_REQ) if tag_key(p.head) == tag_key(request.head)]
        if len(copies) != 1:
            problems.append(f"{op}: READ_REQ sent {len(copies)} times")
    problems += copy_mismatches(bench.fabric)
    await bench.finish()
    assert all(op.record["status"] == R.ST_PROT for op in refused_ops)
    assert not problems, "refused READs: " + "; ".join(problems[:12])
    missed = [offset for offset in SWEEP if offset not in reached]
    assert not missed, f"no good READ_REQ left at offsets {missed} from a NACK PROT"


# READ TIMEOUT AMONG OPENS

DOOMED_VI, DOOMED_OWNER = 1, 2
OPENERS = (2, 3, 4, 5)
# READ_REQ heads aimed at these cycles from the predicted record of a doomed READ, one opener
# READ per doorbell, so every opener's descriptor is fetched alongside the others of its round
OPEN_OFFSETS = range(-46, 2, 4)
ROUNDS_OF_OPENS = 3
NEAR_CYCLES = 64


class LostAnswers:
    """Drops every READ_RESP and READ_ERR of the doomed READs, so only the read timeout can close them."""

    def __init__(self, bench):
        self.local = set()  # local VAs of the doomed READs
        self.read_tags = set()
        self.dropped = 0
        bench.fabric.intercept = self.intercept

    def intercept(self, packet):
        head = packet.head
        if packet.src == 0 and head["opcode"] == pk.READ_REQ and head["aux_va"] in self.local:
            self.read_tags.add(head["read_tag"])
        elif packet.src == 1 and head["opcode"] in (pk.READ_RESP, pk.READ_ERR) and head["read_tag"] in self.read_tags:
            self.dropped += 1
            return "drop"
        return None


@cocotb.test()
async def test_read_timeout_among_opens(dut):
    bench = await start(dut, 2401, globals_={"READ_TIMEOUT": SHORT_READ_TIMEOUT})
    rng = random.Random(2401)
    buffers = Buffers()
    lost = LostAnswers(bench)
    delay = await launch_delay(bench, buffers, rng, OPENERS[0], owner_of(OPENERS[0]))
    wait = SHORT_READ_TIMEOUT + 20000

    # A first doomed READ alone gives the time from its READ_REQ to its record
    first = post_read(bench, buffers, rng, DOOMED_VI, DOOMED_OWNER)
    bench.model.expect_status(first, R.ST_TIMEOUT)
    lost.local.add(first.local_va)
    await ring_together(bench, [DOOMED_VI])
    first_req = await wait_read_req(bench, first)
    await wait_record(bench, first, timeout=wait)
    to_record = first.record_aw - first_req.head_cycle
    bench.log.info("doomed READ: record %d cycles after its READ_REQ", to_record)

    # Each later one closes while READs of other VIs open around its predicted record
    doomed_ops, others, near, problems = [first], [], [], []
    for round_ in range(ROUNDS_OF_OPENS):
        doomed = post_read(bench, buffers, rng, DOOMED_VI, DOOMED_OWNER)
        bench.model.expect_status(doomed, R.ST_TIMEOUT)
        lost.local.add(doomed.local_va)
        issued, (doomed_w,) = await ring_together(bench, [DOOMED_VI])
        lead = doomed_w - issued
        doomed_req = await wait_read_req(bench, doomed)
        predicted = doomed_req.head_cycle + to_record
        openers, tasks = [], []
        for vi, offset in zip(OPENERS, OPEN_OFFSETS[round_::ROUNDS_OF_OPENS]):
            openers.append(post_read(bench, buffers, rng, vi, owner_of(vi)))
            await bench.h.until(predicted + offset - delay - lead)
            tasks.append(cocotb.start_soon(ring(bench, vi)))
        for task in tasks:
            await task
        await wait_record(bench, doomed, timeout=wait)
        await bench.wait_ops(openers, 40000)
        heads = [read_req(bench, op).head_cycle - doomed.record_aw for op in openers]
        near += [cycle for cycle in heads if abs(cycle) <= NEAR_CYCLES]
        bench.log.info(
            "doomed READ_REQ %d, record %d (predicted %d), opener READ_REQs at %s from the record",
            doomed_req.head_cycle,
            doomed.record_aw,
            predicted,
            heads,
        )
        doomed_ops.append(doomed)
        others += openers

    bench.log.info("%d answers of doomed READs dropped", lost.dropped)
    problems = copy_mismatches(bench.fabric)
    for op in doomed_ops:
        if op.record["status"] != R.ST_TIMEOUT:
            problems.append(f"{op}: record status {op.record['status']}, expected TIMEOUT")
        asid = asid_of(0, op.vi)
        landed = [w for w in bench.memory(0).writes if w.asid == asid and op.local_va - 63 <= w.va < op.local_va + op.length]
        if landed:
            problems.append(f"{op}: {len(landed)} beats landed with every READ_RESP dropped")
    problems += [f"{op}: record {op.record}" for op in others if op.record["status"] != R.ST_OK]
    await bench.finish()
    assert not problems, "READ timeout among opens: " + "; ".join(problems[:12])
    assert lost.dropped, "no READ_RESP of a doomed READ was dropped"
    assert any(-NEAR_CYCLES <= cycle <= 0 for cycle in near), (
        f"no opener READ_REQ left in the {NEAR_CYCLES} cycles before a doomed record"
    )
