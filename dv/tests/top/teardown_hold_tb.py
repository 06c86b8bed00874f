import random

import cocotb
from cocotb.triggers import NullTrigger
from recovery_tb import TRACKED, RecoveryBench

from env.harness import Watchdog
from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_WRITE
from rdma_tb import DATA_BASE, DESC_BASE, NODES, PRIV, asid_of

HOG_VI = 1
VICTIMS = tuple(range(2, 14))
# D 1,500 > 2 * (W + H + M) for M up to 350 cycles
HOLD_GLOBALS = {"FABRIC_LAT": 200, "RX_HOLD": 200, "DRAIN": 1500, "LIFETIME": 1000, "RETRY_LIMIT": 4}
# Four 1 KiB-aligned packets of 17, 17, 17 and 13 flits take exactly the 64 VC0 credits
HOG_BYTES = 3 * 1024 + 768
VC0_CREDITS = 64
TD_POLL_LIMIT = 20000


async def word(bench, addr):
    value, resp = await bench.host(0).read64(addr, PRIV)
    assert resp == 0, f"privileged read {addr:#x} refused"
    return value


async def channel_words(bench, vi):
    return [await word(bench, R.chan_addr(vi, chan, R.CH_STATUS)) for chan in range(4)]


async def stored(bench, addr, data, prot):
    resp = await bench.host(0).write(addr, data, prot)
    return resp, bench.cycle


async def credits_back(bench):
    port = bench.fabric.ports[0]
    await bench.h.wait_for(lambda: bench.fabric.quiet() and port.credits[0] == VC0_CREDITS, 20000, "VC0 credits of node 0 back")


async def hog_credits(bench):
    """An RDMA WRITE of the hog VI that leaves node 0 with no VC0 credit while the partner keeps them."""
    fabric = bench.fabric
    await credits_back(bench)
    fabric.withhold_credits(0, vcs=(0,))
    local = bench.buffer(0, HOG_VI, 0, 0x30)
    remote = bench.buffer(1, HOG_VI, 1, 0)
    op = bench.post(0, HOG_VI, DESC_WRITE, HOG_BYTES, local, remote, HOG_VI)
    await bench.ring(0, HOG_VI)
    await bench.h.wait_for(lambda: fabric.ports[0].credits[0] == 0, 5000, "hog WRITE using every VC0 credit")
    return op


def victim_copies(bench, vi, since):
    return [
        p
        for p in bench.fabric.sent(src=0, after=since)
        if p.opcode in TRACKED and p.head["src_vi"] == vi
    ]


