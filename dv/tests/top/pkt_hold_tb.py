import cocotb
from cocotb.triggers import RisingEdge
from recovery_tb import KIB64, RecoveryBench, tag_key

from env.harness import Watchdog
from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_WRITE
from rdma_tb import NODES, PRIV, asid_of, data_va

# LAUNCH HELD ACROSS TD_START

# D > 2 * (W + H + M) for M up to 780 cycles. The WRITE's source reads take about 400 while VC0 is full
HELD_GLOBALS = {"TIMEOUT": 1024, "RETRY_LIMIT": 4, "FABRIC_LAT": 200, "RX_HOLD": 300, "DRAIN": 2560}
HOG_VI = 1
HOG_FLITS = 17  # flits of one 1 KiB WRITE
# (victim VI, TD_START issued this many cycles after the launching store's response or right behind
# the store, VC0 credits back this many cycles after TD_START is answered)
HELD_TRIALS = ((2, None, 0), (3, 0, 60), (4, 25, 130), (5, 57, 200))
HELD_POLL = 8


async def channel_states(bench, vi):
    states = []
    for chan in range(4):
        value, resp = await bench.host(0).read64(R.chan_addr(vi, chan, R.CH_STATUS), PRIV)
        assert resp == 0
        states.append(value)
    return states


async def held_launch_trial(bench, vi, td_after, credit_after):
    """A packetizer launch of vi waits behind a full VC0 while its VI is torn down. Its answers are
    lost. Returns the problems found, so that every trial runs before the test fails."""
    settings = bench.settings
    fabric = bench.fabric

    # VI 1 fills VC0 of node 0 with an RDMA WRITE while the link partner keeps the credits
    fabric.withhold_credits(0, vcs=(0,))
    hog = bench.post_pair(0, HOG_VI, HOG_VI, DESC_WRITE, KIB64, bench.rng)
    await bench.ring(0, HOG_VI)
    await bench.h.wait_for(lambda: fabric.ports[0].credits[0] < HOG_FLITS, 20000, "VC0 credits used up")
    await bench.h.cycles(400)

    asid = asid_of(1, vi)
    va = data_va(vi, 0x3000, half=1)
    payload = bench.rng.randbytes(64)
    bench.memory(1).map(asid, va, 64)
    bench.model.expect_launch(0, 1, vi, asid, va, payload)
    tags = []

    def intercept(packet):
        head = packet.head
        if packet.src == 0 and head["opcode"] == pk.WRITE and head["src_vi"] == vi:
            tags.append(tag_key(head))
        elif packet.src == 1 and head["opcode"] in (pk.ACK, pk.NACK) and tag_key(head) in tags:
            return "drop"
        return None

    fabric.intercept = intercept
    command = va.to_bytes(8, "little") + R.launch_word(NODES[1], vi, 64, False).to_bytes(4, "little")
    host = bench.host(0)
    store = cocotb.start_soon(host.write(R.chan_addr(vi, 0, R.CH_PAYLOAD), payload + command))
    await RisingEdge(bench.h.clock)
    if td_after is not None:
        await bench.h.wait_for(store.done, 200, "launching store")
        await bench.h.cycles(td_after)
    resp = await bench.host(0).write(R.TD_START, bytes([vi]) + bytes(7), PRIV)
    td_cycle = bench.cycle
    launch = await store
    assert launch == 0 and resp == 0, f"launch {launch} or TD_START {resp} refused"
    await bench.h.until(td_cycle + credit_after)
    fabric.give_credits(0)
    frozen = await channel_states(bench, vi)
    assert frozen[0] & 7 == R.ONGOING, f"channel 0 of VI {vi} is {frozen[0]:#x} after TD_START"

    # TD_STATUS until done. The done read returns after the status changed
    deadline = td_cycle + settings["DRAIN"] + 4 * settings["TIMEOUT"] + 20000
    while True:
        value, resp = await bench.host(0).read64(R.TD_STATUS, PRIV)
        assert resp == 0
        if not value & 1:
            break
        if bench.cycle > deadline:
            raise Watchdog(f"teardown of VI {vi} still busy at cycle {bench.cycle}")
        await bench.h.cycles(HELD_POLL)
    td_done = bench.cycle
    assert value & 2 and (value >> 8) & 0xFF == vi, f"TD_STATUS {value:#x}"

    await bench.wait_ops([hog], 60000)
    await bench.h.until(max(bench.cycle, td_cycle + 2 * settings["DRAIN"] + 4 * settings["TIMEOUT"]))
    fabric.intercept = None
    await bench.h.wait_for(fabric.quiet, 20000, "fabric empty")

    copies = fabric.sent(src=0, opcode=pk.WRITE, pred=lambda p: p.head["src_vi"] == vi)
    landings = [w.cycle for w in bench.memory(1).writes if w.asid == asid]
    bench.log.info(
        "VI %d: TD_START answered at %d, copies leave at %s, land at %s, TD_STATUS done by %d",
        vi,
        td_cycle,
        [p.head_cycle for p in copies],
        landings,
        td_done,
    )
    problems = []
    if len(copies) > 1:
        problems.append(f"VI {vi}: {len(copies)} copies of the launch left, the last at {copies[-1].head_cycle}")
    if copies and td_done < copies[-1].head_cycle + settings["DRAIN"]:
        problems.append(
            f"VI {vi}: done by cycle {td_done}, less than D after its unanswered copy left at {copies[-1].head_cycle}"
        )
    late = [cycle for cycle in landings if cycle > td_done]
    if late:
        problems.append(f"VI {vi}: {len(late)} writes of the launch landed after done, first at {late[0]}")
    if await channel_states(bench, vi) != frozen:
        problems.append(f"VI {vi}: channel state changed after TD_START")
    bench.model.vis[(0, vi)].enabled = False
    return problems


