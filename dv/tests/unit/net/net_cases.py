"""kh_net unit tests: TX arbitration and credits, mailbox retry stop, paths, RX buffers."""

import os
import random

import cocotb
from cocotb.triggers import Timer

from tb_net import (
    ACK,
    ANSWER_QUEUE,
    CREDIT_DELAY,
    CREDITS,
    NACK,
    NUM_VC,
    REQ_MASK,
    TIME_MASK,
    Packet,
    PathModel,
    Tb,
    default_cfg,
)

NUM_PATH = int(os.environ.get("KH_NUM_PATH", "4"))
CTR_TX_PACKETS = 3
CTR_TX_FLITS = 4
CTR_MBX_EXPIRED = 18
CTR_PATH_FAILED = 32


def random_packet(stream, tag):
    if stream == "ans":
        return Packet("ans", 1, tag, tracked=False)
    nflits = random.choice([1, 2, 2, 3, 17, random.randint(1, 17)])
    return Packet(stream, nflits, tag, tracked=random.random() < 0.8)


@cocotb.test()
async def tx_random_traffic(dut):
    """Three streams with gaps, partner credit holds, reset in mid-traffic."""
    random.seed(11)
    tb = Tb(dut, NUM_PATH)
    await tb.start()
    tag = 1
    for phase in range(2):
        for stream in tb.streams.values():
            stream.gap = 0.3
            stream.accepted.clear()
        tb.tx_packets.clear()
        tb.tx_flits.clear()
        tb.departs.clear()
        tb.ctr_totals.clear()
        for _ in range(120):
            for name in ("ans", "vc0", "vc1"):
                tb.streams[name].queue.append(random_packet(name, tag))
                tag += 1
        for cycle in range(6000):
            await tb.step()
            # The partner holds its credits now and then
            if cycle % 500 == 100:
                tb.credit_hold = True
            if cycle % 500 == 180:
                tb.credit_hold = False
            if phase == 0 and cycle == 700:
                break
            if tb.tx_idle() and cycle > 50:
                break
        if phase == 0:
            # Reset with packets part way out, then check credits are back at their start value
            await tb.reset()
            for stream in tb.streams.values():
                stream.queue.clear()
            for _ in range(2):
                await tb.step()
            continue
        await tb.run_until(tb.tx_idle, 4000, "tx drain")
        for _ in range(CREDIT_DELAY + 5):
            await tb.step()
        sent = tb.check_stream_order()
        for name, stream in tb.streams.items():
            expected = [tuple(packet.flits) for packet, _ in stream.accepted]
            assert sent[name] == expected, f"{name}: packets lost, reordered or changed"
        assert len(sent["vc0"]) == 120 and len(sent["vc1"]) == 120 and len(sent["ans"]) == 120
        tracked = {packet.tag for s in tb.streams.values() for packet, _ in s.accepted if packet.tracked}
        reported = {d["tag"] for d in tb.departs if not d["expired"]}
        assert reported == tracked
        head_cycles = {start for start, _, _ in tb.tx_packets}
        assert all(d["time"] in head_cycles for d in tb.departs)
        assert tb.ctr_totals.get(CTR_TX_PACKETS, 0) == len(tb.tx_packets)
        assert tb.ctr_totals.get(CTR_TX_FLITS, 0) == len(tb.tx_flits)
        assert tb.tx_outstanding == [0, 0]