async def held_teardown(bench, vi, kind, td_delay, credit_delay):
    """One launch of vi held in node 0 by missing VC0 credits across TD_START. Returns the problems found."""
    fabric = bench.fabric
    settings = bench.settings
    drain = settings["DRAIN"]
    hog = await hog_credits(bench)
    start = bench.cycle

    # Answers to the victim are lost
    def drop_answers(packet):
        head = packet.head
        if packet.src == 1 and head["opcode"] in (pk.ACK, pk.NACK) and head["dst_vi"] == vi:
            return "drop"
        return None

    fabric.intercept = drop_answers
    dst_asid = asid_of(1, vi)
    payload = bytes((vi * 13 + n) & 0xFF for n in range(40))
    victim_op = None
    if kind in ("write", "mailbox"):
        va = bench.buffer(1, vi, 1, 0x18) if kind == "write" else 0
        if kind == "write":
            bench.memory(1).map(dst_asid, va, 64)
            bench.model.launches.add((0, NODES[1], vi, va, payload))
            bench.model.allow(1, dst_asid, va, 64)
        line = payload + bytes(24)
        command = va.to_bytes(8, "little") + R.launch_word(NODES[1], vi, len(payload), kind == "mailbox").to_bytes(4, "little")
        # Cycles are taken as each store's B response returns
        store = cocotb.start_soon(stored(bench, R.chan_addr(vi, 0, R.CH_PAYLOAD), line + command, 0))
        if td_delay:
            await store
            await bench.h.until(store.result()[1] + td_delay)
        else:
            # Let the store reach the host port's queue first, so that TD_START follows it at once
            await NullTrigger()
        td_resp, td_cycle = await stored(bench, R.TD_START, bytes([vi]) + bytes(7), PRIV)
        resp, launch_cycle = await store
        assert resp == 0, f"launch store of VI {vi} refused"
    else:
        # RDMA WRITE of one packet, TD_START a while after its source read was issued or returned
        anchor, td_delay = td_delay
        reads = []

        def source_read(req):
            if req.asid == asid_of(0, vi) and DATA_BASE <= req.addr < DESC_BASE:
                reads.append(req)

        bench.memory(0).on_ar.append(source_read)
        victim_op = bench.post(0, vi, DESC_WRITE, 100, bench.buffer(0, vi, 0, 0x10), bench.buffer(1, vi, 1, 0x20), vi)
        await bench.ring(0, vi)
        await bench.h.wait_for(lambda: reads, 3000, f"source read of VI {vi}")
        bench.memory(0).on_ar.remove(source_read)
        if anchor == "r":
            await bench.h.wait_for(lambda: reads[0].sent > reads[0].len, 1000, f"source data of VI {vi}")
        launch_cycle = bench.cycle if anchor == "r" else reads[0].accept_cycle
        await bench.h.until(launch_cycle + td_delay)
        td_resp, td_cycle = await stored(bench, R.TD_START, bytes([vi]) + bytes(7), PRIV)
        kind = f"rdma ({td_delay} after the source {'data' if anchor == 'r' else 'AR'})"
    assert td_resp == 0, "TD_START refused"
    frozen = await channel_words(bench, vi)
    early = [p for p in victim_copies(bench, vi, start) if p.head_cycle < td_cycle]
    assert not early, f"VI {vi}: {early[0]} left before TD_START, the case needs it held"

    # Credits come back a while after TD_START
    async def give_back():
        await bench.h.until(td_cycle + credit_delay)
        fabric.give_credits(0)

    giver = cocotb.start_soon(give_back())

    # Back-to-back TD_STATUS reads. A done seen in the read returning at cycle r was true by r
    deadline = bench.cycle + TD_POLL_LIMIT
    while True:
        status = await word(bench, R.TD_STATUS)
        if not status & 1:
            break
        if bench.cycle > deadline:
            raise Watchdog(f"teardown of VI {vi} still busy at cycle {bench.cycle}")
    done = bench.cycle
    await giver
    assert status & 2 and (status >> 8) & 0xFF == vi, f"TD_STATUS {status:#x}"

    # Watch for D past done, then judge
    await bench.h.cycles(drain + 200)
    fabric.intercept = None
    copies = victim_copies(bench, vi, start)
    departures = [p.head_cycle for p in copies]
    problems = []
    if copies and done < max(departures) + drain:
        problems.append(
            f"done read at {done}, {done - max(departures)} cycles after the last copy left at {max(departures)}"
            f" without an answer (D {drain})"
        )
    after = [p for p in copies if p.head_cycle > done]
    if after:
        problems.append(f"{len(after)} copies left after done, first at {after[0].head_cycle}")
    landed = [p for p in copies if p.delivered_tail_cycle is not None and p.delivered_tail_cycle > done]
    if landed:
        problems.append(f"{len(landed)} copies reached node 1 after done, first at {landed[0].delivered_tail_cycle}")
    writes = [w.cycle for w in bench.memory(1).writes if w.asid == dst_asid and w.cycle > done]
    if writes:
        problems.append(f"{len(writes)} beats landed in node 1 for VI {vi} after done, first at {writes[0]}")
    if victim_op is not None and victim_op.record is not None:
        problems.append(f"CQ record of the VI's WRITE written at {victim_op.record_aw}, after TD_START")
    now = await channel_words(bench, vi)
    if now != frozen:
        problems.append(f"channel words changed after TD_START from {[hex(w) for w in frozen]} to {[hex(w) for w in now]}")
    bench.log.info(
        "VI %d %s: launch at %d, TD_START at %d, credits back at %d, copies left at %s, done read at %d",
        vi,
        kind,
        launch_cycle,
        td_cycle,
        td_cycle + credit_delay,
        departures,
        done,
    )
    bench.model.vis[(0, vi)].enabled = False
    if victim_op is not None:
        bench.model.ops.remove(victim_op)
    label = (
        f"VI {vi} {kind} launch at {launch_cycle} held by VC0 credits, TD_START at {td_cycle}"
        f" ({td_cycle - launch_cycle} cycles later), credits back at {td_cycle + credit_delay}"
    )
    return [f"{label}: {text}" for text in problems], hog


async def held_cases(dut, seed, cases):
    bench = RecoveryBench(dut, seed=seed, watchdog=150000)
    vis = VICTIMS[: len(cases)]
    await bench.setup(vis=(HOG_VI,) + vis, globals_=HOLD_GLOBALS)
    problems, hogs = [], []
    for vi, (kind, td_delay, credit_delay) in zip(vis, cases):
        found, hog = await held_teardown(bench, vi, kind, td_delay, credit_delay)
        problems += found
        hogs.append(hog)
    if problems:
        raise AssertionError("teardown with a launch held in the NIC: " + "; ".join(problems))
    await bench.wait_ops(hogs, 20000)
    await bench.finish(timeout=20000)


def credit_delays(seed, count):
    rng = random.Random(seed)
    return [0] + [rng.randint(0, 200) for _ in range(count - 1)]


@cocotb.test()
async def test_teardown_held_launch(dut):
    gaps = (0, 0, 5, 10, 20, 30, 45, 57)
    kinds = ("write", "mailbox")
    cases = [(kinds[n % 2], gap, credits) for n, (gap, credits) in enumerate(zip(gaps, credit_delays(1101, len(gaps))))]
    await held_cases(dut, 1101, cases)


@cocotb.test()
async def test_teardown_held_rdma(dut):
    anchors = [("r", 0), ("r", 3), ("r", 6), ("r", 10), ("r", 20), ("r", 57), ("ar", 0), ("ar", 120), ("ar", 180), ("ar", 200)]
    cases = [("rdma", anchor, credits) for anchor, credits in zip(anchors, credit_delays(1102, len(anchors)))]
    await held_cases(dut, 1102, cases)
