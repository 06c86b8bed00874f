import cocotb
from cocotb.triggers import RisingEdge
from rdma_tb import asid_of, data_va
from recovery_tb import RecoveryBench, tag_key

from env.harness import Watchdog
from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_READ

SENDER = 0
RECEIVER = 1
PKT_VI = 1
READ_VI = 0
READ_BYTES = 16 << 10
TIMEOUT = 4096
EARLY = 1500  # the answer arrives this long before the packet's TIMEOUT
LATE = 1500  # and the sender's AWREADY stays low this long past it
ANSWER_TRAVEL = 40  # from the B response at the receiver to the answer at the sender
COUNT_AFTER = 64  # an answer taken from VC1 ingress has been counted by then
STALL_QUIET = 64  # no VC1 credit returned for this long before the answer: the READ_RESPs are stuck
FLIT_WIDE = 17

# W 100 and H 300. M reaches the AWREADY hold of about 5,600 cycles, so D > 2 * (W + H + M) needs 12,000
ANSWER_GLOBALS = {
    "TIMEOUT": TIMEOUT,
    "BACKOFF_BASE": 512,
    "BACKOFF_MAX": 2,
    "RETRY_LIMIT": 8,
    "FABRIC_LAT": 100,
    "RX_HOLD": 300,
    "DRAIN": 14336,
    "LIFETIME": 16384,
    "READ_TIMEOUT": 60000,
}
# The channel completes within the wheel visit after the answer
CHANNEL_AFTER = min(TIMEOUT, ANSWER_GLOBALS["BACKOFF_BASE"]) + 64
POLL = 16


async def credit_returns(bench, k, vc, seen):
    """Cycles in which node k returned a credit on vc."""
    pin = bench.h.nics[k].pins("o_rx_credit")
    while True:
        await RisingEdge(bench.h.clock)
        if (int(pin.value) >> vc) & 1:
            seen.append(bench.cycle)