@cocotb.test()
async def tx_answer_priority_and_alternation(dut):
    """Answers leave ahead of data heads, and VC0 and VC1 data flits alternate."""
    random.seed(12)
    tb = Tb(dut, NUM_PATH)
    await tb.start()
    # An answer and a VC1 data head offered together: the answer leads
    for trial in range(4):
        start = len(tb.tx_flits)
        tb.streams["vc1"].queue.append(Packet("vc1", 8, 10 + trial, tracked=True))
        tb.streams["ans"].queue.append(Packet("ans", 1, 20 + trial, tracked=False))
        if trial >= 2:
            tb.streams["vc0"].queue.append(Packet("vc0", 5, 30 + trial, tracked=True))
        await tb.run_until(tb.tx_idle, 200, "answer first")
        answer = tb.streams["ans"].accepted[-1][0].flits[0]
        vc1_data = [d for _, vc, _, _, d in tb.tx_flits[start:] if vc == 1]
        assert vc1_data[0] == answer, "answer did not lead VC1"
        first = tb.tx_flits[start]
        assert first[4] == answer, "answer did not leave first"

    # Credits held: a VC0 head with credits still leaves while VC1 waits
    await tb.drain_credits()
    tb.credit_hold = True
    for _ in range(CREDITS):
        tb.streams["vc1"].queue.append(Packet("vc1", 1, 0, tracked=False))
    await tb.run_until(lambda: not tb.streams["vc1"].queue, 400, "fill")
    for _ in range(4):
        await tb.step()
    assert tb.tx_outstanding[1] == CREDITS
    start = len(tb.tx_flits)
    tb.streams["vc1"].queue.append(Packet("vc1", 2, 41, tracked=True))
    tb.streams["vc0"].queue.append(Packet("vc0", 2, 40, tracked=True))
    for _ in range(10):
        await tb.step()
    assert [vc for _, vc, _, _, _ in tb.tx_flits[start:]] == [0, 0]
    tb.credit_hold = False
    await tb.run_until(tb.tx_idle, 400, "release")

    # Alternation with credits everywhere
    await tb.drain_credits()
    start = len(tb.tx_flits)
    tb.streams["vc0"].queue.append(Packet("vc0", 17, 4, tracked=True))
    tb.streams["vc1"].queue.append(Packet("vc1", 17, 5, tracked=True))
    await tb.run_until(tb.tx_idle, 400, "alternate")
    flits = tb.tx_flits[start:]
    cycles = [c for c, _, _, _, _ in flits]
    vcs = [vc for _, vc, _, _, _ in flits]
    assert cycles == list(range(cycles[0], cycles[0] + 34)), "bubble between flits"
    assert all(vcs[i] != vcs[i + 1] for i in range(33)), f"flits did not alternate: {vcs}"


@cocotb.test()
async def tx_latency(dut):
    """A head flit offered to an idle port leaves two cycles later."""
    tb = Tb(dut, NUM_PATH)
    await tb.start()
    for name in ("ans", "vc0", "vc1"):
        for _ in range(3):
            await tb.step()
        tb.streams[name].queue.append(Packet(name, 1, 7, tracked=False))
        await tb.run_until(tb.tx_idle, 50, "latency")
        _, offered = tb.streams[name].accepted[-1]
        head_cycle = tb.tx_packets[-1][0]
        # Offered at the falling edge of cycle offered, taken at the next edge
        assert head_cycle - offered <= 2, f"{name}: {head_cycle - offered} cycles"


async def send_mbx(tb, first_time, first=False):
    packet = Packet("vc0", 2, random.getrandbits(32), tracked=True, mbx=True, first=first, first_time=first_time)
    tb.streams["vc0"].queue.append(packet)
    await tb.run_until(lambda: not tb.streams["vc0"].queue, 100, "mbx offer")
    await tb.run_until(tb.tx_idle, 100, "mbx out")
    for _ in range(3):
        await tb.step()
    return packet


