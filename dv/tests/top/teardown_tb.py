import random

import cocotb
from cocotb.triggers import Lock
from recovery_tb import KIB64, RULE_GLOBALS, SLVERR, TRACKED, RecoveryBench, tag_key

from env.harness import Watchdog
from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_READ, DESC_WRITE
from rdma_tb import NODES, PRIV, asid_of, data_va

VICTIM = 3
OTHERS = (1, 2, 4)
MAILBOX_VI = 5
CQ_LOG2 = 6
# Packets already staged in the sender when TD_START lands may still leave
STAGED_CYCLES = 200
# READ_TIMEOUT stays above the owner's worst retry time of RETRY_LIMIT timeouts and a drain
TEARDOWN_GLOBALS = dict(RULE_GLOBALS, RETRY_LIMIT=4, READ_TIMEOUT=12000)
# An answer this close to TD_START may be taken either side of it
SETTLE_CYCLES = 32


async def status_word(bench, k, addr):
    value, resp = await bench.host(k).read64(addr, PRIV)
    assert resp == 0, f"nic{k} privileged read {addr:#x} refused"
    return value


async def channel_states(bench, k, vi):
    return [await status_word(bench, k, R.chan_addr(vi, chan, R.CH_STATUS)) for chan in range(4)]


def expected_toward_victim(bench, op, td_cycle):
    """Statuses allowed for an op of node 1 whose remote VI on node 0 was torn down.

    A packet for the VI that arrives after TD_START gets NACK PROT, and a served
    read job still open at TD_START ends with READ_ERR PROT, so either ends the
    op with PROT. An op whose every packet was answered well before TD_START
    ends OK. In between, both are allowed, because the decision cycle inside the
    NIC is not seen at the ports.
    """
    packets = bench.packets_of(op)
    if op.opcode == DESC_WRITE:
        arrivals = [p.delivered_head_cycle for _, copies in packets for p in copies if p.fate == "delivered"]
        answers = [a.delivered_tail_cycle for key, _ in packets for a in bench.answers_to(1, key[1:])]
    else:
        responses = [(key, copies) for key, copies in packets if key[0] == 0]
        sent = sum(copies[0].head["len"] for _, copies in responses if copies[0].head_cycle < td_cycle)
        arrivals = [td_cycle + 1] if sent < op.length else []
        answers = [a.delivered_tail_cycle for key, _ in responses for a in bench.answers_to(0, key[1:])]
        arrivals += [cycle for cycle in answers if cycle > td_cycle + SETTLE_CYCLES]
    if any(cycle > td_cycle for cycle in arrivals):
        return (R.ST_PROT,)
    if answers and max(answers) < td_cycle - SETTLE_CYCLES:
        return (R.ST_OK,)
    return (R.ST_OK, R.ST_PROT)