@cocotb.test()
async def test_launch_held_across_teardown(dut):
    bench = RecoveryBench(dut, seed=831, watchdog=200000)
    await bench.setup(vis=(HOG_VI,) + tuple(vi for vi, _, _ in HELD_TRIALS), globals_=HELD_GLOBALS)
    problems = []
    for vi, td_after, credit_after in HELD_TRIALS:
        problems += await held_launch_trial(bench, vi, td_after, credit_after)
    if problems:
        raise AssertionError("launch held across TD_START: " + "; ".join(problems))
    await bench.finish(timeout=40000)


# RESEND UNDER REGISTER LOAD

# D > 2 * (W + H + M) for M up to 190 cycles
LOAD_GLOBALS = {"TIMEOUT": 1024, "RETRY_LIMIT": 4, "FABRIC_LAT": 150, "RX_HOLD": 250, "DRAIN": 1200}
SENDER_VI = 2
LOAD_VI = 3
LOADERS = 24
# Cycles from a resend's due time to the end of its request, while the timers keep up (Reliability)
REQUEST_WAIT = 64
# A packetizer resend waits at most this long for register accesses (Reliability)
REG_WAIT = 16
# The rest of a copy's wait inside the NIC: its read, send stage, kh_fmt and the port, on an idle VC0
PATH_WAIT = 16


async def load(bench, vi, kind, stop):
    """Back-to-back accesses of one VI to its own user page, one outstanding per task."""
    index = 0
    while not stop:
        chan = index % 4
        if kind == "read":
            value, resp = await bench.host(0).read64(R.chan_addr(vi, chan, R.CH_STATUS))
        else:
            resp = await bench.host(0).write(R.chan_addr(vi, chan, R.CH_PAYLOAD), bytes([index & 0xFF]) * 64)
        assert resp == 0, f"{kind} of VI {vi} refused"
        index += 1


async def resend_under_load(bench, vi, kind):
    """The first copy of a packetizer launch is lost, and its resend falls due while another VI's
    software keeps a register access valid on every cycle."""
    settings = bench.settings
    fabric = bench.fabric
    pins = bench.h.nics[0].pins
    valids = [pins("i_s_arvalid")] if kind == "read" else [pins("i_s_awvalid"), pins("i_s_wvalid")]

    asid = asid_of(1, vi)
    va = data_va(vi, 0x4000 if kind == "read" else 0x5000, half=1)
    payload = bench.rng.randbytes(64)
    bench.memory(1).map(asid, va, 64)
    bench.model.expect_launch(0, 1, vi, asid, va, payload)
    copies = []

    def intercept(packet):
        if packet.src == 0 and packet.head["opcode"] == pk.WRITE and packet.head["src_vi"] == vi:
            copies.append(packet)
            if len(copies) == 1:
                return "drop"
        return None

    fabric.intercept = intercept
    command = va.to_bytes(8, "little") + R.launch_word(NODES[1], vi, 64, False).to_bytes(4, "little")
    resp = await bench.host(0).write(R.chan_addr(vi, 0, R.CH_PAYLOAD), payload + command)
    assert resp == 0, f"launch of VI {vi} refused"
    await bench.h.wait_for(lambda: copies, 2000, "first copy")
    due = copies[0].head_cycle + settings["TIMEOUT"]

    # Register load from well before the resend falls due until its copy has left
    await bench.h.until(due - 200)
    stop = []
    tasks = [cocotb.start_soon(load(bench, LOAD_VI, kind, stop)) for _ in range(LOADERS)]
    start = bench.cycle
    high = cycles = 0
    end = due + settings["DRAIN"]
    while bench.cycle < end and len(copies) < 2:
        await RisingEdge(bench.h.clock)
        cycles += 1
        high += all(int(pin.value) for pin in valids)
    stop.append(True)
    for task in tasks:
        await task
    fabric.intercept = None
    bench.log.info(
        "%s load from %d: valid on %d of %d cycles, resend due at %d, copies at %s",
        kind,
        start,
        high,
        cycles,
        due,
        [p.head_cycle for p in copies],
    )
    assert high >= 0.97 * cycles, f"the {kind} load was valid on {high} of {cycles} cycles only"

    state, code = await bench_channel(bench, vi)
    problems = []
    if len(copies) < 2:
        problems.append(f"{kind} load: no resend left within D after it fell due at {due}")
    elif copies[1].head_cycle > due + REQUEST_WAIT + REG_WAIT + PATH_WAIT:
        problems.append(f"{kind} load: resend due at {due} left at {copies[1].head_cycle}")
    if (state, code) != (R.ACKED, R.ST_OK):
        problems.append(f"{kind} load: channel 0 of VI {vi} ended in state {state} code {code}")
    return problems


async def bench_channel(bench, vi, timeout=20000):
    deadline = bench.cycle + timeout
    while True:
        value, resp = await bench.host(0).read64(R.chan_addr(vi, 0, R.CH_STATUS))
        assert resp == 0
        if value & 7 != R.ONGOING:
            return value & 7, (value >> 8) & 0xFF
        if bench.cycle > deadline:
            raise Watchdog(f"channel 0 of VI {vi} still ONGOING")
        await bench.h.cycles(32)


@cocotb.test()
async def test_resend_under_register_load(dut):
    bench = RecoveryBench(dut, seed=832, watchdog=200000)
    await bench.setup(vis=(SENDER_VI, LOAD_VI), globals_=LOAD_GLOBALS)
    problems = await resend_under_load(bench, SENDER_VI, "read")
    problems += await resend_under_load(bench, SENDER_VI, "write")
    if problems:
        raise AssertionError("resend under register load: " + "; ".join(problems))
    await bench.finish(timeout=40000)