@cocotb.test()
async def mbx_retry_stop(dut):
    """A copy leaves at age L - W - H and is dropped one cycle later."""
    random.seed(13)
    cfg = default_cfg(lifetime=5000, fabric_lat=1200, rx_hold=800)
    tb = Tb(dut, NUM_PATH, cfg)
    await tb.start()
    limit = tb.limit
    assert limit == 3000
    for _ in range(10):
        await tb.step()
    # The head is offered at the next falling edge and leaves two cycles after it
    results = {}
    for age in (limit - 1, limit, limit + 1, limit + 50):
        departure = tb.cycle + 3
        packet = await send_mbx(tb, (departure - age) & TIME_MASK)
        report = [d for d in tb.departs if d["tag"] == packet.tag]
        assert len(report) == 1
        results[age] = (report[0], departure)
    for age in (limit - 1, limit):
        report, departure = results[age]
        assert report["expired"] == 0
        assert report["time"] == departure
        assert tb.tx_packets[-1 if age == limit else -2][0] == departure
    results = {age: report for age, (report, _) in results.items()}
    for age in (limit + 1, limit + 50):
        assert results[age]["expired"] == 1
    sent_tags = {d["tag"] for d in tb.departs if not d["expired"]}
    assert len(tb.tx_packets) == 2 and len(sent_tags) == 2
    assert tb.ctr_totals.get(CTR_MBX_EXPIRED, 0) == 2

    # Copies held behind withheld credits, each judged at its own departure
    packets = []
    await tb.drain_credits()
    tb.credit_hold = True
    filler = [Packet("vc0", 16, 0, tracked=False) for _ in range(4)]
    for packet in filler:
        tb.streams["vc0"].queue.append(packet)
    await tb.run_until(lambda: not tb.streams["vc0"].queue, 300, "filler")
    for offset in range(-4, 12):
        first_time = (tb.cycle + 40 - limit + 3 * offset) & TIME_MASK
        packets.append(Packet("vc0", 1, 100 + offset + 4, tracked=True, mbx=True, first_time=first_time))
        tb.streams["vc0"].queue.append(packets[-1])
    for _ in range(30):
        await tb.step()
    tb.credit_hold = False
    await tb.run_until(tb.tx_idle, 500, "held copies")
    for _ in range(3):
        await tb.step()
    by_tag = {d["tag"]: d for d in tb.departs}
    outcomes = set()
    for packet in packets:
        report = by_tag[packet.tag]
        age = (report["time"] - packet.first_time) & TIME_MASK
        if report["expired"]:
            assert age > limit, f"copy dropped at age {age}"
        else:
            assert age <= limit, f"copy left at age {age}"
        outcomes.add(report["expired"])
    assert outcomes == {0, 1}
    # A first copy never expires
    packet = await send_mbx(tb, 0, first=True)
    assert [d["expired"] for d in tb.departs if d["tag"] == packet.tag] == [0]


@cocotb.test()
async def tx_age_bound(dut):
    """A tracked copy leaves at most D / 2 after its request, or it is dropped and reported as departed."""
    random.seed(19)
    drain = 400
    bound = drain // 2
    tb = Tb(dut, NUM_PATH, default_cfg(run_drain=drain))
    await tb.start()
    for _ in range(10):
        await tb.step()

    # Idle port: a head offered in the next cycle leaves three cycles from now. Later copies on
    # both VCs and first copies, each followed by an untracked packet.
    cases = [(stream, False) for stream in ("vc0", "vc1")] + [("vc0", True)]
    for stream, first in cases:
        for age in (bound - 1, bound, bound + 1, bound + 40):
            departure = tb.cycle + 3
            copy = Packet(stream, 3, random.getrandbits(32), tracked=True, first=first,
                          req_time=(departure - age) & REQ_MASK)
            follower = Packet(stream, 2, random.getrandbits(32), tracked=False)
            tb.streams[stream].queue.extend([copy, follower])
            tb.dropped += int(age > bound)
            await tb.run_until(tb.tx_idle, 100, "age bound")
            for _ in range(3):
                await tb.step()
            report = [d for d in tb.departs if d["tag"] == copy.tag]
            assert len(report) == 1, (stream, first, age, report)
            assert report[0]["time"] == departure and report[0]["expired"] == 0, (stream, first, age, report)
            assert (head_cycle(tb, copy) is None) == (age > bound), (stream, first, age)
            assert head_cycle(tb, follower) is not None, f"{stream}: packet behind a dropped copy lost"
    assert tb.ctr_totals.get(CTR_MBX_EXPIRED, 0) == 0

    # Credits withheld: the head is dropped once it is past the bound, without a credit, and the
    # copy behind it, still under the bound when credits return, leaves
    await tb.drain_credits()
    tb.credit_hold = True
    for _ in range(4):
        tb.streams["vc0"].queue.append(Packet("vc0", 16, 0, tracked=False))
    await tb.run_until(lambda: not tb.streams["vc0"].queue, 300, "filler")
    held = Packet("vc0", 2, 0x300, tracked=True)
    tb.streams["vc0"].queue.append(held)
    tb.dropped += 1
    for _ in range(50):
        await tb.step()
    under = Packet("vc0", 2, 0x301, tracked=True)
    tb.streams["vc0"].queue.append(under)
    await tb.run_until(lambda: any(d["tag"] == held.tag for d in tb.departs), bound + 20, "held copy dropped")
    report = next(d for d in tb.departs if d["tag"] == held.tag)
    assert report["expired"] == 0 and (report["time"] - held.req_time) & REQ_MASK == bound + 1, report
    assert tb.tx_outstanding[0] == CREDITS, "a credit came back while held"
    for _ in range(20):
        await tb.step()
    assert head_cycle(tb, held) is None and not any(d["tag"] == under.tag for d in tb.departs)
    tb.credit_hold = False
    await tb.run_until(tb.tx_idle, 200, "copy under the bound")
    for _ in range(3):
        await tb.step()
    report = next(d for d in tb.departs if d["tag"] == under.tag)
    age = (report["time"] - under.req_time) & REQ_MASK
    assert report["expired"] == 0 and bound - 40 < age <= bound, (report, age)
    assert head_cycle(tb, under) == report["time"]
    assert head_cycle(tb, held) is None
    assert tb.ctr_totals.get(CTR_MBX_EXPIRED, 0) == 0