@cocotb.test()
async def test_teardown_under_traffic(dut):
    bench = RecoveryBench(dut, seed=801, watchdog=200000)
    rng = random.Random(801)
    await bench.setup(vis=OTHERS + (VICTIM, MAILBOX_VI), globals_=TEARDOWN_GLOBALS)
    boxes = bench.mailboxes
    boxes.start_consumers(OTHERS + (VICTIM, MAILBOX_VI))

    # Work at both ends of the victim, and on other VIs
    victim_ops, other_ops, toward_victim = [], [], []
    for k in range(2):
        for vi in OTHERS:
            other_ops.append(bench.post_pair(k, vi, vi, DESC_WRITE if (vi + k) % 2 else DESC_READ, KIB64, rng))
        for opcode in (DESC_WRITE, DESC_READ):
            op = bench.post_pair(k, VICTIM, VICTIM, opcode, KIB64, rng)
            (victim_ops if k == 0 else toward_victim).append(op)
    for op in toward_victim:
        bench.model.expect_status(op, None)
    await bench.ring_all()
    early = [await boxes.send(0, VICTIM, chan, VICTIM) for chan in range(4)]
    incoming = cocotb.start_soon(boxes.sender(1, VICTIM, VICTIM, 12, rng, gap=(20, 120)))
    others = [cocotb.start_soon(boxes.sender(k, MAILBOX_VI, MAILBOX_VI, 12, rng)) for k in range(2)]
    for message in early:
        await boxes.settle(message)

    # Wait until the victim's WRITE and the data of its READ are streaming
    def streaming():
        writes = bench.fabric.sent(src=0, opcode=pk.WRITE, pred=lambda p: p.head["src_vi"] == VICTIM)
        responses = bench.fabric.sent(src=1, opcode=pk.READ_RESP, pred=lambda p: p.head["dst_vi"] == VICTIM)
        return len(writes) >= 8 and len(responses) >= 4

    await bench.h.wait_for(streaming, 20000, "victim traffic")

    # Teardown right behind four more launches of the victim, with its software stopped first
    victim_messages = early + [await boxes.send(0, VICTIM, chan, VICTIM) for chan in range(4)]
    boxes.frozen.add((0, VICTIM))
    async with boxes.locks.setdefault((0, VICTIM), Lock()):
        result = await bench.host(0).launch(R.TD_START, bytes([VICTIM]) + bytes(7), PRIV)
    assert result.resp == 0, "TD_START refused"
    td_cycle = result.w_cycle
    assert all(op.sent and op.record is None for op in victim_ops), "victim RDMA not in flight at TD_START"
    assert any(op.record is None for op in toward_victim), "RDMA toward the victim not in flight at TD_START"
    frozen = await channel_states(bench, 0, VICTIM)
    bench.log.info("TD_START accepted at cycle %d, channels %s", td_cycle, [hex(v) for v in frozen])

    # Host writes of the victim are refused
    refused = [
        (R.user_addr(VICTIM, R.DB_TAIL), (5).to_bytes(8, "little")),
        (R.user_addr(VICTIM, R.MBX_HEAD), (0).to_bytes(8, "little")),
        (R.user_addr(VICTIM, R.CQ_HEAD), (0).to_bytes(8, "little")),
        (R.chan_addr(VICTIM, 1, R.CH_PAYLOAD), bytes(64) + bytes(8) + (1 << 24 | NODES[1]).to_bytes(4, "little")),
    ]
    for addr, data in refused:
        resp = await bench.host(0).write(addr, data)
        assert resp == SLVERR, f"user write {addr:#x} to the torn-down VI got {resp}"

    # TD_STATUS reaches done for the victim
    deadline = bench.cycle + 40000
    while True:
        td = await status_word(bench, 0, R.TD_STATUS)
        if not td & 1:
            break
        if bench.cycle > deadline:
            raise Watchdog(f"teardown still busy at cycle {bench.cycle}")
        await bench.h.cycles(64)
    assert td & 2 and (td >> 8) & 0xFF == VICTIM, f"TD_STATUS {td:#x}"
    status = await status_word(bench, 0, R.global_addr("STATUS"))
    assert not status & 2, f"STATUS {status:#x} still shows a teardown"
    td_done = bench.cycle
    bench.log.info("teardown done by cycle %d", td_done)

    # Everything else completes
    await bench.wait_ops(other_ops + toward_victim, 60000)
    await incoming
    for task in others:
        await task
    rest = [m for m in boxes.messages if m not in victim_messages[4:]]
    await boxes.finish(rest)
    await bench.h.cycles(2000)

    # No channel change and no new CQ record for the victim after TD_START
    assert await channel_states(bench, 0, VICTIM) == frozen, "victim channel state changed after TD_START"
    for op in victim_ops:
        if op.record is not None:
            assert op.data_done < td_cycle, f"{op}: CQ record at {op.record_aw} after TD_START"
    late = [
        p
        for p in bench.fabric.sent(src=0, after=td_cycle + STAGED_CYCLES)
        if p.opcode in TRACKED and p.head["src_vi"] == VICTIM
    ]
    assert not late, f"{len(late)} packets of the victim left after TD_START, first {late[0]}"

    # Nothing of the victim reaches memory once TD_STATUS shows done
    asid = asid_of(0, VICTIM)
    after_done = [r for r in bench.memory(0).requests if r.asid == asid and r.accept_cycle > td_done]
    assert not after_done, f"{len(after_done)} victim memory accesses after teardown done, first {after_done[0].addr:#x}"

    # Incoming packets for the victim after TD_START get NACK PROT
    arrivals = [
        p
        for p in bench.fabric.delivered(dst=0)
        if p.opcode in TRACKED and p.head["dst_vi"] == VICTIM and p.delivered_head_cycle > td_cycle
    ]
    assert arrivals, "no packet reached the victim after TD_START"
    answers = {}
    for p in bench.fabric.sent(src=0):
        if p.opcode in (pk.ACK, pk.NACK) and p.head["dst_node"] == NODES[1]:
            answers.setdefault(p.head["tag"], []).append(p)
    wrong = []
    for p in arrivals:
        replies = [a for a in answers.get(p.head["tag"], []) if a.head_cycle > p.delivered_head_cycle]
        assert replies, f"{p} got no answer"
        wrong += [(p, a) for a in replies if a.opcode != pk.NACK or a.head["nack"] != pk.N_PROT]
    bench.log.info("%d packets for the victim after TD_START, %d not answered NACK PROT", len(arrivals), len(wrong))
    assert not wrong, f"{len(wrong)} not answered NACK PROT, first {wrong[0][0]} answered {wrong[0][1]}"

    # The victim's own ops have no completion. Its buffers hold old or new bytes, checked by the model
    bench.model.ops = [op for op in bench.model.ops if op not in victim_ops]
    bench.model.vis[(0, VICTIM)].enabled = False
    for op in toward_victim:
        want = expected_toward_victim(bench, op, td_cycle)
        bench.log.info("%s: status %d, allowed %s", op, op.record["status"], want)
        assert op.record["status"] in want, f"{op}: status {op.record['status']}, allowed {want}"
        assert op.record_cycle - td_cycle < TEARDOWN_GLOBALS["READ_TIMEOUT"], f"{op}: record waited for READ_TIMEOUT"
    await bench.finish(timeout=20000)

    # Victim channels keep the state they had, so each message is in its ring at most once
    boxes.check(rest, allowed=((R.ACKED, R.ST_OK), (R.NACKED, R.ST_PROT), (R.TIMEOUT, R.ST_TIMEOUT)))
    assert any(word & 7 == R.ONGOING for word in frozen), "no victim channel was ONGOING at TD_START"
    for message in victim_messages[4:]:
        times = boxes.deliveries(message)
        state = frozen[message.chan] & 7
        assert times <= 1 and (times == 1 or state != R.ACKED), f"{message}: state {state}, in its ring {times} times"
    other_rest = [m for m in rest if m.vi == MAILBOX_VI]
    assert all(m.state == R.ACKED for m in other_rest), "a message between other VIs failed"