async def answer_round(bench, kind, serial):
    """One packetizer packet whose answer (ACK or NACK PROT) is held at the receiver, then reaches the sender
    on VC1 behind READ_RESPs that wait for the sender's AWREADY. Returns the problems seen, the case as
    reached, and the channel when it was still ONGOING at the end of the round."""
    chan = serial
    fabric = bench.fabric
    sender, receiver = bench.memory(SENDER), bench.memory(RECEIVER)
    asid = asid_of(RECEIVER, PKT_VI)
    va = data_va(PKT_VI, 0x8000 + 0x1000 * serial, half=1)
    payload = bench.rng.randbytes(48)
    receiver.map(asid, va, len(payload))
    if kind == "ack":
        bench.model.expect_launch(SENDER, RECEIVER, PKT_VI, asid, va, payload)
        want, counter = (R.ACKED, R.ST_OK), "ACK_RX"
    else:
        receiver.set_fault(asid, va, R.MF_PERM, "w")
        bench.model.launches.add((SENDER, bench.model.node_ids[RECEIVER], PKT_VI, va, bytes(payload)))
        bench.model.allow(RECEIVER, asid, va, len(payload))
        want, counter = (R.NACKED, R.ST_PROT), "NACK_RX"

    # Both holds start at once and are cut to length when the packet has left
    sender.aw_hold_until = 1 << 40
    receiver.b_hold_until = 1 << 40
    local = data_va(READ_VI, 0x30 + 0x10000 * serial)
    remote = data_va(READ_VI, 0x200 + 0x10000 * serial, half=1)
    read = bench.post(SENDER, READ_VI, DESC_READ, READ_BYTES, local, remote, READ_VI)
    await bench.ring(SENDER, READ_VI)
    start = bench.cycle
    word = R.launch_word(bench.model.node_ids[RECEIVER], PKT_VI, len(payload), False)
    command = va.to_bytes(8, "little") + word.to_bytes(4, "little")
    resp = await bench.host(SENDER).write(R.chan_addr(PKT_VI, chan, R.CH_PAYLOAD), payload + bytes(16) + command)
    assert resp == 0, "launch store refused"

    def ours(packet):
        head = packet.head
        return head["opcode"] == pk.WRITE and head["src_vi"] == PKT_VI and head["va"] == va

    await bench.h.wait_for(lambda: fabric.sent(src=SENDER, pred=ours), 4000, "the packetizer packet")
    first = fabric.sent(src=SENDER, pred=ours)[0]
    left = first.head_cycle
    key = tag_key(first.head)
    due = left + TIMEOUT
    sender.aw_hold_until = due + LATE
    receiver.b_hold_until = due - EARLY - ANSWER_TRAVEL

    # Where the answer lands in node 0's VC1 ingress
    arrival = {}
    returns = []
    watcher = cocotb.start_soon(credit_returns(bench, SENDER, 1, returns))

    def on_answer(packet):
        if packet.dst == SENDER and packet.opcode in (pk.ACK, pk.NACK) and tag_key(packet.head) == key and not arrival:
            arrival["cycle"] = packet.delivered_tail_cycle
            arrival["ahead"] = len(fabric.ports[SENDER].owners[1]) - 1
            arrival["answer"] = packet

    fabric.on_deliver.append(on_answer)
    await bench.h.until(due - EARLY - 300)
    before = (await bench.counters(SENDER, (counter,)))[counter]
    await bench.h.wait_for(lambda: arrival, due + LATE + 4000 - bench.cycle, f"{kind} answer at node {SENDER}")
    fabric.on_deliver.remove(on_answer)
    reached = arrival["cycle"]
    answer = arrival["answer"]
    quiet = reached - max([c for c in returns if c < reached], default=start)

    # The case: the answer waits in VC1 ingress behind READ_RESPs that cannot be written
    problems = []
    case = (
        f"{kind} answer (code {answer.head['nack']}) to tag {key} reached node {SENDER} at cycle {reached},"
        f" {due - reached} cycles before the packet's TIMEOUT (copy left at {left}), behind {arrival['ahead']}"
        f" VC1 flits not yet taken, no VC1 credit returned for {quiet} cycles, AWREADY low until {due + LATE}"
    )
    bench.log.info("answer round: %s", case)
    if not (reached < due - EARLY // 2 and arrival["ahead"] >= FLIT_WIDE and quiet >= STALL_QUIET):
        watcher.cancel()
        raise Watchdog(f"case not reached: {case}")

    # Counted within a few cycles of its arrival
    await bench.h.until(reached + COUNT_AFTER)
    after = (await bench.counters(SENDER, (counter,)))[counter]
    if after - before != 1:
        problems.append(f"{counter} rose by {after - before} by cycle {reached + COUNT_AFTER}, expected 1")

    # The channel ends as the answer says, within the wheel visit after it
    final = None
    while bench.cycle < reached + CHANNEL_AFTER + 4 * POLL:
        value, resp = await bench.host(SENDER).read64(R.chan_addr(PKT_VI, chan, R.CH_STATUS))
        assert resp == 0
        if value & 7 != R.ONGOING:
            final = (value & 7, (value >> 8) & 0xFF, bench.cycle)
            break
        await bench.h.cycles(POLL)
    if final is None:
        problems.append(
            f"channel still ONGOING at cycle {bench.cycle}, {bench.cycle - reached} cycles after the answer"
        )
    elif final[:2] != want:
        problems.append(f"channel {R.STATE_NAMES[final[0]]} code {final[1]} at cycle {final[2]}, expected {want}")

    # No copy after the answer, and none at TIMEOUT
    await bench.wait_ops([read], 60000)
    watcher.cancel()
    copies = bench.requests[(SENDER,) + key]
    resent = [f"attempt {p.head['tag_attempt']} at cycle {p.head_cycle}" for p in copies[1:]]
    if resent:
        problems.append(f"sent again ({', '.join(resent)}) after its answer arrived at cycle {reached}")
    if kind != "ack":
        receiver.clear_fault(asid, va)
    return [f"{kind} round: {text}" for text in problems], case, (kind, chan) if final is None else None


async def channel_end(bench, kind, chan):
    """Final state of a channel that was still ONGOING after its answer, as text."""
    deadline = bench.cycle + ANSWER_GLOBALS["DRAIN"] + 2 * TIMEOUT + 4000
    while bench.cycle < deadline:
        value, resp = await bench.host(SENDER).read64(R.chan_addr(PKT_VI, chan, R.CH_STATUS))
        assert resp == 0
        if value & 7 != R.ONGOING:
            state, code = R.STATE_NAMES[value & 7], (value >> 8) & 0xFF
            return f"{kind} round: channel ended {state} code {code} by cycle {bench.cycle}"
        await bench.h.cycles(256)
    return f"{kind} round: channel still ONGOING at cycle {bench.cycle}"


@cocotb.test()
async def test_answers_behind_stalled_reads(dut):
    bench = RecoveryBench(dut, seed=1601, watchdog=200000)
    await bench.setup(vis=(READ_VI, PKT_VI), globals_=ANSWER_GLOBALS)
    # A late resend of the owner fails the test at its end, after the answer checks
    bench.fabric.resend.defer = True
    problems = []
    cases = []
    open_channels = []
    for serial, kind in enumerate(("ack", "prot")):
        found, case, still = await answer_round(bench, kind, serial)
        problems += found
        cases.append(case)
        if still is not None:
            open_channels.append(still)
    for kind, chan in open_channels:
        problems.append(await channel_end(bench, kind, chan))
    await bench.finish(timeout=60000)
    for line in bench.h.software_rules():
        assert line.endswith("within the rules"), f"software rules broken: {line}"
    assert not problems, (
        "answers behind READ_RESPs that wait for AWREADY: " + "; ".join(problems) + ". Cases: " + "; ".join(cases)
    )
    bench.fabric.resend.check()