@cocotb.test()
async def path_spray_and_health(dut):
    """Round robin, avoidance, failure at the count, hold-down, probe, fallback."""
    random.seed(14)
    cfg = default_cfg(path_fail_cnt=3, path_holddown=40, path_enable=(1 << NUM_PATH) - 1)
    tb = Tb(dut, NUM_PATH, cfg)
    model = PathModel(NUM_PATH, cfg)
    await tb.start()
    failures = 0
    used = [0] * NUM_PATH
    probes = 0
    last = None
    for cycle in range(3000):
        await tb.step()
        # Apply the edge just taken in the order the RTL does: hold-down, request, report
        before = list(model.state)
        model.tick()
        if last is not None:
            req, got, probe, rpt, rpt_path, timeout = last
            # A report is judged on the state before this edge, so it never finds the probe just sent
            model.before = before
            if req:
                used[got] += 1
                probes += int(probe)
                model.take(got, probe)
            if rpt:
                failures += int(model.report(rpt_path, timeout))
        if cycle == 1500:
            # Disable one path
            cfg["path_enable"] = ((1 << NUM_PATH) - 1) & ~2
            tb.set_cfg(cfg)
            model.cfg = cfg
        req = random.random() < 0.5
        avoid_valid = random.random() < 0.3
        avoid = random.randrange(NUM_PATH)
        dut.i_path_req.value = int(req)
        dut.i_path_avoid_valid.value = int(avoid_valid)
        dut.i_path_avoid.value = avoid
        # Path 0 always times out between cycles 200 and 1200, path 2 from 1700 on
        rpt = random.random() < 0.2
        rpt_path = random.randrange(NUM_PATH)
        timeout = (rpt_path == 0 and 200 <= cycle < 1200) or (rpt_path == 2 and cycle >= 1700)
        timeout = timeout or random.random() < 0.05
        dut.i_path_rpt_valid.value = int(rpt)
        dut.i_path_rpt.value = (int(timeout) << 4) | rpt_path
        await Timer(1, unit="ns")
        expected, probe = model.choose(avoid if avoid_valid else None)
        got = int(dut.o_path_id.value)
        assert got == expected, f"cycle {cycle}: path {got}, expected {expected} {model.state} {model.hold} {model.pointer} status {int(dut.o_path_status.value):x}"
        status = int(dut.o_path_status.value)
        assert status == sum(1 << p for p, f in enumerate(model.failed()) if f), f"cycle {cycle}: status"
        last = (req, got, probe, rpt, rpt_path, timeout)
    dut.i_path_req.value = 0
    dut.i_path_rpt_valid.value = 0
    await tb.step()
    assert failures >= 2 and probes >= 2, (failures, probes)
    assert tb.ctr_totals.get(CTR_PATH_FAILED, 0) == failures
    assert all(count > 0 for count in used)

    # Every path failed: all enabled paths are used
    cfg["path_enable"] = (1 << NUM_PATH) - 1
    cfg["path_holddown"] = 100000
    tb.set_cfg(cfg)
    for path in range(NUM_PATH):
        for _ in range(cfg["path_fail_cnt"]):
            dut.i_path_rpt_valid.value = 1
            dut.i_path_rpt.value = (1 << 4) | path
            await tb.step()
    dut.i_path_rpt_valid.value = 0
    await tb.step()
    assert int(dut.o_path_status.value) == (1 << NUM_PATH) - 1
    seen = set()
    for _ in range(NUM_PATH):
        dut.i_path_req.value = 1
        await Timer(1, unit="ns")
        seen.add(int(dut.o_path_id.value))
        await tb.step()
    dut.i_path_req.value = 0
    assert seen == set(range(NUM_PATH))