# TEARDOWN FENCE

# W 1,500 leaves room to hold one copy 1,400 cycles in the fabric. D > 2 * (W + H + M) for M up to 540
FENCE_GLOBALS = dict(TEARDOWN_GLOBALS, FABRIC_LAT=1500, DRAIN=5120)
FENCE_HOLD = 1400
FENCE_POLL = 16


async def fence_case(bench, vi, fate):
    """One packetizer WRITE of vi held in the fabric across TD_START, then delivered or dropped.

    Returns the problems found, so that both cases run before the test fails.
    """
    settings = bench.settings
    fabric = bench.fabric
    asid = asid_of(1, vi)
    va = data_va(vi, 0x2000, half=1)
    payload = bench.rng.randbytes(64)
    bench.memory(1).map(asid, va, 64)
    old = bench.memory(1).read(asid, va, 64)
    if fate == "delivered":
        bench.model.expect_launch(0, 1, vi, asid, va, payload)
    else:
        bench.model.launches.add((0, NODES[1], vi, va, payload))
        bench.model.allow(1, asid, va, 64)

    held = []

    def intercept(packet):
        head = packet.head
        if packet.src == 0 and head["opcode"] == pk.WRITE and head["src_vi"] == vi and not held:
            held.append(packet)
            return ("delay", FENCE_HOLD)
        return None

    def drop_late(packet):
        if held and packet is held[0] and fate == "dropped":
            fabric.discard(packet, at=packet.head_arrival - 1)

    fabric.intercept = intercept
    fabric.on_send.append(drop_late)
    command = va.to_bytes(8, "little") + R.launch_word(NODES[1], vi, 64, False).to_bytes(4, "little")
    resp = await bench.host(0).write(R.chan_addr(vi, 0, R.CH_PAYLOAD), payload + command)
    assert resp == 0, f"launch on VI {vi} refused"
    await bench.h.wait_for(lambda: held and held[0].complete, 2000, f"WRITE of VI {vi}")
    copy = held[0]

    stale_before = (await bench.counters(0, ("STALE_ANSWER",)))["STALE_ANSWER"]

    # TD_START while the copy is held, well before its timeout. Its B response bounds when it took effect
    resp = await bench.host(0).write(R.TD_START, bytes([vi]) + bytes(7), PRIV)
    assert resp == 0, "TD_START refused"
    td_cycle = bench.cycle
    assert td_cycle < copy.head_cycle + settings["TIMEOUT"], "TD_START after the copy timed out"
    frozen = await channel_states(bench, 0, vi)
    assert frozen[0] & 7 == R.ONGOING, f"channel 0 of VI {vi} is {frozen[0]:#x} at TD_START"

    # Poll TD_STATUS. A done read returns at most one poll and one read after the status changed
    deadline = bench.cycle + settings["DRAIN"] + 4 * settings["TIMEOUT"] + 20000
    last_busy = td_cycle
    while True:
        asked = bench.cycle
        td = await status_word(bench, 0, R.TD_STATUS)
        if not td & 1:
            break
        last_busy = asked
        if bench.cycle > deadline:
            raise Watchdog(f"teardown of VI {vi} still busy at cycle {bench.cycle}")
        await bench.h.cycles(FENCE_POLL)
    td_done = bench.cycle
    assert td & 2 and (td >> 8) & 0xFF == vi, f"TD_STATUS {td:#x}"
    fabric.intercept = None
    fabric.on_send.remove(drop_late)
    await bench.h.wait_for(fabric.quiet, 20000, "fabric empty")
    await bench.h.cycles(settings["DRAIN"])

    # Where the copy ended, and what of the VI landed on node 1
    landings = [w.cycle for w in bench.memory(1).writes if w.asid == asid]
    if fate == "delivered":
        assert copy.fate == "delivered", f"{copy} was not delivered"
        assert landings, f"the held WRITE of VI {vi} never landed"
        end = max([copy.delivered_tail_cycle] + landings)
    else:
        assert copy.fate == "dropped" and not landings, f"{copy}: {len(landings)} beats landed"
        assert bench.memory(1).read(asid, va, 64) == old, "the dropped WRITE changed memory"
        end = copy.dropped_cycle
    travel = end - copy.head_cycle
    assert travel <= settings["FABRIC_LAT"] + settings["RX_HOLD"], f"copy ended {travel} cycles after it left"
    bench.log.info(
        "VI %d: copy left at %d, TD_START answered at %d, copy %s at %d, TD_STATUS busy at %d and done by %d (D after"
        " departure %d)",
        vi,
        copy.head_cycle,
        td_cycle,
        fate,
        end,
        last_busy,
        td_done,
        copy.head_cycle + settings["DRAIN"],
    )

    problems = []
    if td_done <= end:
        problems.append(f"VI {vi}: teardown done early, by cycle {td_done}, before the held copy was {fate} at {end}")
    answers = [a for a in bench.answers_to(0, tag_key(copy.head)) if a.delivered_tail_cycle > td_cycle]
    if not answers and td_done < copy.head_cycle + settings["DRAIN"]:
        problems.append(f"VI {vi}: teardown done early, by cycle {td_done}, less than D after the unanswered copy left")

    # Answers to a fenced entry are counted as stale
    stale = (await bench.counters(0, ("STALE_ANSWER",)))["STALE_ANSWER"] - stale_before
    if stale != len(answers):
        problems.append(f"VI {vi}: STALE_ANSWER rose by {stale}, {len(answers)} answers after TD_START")
    late = [p for p in fabric.packets if p.src == 0 and p.opcode in TRACKED and p.head["src_vi"] == vi]
    late = [p for p in late if (p.delivered_tail_cycle or 0) > td_done or p.head_cycle > td_cycle + STAGED_CYCLES]
    if late:
        problems.append(f"VI {vi}: {len(late)} packets of the VI left after TD_START or arrived after done, first {late[0]}")
    after_done = [cycle for cycle in landings if cycle > td_done]
    after_done += [r.accept_cycle for r in bench.memory(0).requests if r.asid == asid_of(0, vi) and r.accept_cycle > td_done]
    if after_done:
        problems.append(f"VI {vi}: {len(after_done)} memory accesses of the VI after done, first at {min(after_done)}")
    if await channel_states(bench, 0, vi) != frozen:
        problems.append(f"VI {vi}: channel state changed after TD_START")
    bench.model.vis[(0, vi)].enabled = False
    return problems


@cocotb.test()
async def test_teardown_fence(dut):
    bench = RecoveryBench(dut, seed=802, watchdog=120000)
    await bench.setup(vis=OTHERS + (VICTIM,), globals_=FENCE_GLOBALS)
    problems = await fence_case(bench, VICTIM, "delivered")
    problems += await fence_case(bench, OTHERS[-1], "dropped")
    await bench.finish(timeout=20000)
    if problems:
        raise AssertionError("teardown fence: " + "; ".join(problems))