@cocotb.test()
async def rx_buffers(dut):
    """Credit-respecting partner, random ready, latency, arrival times, reset under traffic."""
    random.seed(15)
    tb = Tb(dut, NUM_PATH)
    await tb.start()
    # Empty buffer latency
    tb.rx_ready_prob = 1.0
    tb.rx_send[0].append((1, 1, random.getrandbits(512)))
    tb.rx_send[1].append((1, 1, random.getrandbits(512)))
    for _ in range(6):
        await tb.step()
    assert tb.rx_latency and max(tb.rx_latency) <= 2, tb.rx_latency

    for phase in range(2):
        tb.rx_ready_prob = 0.4
        for _ in range(300):
            vc = random.randrange(2)
            nflits = random.randint(1, 17)
            for index in range(nflits):
                tb.rx_send[vc].append((int(index == 0), int(index == nflits - 1), random.getrandbits(512)))
        if phase == 0:
            for _ in range(400):
                await tb.step()
            await tb.reset()
            for queue in tb.rx_send:
                queue.clear()
            tb.dut.i_rx_valid.value = 0
            await tb.step()
            continue
        # The partner stalls reads for a while so the buffers fill to their credits
        tb.rx_ready_prob = 0.0
        for _ in range(200):
            await tb.step()
        assert tb.rx_credit == [0, 0]
        tb.rx_ready_prob = 0.5
        await tb.run_until(lambda: not any(tb.rx_send) and not any(tb.rx_sent), 20000, "rx drain")
        for _ in range(3):
            await tb.step()
        assert tb.rx_credit == [CREDITS, CREDITS]


@cocotb.test()
async def rx_vc1_hold(dut):
    """kh_rel holds VC1: no new VC1 flit leaves the buffer and no VC1 credit returns, the
    partner runs out of VC1 credits, VC0 keeps flowing, and VC1 resumes in order on release
    with every credit back."""
    random.seed(17)
    tb = Tb(dut, NUM_PATH)
    await tb.start()
    tb.rx_ready_prob = 0.7
    for vc in range(NUM_VC):
        for _ in range(120):
            nflits = random.randint(1, 9)
            for index in range(nflits):
                tb.rx_send[vc].append((int(index == 0), int(index == nflits - 1),
                                       random.getrandbits(512)))
    for _ in range(60):
        await tb.step()
    for trial in range(3):
        for _ in range(60):
            nflits = random.randint(1, 9)
            for index in range(nflits):
                tb.rx_send[0].append((int(index == 0), int(index == nflits - 1),
                                      random.getrandbits(512)))
        received = [len(tb.rx_received[vc]) for vc in range(NUM_VC)]
        credit_before = tb.rx_credit[1]
        tb.vc1_hold = 1
        tb.held_pops.clear()
        tb.held_credits = 0
        for _ in range(300):
            await tb.step()
        vc1_taken = len(tb.rx_received[1]) - received[1]
        vc0_taken = len(tb.rx_received[0]) - received[0]
        dut._log.info("hold %d: %d VC1 flits taken (offered before the hold), %d credits back, "
                      "partner VC1 credits %d -> %d, %d VC0 flits", trial, vc1_taken,
                      tb.held_credits, credit_before, tb.rx_credit[1], vc0_taken)
        # Each VC1 queue may give up the one flit it offered before the hold, and credits owed
        # for flits taken before the hold may still come
        assert vc1_taken <= 2 and len(tb.held_pops) <= 2, tb.held_pops
        assert tb.held_credits <= tb.owed_at_hold + len(tb.held_pops), \
            f"{tb.held_credits} VC1 credits returned while held, {tb.owed_at_hold} owed at the hold"
        assert tb.rx_credit[1] == 0, "the partner kept VC1 credits through a long hold"
        assert vc0_taken > 100, "VC0 stalled by the VC1 hold"
        tb.vc1_hold = 0
        for _ in range(150):
            await tb.step()
        assert len(tb.rx_received[1]) > received[1] + 40, "VC1 did not resume"
    # Short holds on random cycles while the buffers drain
    while any(tb.rx_send) or any(tb.rx_sent):
        tb.vc1_hold = int(random.random() < 0.3)
        await tb.step()
        assert tb.cycle < 20000, "watchdog: rx drain"
    tb.vc1_hold = 0
    for _ in range(3):
        await tb.step()
    assert tb.rx_credit == [CREDITS, CREDITS]


def vc1_packet(opcode, nflits):
    """Random flits with the opcode in byte 0 of the head."""
    flits = []
    for index in range(nflits):
        data = random.getrandbits(512)
        if index == 0:
            data = (data & ~0xFF) | opcode
        flits.append((int(index == 0), int(index == nflits - 1), data))
    return flits


@cocotb.test()
async def rx_answers_pass_held_data(dut):
    """kh_fmt takes no VC1 data flit, as when kh_rx has no slot for a READ_RESP. ACKs and NACKs
    that arrive behind READ_RESP flits still leave on the answer queue two cycles after they
    arrive, in order, while the data waits. Then the data drains in order behind them."""
    random.seed(23)
    tb = Tb(dut, NUM_PATH)
    await tb.start()
    read_resp = 4
    tb.rx_ready_queue = [1.0, 0.0, 1.0]
    for _ in range(3):
        tb.rx_send[1].extend(vc1_packet(read_resp, 17))
    answers = 0
    for round_ in range(12):
        tb.rx_send[1].extend(vc1_packet(random.choice((ACK, NACK)), 1))
        answers += 1
        if round_ % 3 == 0:
            tb.rx_send[1].extend(vc1_packet(read_resp, random.randint(1, 5)))
    await tb.run_until(lambda: len(tb.rx_latency_queue[ANSWER_QUEUE]) == answers, 400, "answers out")
    assert max(tb.rx_latency_queue[ANSWER_QUEUE]) <= 2, tb.rx_latency_queue[ANSWER_QUEUE]
    assert not tb.rx_latency_queue[1], "a data flit left while kh_fmt took none"
    assert len(tb.rx_sent[1]) > 51, "the data flits did not wait in the buffer"
    # Every answer's credit is back one cycle after it left, and only the waiting data holds any
    for _ in range(2):
        await tb.step()
    assert tb.rx_credit[1] == CREDITS - len(tb.rx_sent[1])
    tb.rx_ready_queue = [1.0, 0.6, 0.6]
    for _ in range(20):
        tb.rx_send[1].extend(vc1_packet(random.choice((ACK, NACK, read_resp, 5)), random.choice((1, 1, 17))))
    await tb.run_until(lambda: not any(tb.rx_send) and not any(tb.rx_sent), 5000, "rx drain")
    for _ in range(4):
        await tb.step()
    assert tb.rx_credit == [CREDITS, CREDITS]


async def release_and_offer(tb, packets):
    """Reset, then offer the packets from the first cycle after reset. Returns that cycle."""
    for stream in tb.streams.values():
        stream.queue.clear()
        stream.accepted.clear()
    await tb.reset()
    release = tb.cycle
    tb.tx_packets.clear()
    tb.tx_flits.clear()
    tb.departs.clear()
    for packet in packets:
        tb.streams[packet.stream].queue.append(packet)
    # o_ready follows i_rst_n, so let the release settle before the drivers look at it
    await Timer(1, unit="ns")
    for stream in tb.streams.values():
        stream.drive(tb.cycle)
    for name in {packet.stream for packet in packets}:
        assert tb.streams[name].accepted, f"{name}: no transfer in the first cycle after reset"
    return release


def head_cycle(tb, packet):
    for start, vc, flits in tb.tx_packets:
        if vc == packet.vc and flits == packet.flits:
            return start
    return None


@cocotb.test()
async def tx_quiet_after_reset(dut):
    """Tracked packets wait DRAIN cycles after reset, answers and untracked packets do not."""
    random.seed(16)
    cfg = default_cfg(lifetime=5000, fabric_lat=1200, rx_hold=800, drain=300, run_drain=None)
    tb = Tb(dut, NUM_PATH, cfg)
    await tb.start()
    limit = tb.limit

    async def background(cycles):
        # Traffic of every kind in flight when the next reset comes
        for _ in range(10):
            for name in ("ans", "vc0", "vc1"):
                tb.streams[name].queue.append(random_packet(name, 0))
        for _ in range(cycles):
            await tb.step()

    # Answer, untracked and tracked packets offered in the first cycle after reset
    for drain in (300, 17):
        await background(60)
        tb.set_cfg(dict(cfg, drain=drain))
        ack = Packet("ans", 1, 1, tracked=False)
        write = Packet("vc0", 2, 2, tracked=True)
        read_err = Packet("vc1", 1, 3, tracked=False)
        read_resp = Packet("vc1", 3, 4, tracked=True)
        release = await release_and_offer(tb, [ack, write, read_err, read_resp])
        assert all(stream.accepted for stream in tb.streams.values())
        await tb.run_until(tb.tx_idle, drain + 100, "quiet release")
        for _ in range(3):
            await tb.step()
        assert head_cycle(tb, ack) - release == 2, "answer held"
        assert head_cycle(tb, read_err) - release <= 3, "untracked packet held"
        assert head_cycle(tb, write) - release == drain, f"tracked VC0 head at {head_cycle(tb, write) - release}"
        assert drain <= head_cycle(tb, read_resp) - release <= drain + 2
        departs = {d["tag"]: d for d in tb.departs}
        assert departs[2]["time"] == release + drain and departs[2]["expired"] == 0
        assert departs[4]["time"] == head_cycle(tb, read_resp)
        assert set(departs) == {2, 4}
        assert tb.ctr_totals.get(CTR_MBX_EXPIRED, 0) == 0

    # Short quiet times, down to none
    for drain in (0, 1, 2, 3, 4):
        await background(30)
        tb.set_cfg(dict(cfg, drain=drain))
        write = Packet("vc0", 1, 5, tracked=True)
        release = await release_and_offer(tb, [write])
        await tb.run_until(tb.tx_idle, 100, "short quiet")
        assert head_cycle(tb, write) - release == max(drain, 2), f"DRAIN {drain}"

    # DRAIN is used as it stands: lowered part way through the quiet time
    await background(30)
    tb.set_cfg(dict(cfg, drain=5000))
    write = Packet("vc0", 4, 6, tracked=True)
    release = await release_and_offer(tb, [write])
    for _ in range(40):
        await tb.step()
    assert not tb.tx_packets
    tb.set_cfg(dict(cfg, drain=90))
    await tb.run_until(tb.tx_idle, 200, "lowered drain")
    assert head_cycle(tb, write) - release == 90

    # A held mailbox copy is judged on its age when it would really leave
    drain = 200
    for extra_age, expired in ((0, 0), (1, 1), (-1, 0)):
        await background(30)
        tb.set_cfg(dict(cfg, drain=drain))
        ctr_before = tb.ctr_totals.get(CTR_MBX_EXPIRED, 0)
        # tb.cycle after the reset is the release cycle, so the copy can leave at that plus DRAIN
        first_time = (tb.cycle + 3 + drain - limit - extra_age) & TIME_MASK
        copy = Packet("vc0", 2, 7, tracked=True, mbx=True, first_time=first_time)
        release = await release_and_offer(tb, [copy])
        assert (release + drain - first_time) & TIME_MASK == limit + extra_age
        await tb.run_until(tb.tx_idle, drain + 100, "held copy")
        for _ in range(3):
            await tb.step()
        report = [d for d in tb.departs if d["tag"] == 7]
        assert len(report) == 1 and report[0]["expired"] == expired, (extra_age, report)
        if expired:
            assert not tb.tx_packets
            assert tb.ctr_totals.get(CTR_MBX_EXPIRED, 0) == ctr_before + 1
        else:
            assert head_cycle(tb, copy) - release == drain
            assert report[0]["time"] == release + drain
