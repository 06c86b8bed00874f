"""cocotb tests of kh_err: counters, error log and teardown handshake."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import RisingEdge

NUM_COUNTERS = 40
ECC_CORRECTED = 36
ECC_UNCORRECTED = 37
TEARDOWN, ERRLOG, COUNTER = 9, 10, 11
LOG_DEPTH = 32
MAX32 = 2**32 - 1
REC_W = 72
NUM_ECC_SRC = 7
ECC_RPT_W = 31
LOG_ECC_UNCORR = 6
ST_ECC = 9
NODE_ID = 0x5A3C
CLOCK_NS = 2.5
WATCHDOG = 40000 * CLOCK_NS  # simulated time, so a stuck test fails on a cycle count


def pack_rec(kind, vi, node, tag, code):
    return (kind << 64) | (vi << 56) | (node << 40) | (tag << 8) | code


def pack_ecc(reports):
    """Flatten {source: (corrected, uncorrected, ram, index, disable_vi)} into the i_ecc vector."""
    value = 0
    for src, (corr, unc, ram, index, dis) in reports.items():
        word = (corr << 28) | (unc << 25) | (ram << 17) | (index << 1) | dis
        value |= word << (src * ECC_RPT_W)
    return value


class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sources = int(dut.NUM_LOG_SRC.value)
        self.td_sources = int(dut.NUM_TD_SRC.value)
        self.cycle = 0
        self.bus_q = []
        self.rsp = {}
        self.pending = {}
        self.ctr_p = 0.0
        self.ecc_p = 0.0
        self.events = []  # (cycle, counter, amount)
        self.log_q = [[] for _ in range(self.sources)]
        self.log_cur = [None] * self.sources
        self.accepted = []
        self.lost_q = []
        self.lost_cycles = []
        self.td_busy_plan = {}
        self.td_trace = []
        self.grant_wait = [0] * self.sources
        self.issue_cycle = {}
        self.ecc_plan = {}  # cycle: {source: report}

    async def start(self):
        dut = self.dut
        # The first clock edge comes before scheduled writes, so reset is written at once
        dut.rst_n.value = Immediate(0)
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for name in ("rb_valid", "rb_write", "rb_region", "rb_line", "rb_wdata", "rb_wstrb", "ctr",
                     "ecc", "log_valid", "log_data", "log_lost",
                     "td_busy_in"):
            getattr(dut, name).value = 0
        dut.node_id.value = NODE_ID
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.loop())

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def loop(self):
        dut = self.dut
        rng = self.rng
        while True:
            await RisingEdge(dut.clk)
            cyc = self.cycle  # values sampled now belong to this cycle
            # log handshakes
            ready = int(dut.log_ready.value)
            valid = int(dut.log_valid.value)
            for s in range(self.sources):
                if valid >> s & 1:
                    if ready >> s & 1:
                        self.accepted.append((cyc, self.log_cur[s]))
                        self.log_cur[s] = None
                        self.grant_wait[s] = 0
                    elif ready:
                        self.grant_wait[s] += 1
                        assert self.grant_wait[s] < self.sources, "log source starved"
            # responses due this cycle
            if cyc in self.pending:
                self.rsp[self.pending.pop(cyc)] = (int(dut.rsp_err.value), int(dut.rsp_rdata.value))
            self.td_trace.append((cyc, int(dut.td_pulse.value), int(dut.td_pulse_vi.value),
                                  int(dut.td_busy.value), int(dut.td_vi.value),
                                  int(dut.td_pulse_ecc.value)))
            self.cycle += 1
            cyc = self.cycle
            # drive the next cycle
            ctr = 0
            for n in range(NUM_COUNTERS):
                if n not in (ECC_CORRECTED, ECC_UNCORRECTED) and rng.random() < self.ctr_p:
                    ctr |= 1 << n
                    self.events.append((cyc, n, 1))
            dut.ctr.value = ctr
            reports = dict(self.ecc_plan.pop(cyc, {}))
            for src in range(NUM_ECC_SRC):
                if src not in reports and rng.random() < self.ecc_p:
                    reports[src] = (rng.randrange(8), rng.randrange(8), rng.randrange(256),
                                    rng.getrandbits(16), 0)
            dut.ecc.value = pack_ecc(reports)
            corr = sum(r[0] for r in reports.values())
            unc = sum(r[1] for r in reports.values())
            if corr:
                self.events.append((cyc, ECC_CORRECTED, corr))
            if unc:
                self.events.append((cyc, ECC_UNCORRECTED, unc))
            data = int(dut.log_data.value)
            valid = 0
            for s in range(self.sources):
                if self.log_cur[s] is None and self.log_q[s] and rng.random() < 0.7:
                    self.log_cur[s] = self.log_q[s].pop(0)
                if self.log_cur[s] is not None:
                    valid |= 1 << s
                    data &= ~(((1 << REC_W) - 1) << (s * REC_W))
                    data |= self.log_cur[s] << (s * REC_W)
            dut.log_valid.value = valid
            dut.log_data.value = data
            lost = 0
            if self.lost_q:
                lost = self.lost_q.pop(0)
                self.lost_cycles.append((cyc, bin(lost).count("1")))
            dut.log_lost.value = lost
            dut.td_busy_in.value = self.td_busy_plan.pop(cyc, 0)
            if self.bus_q:
                tag, write, region, line, wdata, wstrb = self.bus_q.pop(0)
                dut.rb_valid.value = 1
                dut.rb_write.value = write
                dut.rb_region.value = region
                dut.rb_line.value = line
                dut.rb_wdata.value = wdata
                dut.rb_wstrb.value = wstrb
                self.pending[cyc + 2] = tag
                self.issue_cycle[tag] = cyc
            else:
                dut.rb_valid.value = 0

    def bus(self, tag, write, region, line, wdata=0, wstrb=0):
        self.bus_q.append((tag, write, region, line, wdata, wstrb))

    async def wait_for(self, cond, limit=5000):
        for _ in range(limit):
            if cond():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"condition not met within {limit} cycles")

    def expected_counter(self, index, cycle, clears):
        """Counter value seen by a read issued in a given cycle."""
        start = max([c for c in clears.get(index, []) if c < cycle], default=-1)
        total = sum(a for c, n, a in self.events if n == index and start <= c < cycle)
        return min(total, MAX32)


@cocotb.test(timeout_time=WATCHDOG, timeout_unit="ns")
async def test_counters(dut):
    """Random events on every counter, reads and clears in mid-traffic, saturation."""
    env = Env(dut, 31)
    await env.start()
    env.ctr_p = 0.3
    env.ecc_p = 0.3
    clears = {}
    tag = 0
    reads = []
    for round_ in range(60):
        await env.cycles(env.rng.randrange(1, 8))
        line = env.rng.randrange(5)
        if env.rng.random() < 0.3:
            strb = env.rng.getrandbits(64)
            env.bus(tag, 1, COUNTER, line, env.rng.getrandbits(512), strb)
            reads.append((tag, "clear", line, strb))
        else:
            env.bus(tag, 0, COUNTER, line)
            reads.append((tag, "read", line, 0))
        tag += 1
    await env.wait_for(lambda: len(env.rsp) == tag)
    for tag, kind, line, strb in reads:
        cyc = env.issue_cycle[tag]
        err, data = env.rsp[tag]
        assert err == 0
        if kind == "clear":
            assert data == 0
            for slot in range(8):
                if strb >> (slot * 8) & 0xFF and line * 8 + slot < NUM_COUNTERS:
                    clears.setdefault(line * 8 + slot, []).append(cyc)
            continue
        for slot in range(8):
            index = line * 8 + slot
            got = (data >> (64 * slot)) & (2**64 - 1)
            exp = 0 if index >= NUM_COUNTERS else env.expected_counter(index, cyc, clears)
            assert got == exp, (tag, index, got, exp)
    # Saturation: load counters near the top through the flops
    env.ctr_p = 1.0
    env.ecc_p = 1.0
    near = MAX32 - 20
    dut.u_dut.counter_r.value = sum(near << (32 * n) for n in range(NUM_COUNTERS))
    await env.cycles(40)
    env.ctr_p = 0.0
    env.ecc_p = 0.0
    await env.cycles(4)
    for line in range(5):
        env.bus(1000 + line, 0, COUNTER, line)
    await env.wait_for(lambda: all(1000 + line in env.rsp for line in range(5)))
    for line in range(5):
        data = env.rsp[1000 + line][1]
        for slot in range(8):
            if line * 8 + slot < NUM_COUNTERS:
                assert (data >> (64 * slot)) & (2**64 - 1) == MAX32, (line, slot)
    # A write clears exactly the counters whose bytes it strobes
    env.bus(2000, 1, COUNTER, 1, 0, 0xFF << 16)
    env.bus(2001, 0, COUNTER, 1)
    await env.wait_for(lambda: 2001 in env.rsp)
    data = env.rsp[2001][1]
    assert (data >> 128) & MAX32 == 0
    assert (data >> 64) & MAX32 == MAX32 and (data >> 192) & MAX32 == MAX32


@cocotb.test(timeout_time=WATCHDOG, timeout_unit="ns")
async def test_log_order_and_overflow(dut):
    """Records from all sources in acceptance order, overflow when full, lost pulses counted."""
    env = Env(dut, 32)
    await env.start()
    rng = env.rng
    records = []
    for n in range(40):
        s = rng.randrange(env.sources)
        rec = pack_rec(rng.randrange(1, 9), rng.randrange(256), rng.randrange(65536),
                       rng.getrandbits(32), rng.randrange(256))
        env.log_q[s].append(rec)
        records.append(rec)
    env.lost_q = [0, 0b101, 0, 0b1, 0, 0, 0b10000000, 0b11]
    await env.wait_for(lambda: len(env.accepted) == 40 and not env.lost_q)
    await env.cycles(3)
    stored = [rec for _c, rec in env.accepted[:LOG_DEPTH]]
    assert sorted(rec for _c, rec in env.accepted) == sorted(records)
    lost_pulses = sum(n for _c, n in env.lost_cycles)
    for n in range(LOG_DEPTH + 2):
        env.bus(n, 0, ERRLOG, 0)
    await env.wait_for(lambda: len(env.rsp) == LOG_DEPTH + 2)
    for n in range(LOG_DEPTH + 2):
        err, data = env.rsp[n]
        assert err == 0
        valid = data >> 63 & 1
        overflow = (data >> 128) & MAX32
        assert overflow == 40 - LOG_DEPTH + lost_pulses
        if n < LOG_DEPTH:
            rec = stored[n]
            assert valid == 1
            assert (data >> 48) & 0xFF == rec & 0xFF
            assert (data >> 32) & 0xFFFF == (rec >> 40) & 0xFFFF
            assert (data >> 24) & 0xFF == (rec >> 56) & 0xFF
            assert data & 0xFF == (rec >> 64) & 0xFF
            assert (data >> 64) & MAX32 == (rec >> 8) & MAX32
            assert data & 0x7F00_0000_00FF_FF00 == 0
        else:
            assert data & ((1 << 128) - 1) == 0
    # Pops and pushes together, the log never full, order kept
    base = len(env.accepted)
    for n in range(100):
        env.log_q[rng.randrange(env.sources)].append(pack_rec(1, n, 0, n, 1))
    tag = 100
    popped = []
    while len(popped) < 100:
        env.bus(tag, 0, ERRLOG, 0)
        tag += 1
        await env.cycles(1)
        for t in list(env.rsp):
            if t >= 100:
                data = env.rsp.pop(t)[1]
                if data >> 63 & 1:
                    popped.append((data >> 64) & MAX32)
        assert tag < 2000
    assert popped == [(rec >> 8) & MAX32 for _c, rec in env.accepted[base:]]
    # Overflow saturates
    dut.u_dut.overflow_r.value = MAX32 - 1
    env.lost_q = [0xFF]
    await env.cycles(4)
    env.bus(5000, 0, ERRLOG, 0)
    await env.wait_for(lambda: 5000 in env.rsp)
    assert (env.rsp[5000][1] >> 128) & MAX32 == MAX32


@cocotb.test(timeout_time=WATCHDOG, timeout_unit="ns")
async def test_teardown(dut):
    """TD_START pulse, busy until every busy bit has been low for 4 cycles, then done."""
    env = Env(dut, 33)
    await env.start()
    rng = env.rng
    for trial in range(12):
        vi = rng.randrange(256)
        env.td_trace.clear()
        env.bus(10 * trial, 1, TEARDOWN, 0, vi, 0x01)
        await env.wait_for(lambda: 10 * trial in env.issue_cycle, 10)
        issue = env.issue_cycle[10 * trial]
        pulse = issue + 1
        plan = {}
        if trial % 3:
            # Units raise their bits within 2 cycles of the pulse, for random lengths with gaps
            for src in rng.sample(range(env.td_sources), rng.randrange(1, 4)):
                start = pulse + rng.randrange(1, 3)
                for c in range(start, start + rng.randrange(1, 12)):
                    plan[c] = plan.get(c, 0) | (1 << src)
                if rng.random() < 0.5:
                    again = start + rng.randrange(12, 15)
                    plan[again] = plan.get(again, 0) | (1 << src)
        env.td_busy_plan.update(plan)
        # Expected end: first run of 4 low cycles starting after the pulse
        q = pulse + 1
        while any(plan.get(c, 0) for c in range(q, q + 4)):
            q += 1
        done = q + 4
        await env.wait_for(lambda: env.cycle > done + 3, 200)
        trace = {c: (p, pv, b, bv) for c, p, pv, b, bv, _e in env.td_trace}
        for c in range(issue, done + 2):
            p, pv, b, bv = trace[c]
            assert p == int(c == pulse), (trial, c, pulse, trace[c])
            if c == pulse:
                assert pv == vi
            assert b == int(pulse <= c < done), (trial, c, pulse, done, trace[c])
            if c >= pulse:
                assert bv == vi
        env.bus(10 * trial + 2, 0, TEARDOWN, 0)
        await env.wait_for(lambda: 10 * trial + 2 in env.rsp)
        status = (env.rsp[10 * trial + 2][1] >> 64) & 0xFFFF
        assert status == (vi << 8) | 0b010, hex(status)
    # Status while busy
    env.td_busy_plan.update({env.cycle + k: 1 for k in range(2, 30)})
    env.bus(900, 1, TEARDOWN, 0, 7, 0x01)
    env.bus(901, 0, TEARDOWN, 0)
    await env.wait_for(lambda: 901 in env.rsp)
    assert (env.rsp[901][1] >> 64) & 0xFFFF == (7 << 8) | 0b01
    await env.wait_for(lambda: not int(dut.td_busy.value), 100)


@cocotb.test(timeout_time=WATCHDOG, timeout_unit="ns")
async def test_reset_mid_traffic(dut):
    """Reset with events, records and a teardown in flight, then a clean start."""
    env = Env(dut, 34)
    await env.start()
    env.ctr_p = 0.5
    for n in range(20):
        env.log_q[n % env.sources].append(pack_rec(2, n, 0, n, 3))
    env.bus(0, 1, TEARDOWN, 0, 5, 1)
    env.td_busy_plan.update({env.cycle + k: 3 for k in range(2, 40)})
    await env.cycles(10)
    dut.rst_n.value = 0
    await env.cycles(3)
    assert int(dut.log_ready.value) == 0
    assert int(dut.td_pulse.value) == 0
    env.ctr_p = 0.0
    env.log_q = [[] for _ in range(env.sources)]
    env.log_cur = [None] * env.sources
    env.td_busy_plan.clear()
    dut.log_valid.value = 0
    dut.ctr.value = 0
    dut.rst_n.value = 1
    env.rsp.clear()
    env.bus(100, 0, COUNTER, 0)
    env.bus(101, 0, ERRLOG, 0)
    env.bus(102, 0, TEARDOWN, 0)
    await env.wait_for(lambda: 102 in env.rsp)
    assert env.rsp[100][1] == 0
    assert env.rsp[101][1] == 0
    assert env.rsp[102][1] == 0
    assert not int(dut.td_busy.value)


async def drain_log(env, first_tag):
    """Pop the log until it reads empty, returning (records, last overflow)."""
    records = []
    tag = first_tag
    while True:
        env.bus(tag, 0, ERRLOG, 0)
        await env.wait_for(lambda: tag in env.rsp, 50)
        data = env.rsp.pop(tag)[1]
        tag += 1
        overflow = (data >> 128) & MAX32
        if not data >> 63 & 1:
            return records, overflow, tag
        records.append({
            "kind": data & 0xFF, "vi": (data >> 24) & 0xFF, "node": (data >> 32) & 0xFFFF,
            "code": (data >> 48) & 0xFF, "tag": (data >> 64) & MAX32,
        })


def ecc_record(ram, index, disable_vi):
    return {"kind": LOG_ECC_UNCORR, "vi": index & 0xFF if disable_vi else 0, "node": NODE_ID,
            "code": ST_ECC, "tag": (ram << 16) | index}


@cocotb.test(timeout_time=WATCHDOG, timeout_unit="ns")
async def test_ecc_log(dut):
    """Uncorrectable reports logged with RAM and index, one pending per source, the rest lost."""
    env = Env(dut, 35)
    await env.start()
    rng = env.rng
    # Isolated reports are each logged, in report order
    expected = []
    base = env.cycle + 2
    for n in range(12):
        src = rng.randrange(NUM_ECC_SRC)
        ram, index = rng.randrange(256), rng.randrange(2**16)
        disable = int(n == 5)
        if disable:
            index = 17
        env.ecc_plan[base + 3 * n] = {src: (rng.randrange(8), 1, ram, index, disable)}
        expected.append(ecc_record(ram, index, disable))
    await env.wait_for(lambda: env.cycle > base + 40, 100)
    records, overflow, tag = await drain_log(env, 0)
    assert records == expected
    assert overflow == 0
    # Three errors in one report: one logged, two lost
    env.ecc_plan[env.cycle + 2] = {2: (0, 3, 0x31, 44, 0)}
    await env.cycles(8)
    records, overflow, tag = await drain_log(env, tag)
    assert records == [ecc_record(0x31, 44, 0)]
    assert overflow == 2
    # Two sources in two cycles: the second report of the source not granted first is lost
    start = env.cycle + 2
    env.ecc_plan[start] = {1: (0, 1, 0x10, 1, 0), 4: (0, 1, 0x20, 1, 0)}
    env.ecc_plan[start + 1] = {1: (0, 1, 0x10, 2, 0), 4: (0, 1, 0x20, 2, 0)}
    await env.cycles(10)
    records, overflow, tag = await drain_log(env, tag)
    assert len(records) == 3 and overflow == 3
    for ram in (0x10, 0x20):
        tags = [r["tag"] & 0xFFFF for r in records if r["tag"] >> 16 == ram]
        assert tags in ([1], [1, 2])
    # Busy log: unit sources always valid, ECC reports every few cycles, pops in mid-traffic.
    # Every record and loss is accounted for, and each source's records keep their order.
    accepted_before = len(env.accepted)
    reported = {src: [] for src in range(NUM_ECC_SRC)}
    total_unc = 0
    for n in range(300):
        env.log_q[n % env.sources].append(pack_rec(3, n & 0xFF, 1, n, 2))
    start = env.cycle + 2
    for c in range(start, start + 200):
        plan = {}
        for src in range(NUM_ECC_SRC):
            if rng.random() < 0.15:
                unc = rng.choice((1, 1, 1, 2))
                index = c & 0xFFFF
                plan[src] = (0, unc, 0x30 + src, index, 0)
                reported[src].append(((0x30 + src) << 16) | index)
                total_unc += unc
        env.ecc_plan[c] = plan
    popped = []
    for n in range(260):
        if n % 3 == 0:
            env.bus(tag, 0, ERRLOG, 0)
            tag += 1
        await env.cycles(1)
        for t in list(env.rsp):
            data = env.rsp.pop(t)[1]
            if data >> 63 & 1:
                popped.append(((data >> 64) & MAX32, data & 0xFF))
    while any(env.log_q) or any(c is not None for c in env.log_cur):
        await env.cycles(1)
    await env.cycles(4)
    for t in list(env.rsp):
        data = env.rsp.pop(t)[1]
        if data >> 63 & 1:
            popped.append(((data >> 64) & MAX32, data & 0xFF))
    rest, overflow_end, tag = await drain_log(env, tag)
    popped += [(r["tag"], r["kind"]) for r in rest]
    unit_in = len(env.accepted) - accepted_before
    ecc_popped = [t for t, kind in popped if kind == LOG_ECC_UNCORR]
    assert len(popped) + (overflow_end - overflow) == unit_in + total_unc
    for src in range(NUM_ECC_SRC):
        mine = [t for t in ecc_popped if t >> 16 == 0x30 + src]
        it = iter(reported[src])
        assert all(t in it for t in mine), src
        assert mine, src


def pulses(env, since):
    return [(c, pv, e) for c, p, pv, _b, _bv, e in env.td_trace if p and c >= since]


@cocotb.test(timeout_time=WATCHDOG, timeout_unit="ns")
async def test_ecc_teardown(dut):
    """Reports with disable_vi queue one teardown per VI, started like TD_START with ecc set."""
    env = Env(dut, 36)
    await env.start()
    # One report on an idle block: pulse in the fourth cycle after it
    t = env.cycle + 2
    env.ecc_plan[t] = {6: (0, 1, 0x30, 9, 1)}
    await env.wait_for(lambda: env.cycle > t + 20, 40)
    assert pulses(env, t) == [(t + 4, 9, 1)]
    env.bus(1, 0, TEARDOWN, 0)
    await env.wait_for(lambda: 1 in env.rsp)
    assert (env.rsp[1][1] >> 64) & 0xFFFF == (9 << 8) | 0b110
    await drain_log(env, 2)

    # Duplicates in one cycle, while queued and while being torn down: one teardown
    t = env.cycle + 2
    env.ecc_plan[t] = {1: (0, 1, 0x08, 4, 1), 3: (0, 1, 0x18, 4, 1), 5: (0, 1, 0x28, 4, 1)}
    env.ecc_plan[t + 2] = {0: (0, 1, 0x01, 4, 1)}
    env.td_busy_plan.update({t + 6 + k: 1 << 3 for k in range(20)})
    env.ecc_plan[t + 10] = {2: (0, 1, 0x15, 4, 1)}
    await env.wait_for(lambda: env.cycle > t + 60, 80)
    assert pulses(env, t) == [(t + 4, 4, 1)]
    await drain_log(env, 10)

    # Requests wait behind a host teardown and are each issued once, with ecc set
    t = env.cycle + 2
    env.bus(20, 1, TEARDOWN, 0, 1, 0x01)
    await env.wait_for(lambda: 20 in env.issue_cycle, 10)
    issue = env.issue_cycle[20]
    env.td_busy_plan.update({issue + 2 + k: 1 for k in range(30)})
    wanted = [3, 7, 8, 20, 31, 3, 1]
    for n, vi in enumerate(wanted):
        env.ecc_plan[issue + 3 + 2 * n] = {n % NUM_ECC_SRC: (0, 1, 0x29, vi, 1)}
    await env.wait_for(lambda: env.cycle > issue + 150, 200)
    seen = pulses(env, issue)
    assert seen[0] == (issue + 1, 1, 0)
    assert sorted(vi for _c, vi, _e in seen[1:]) == [3, 7, 8, 20, 31]
    assert all(e == 1 for _c, _vi, e in seen[1:])
    trace = {c: b for c, _p, _pv, b, _bv, _e in env.td_trace}
    for c, _vi, _e in seen:
        assert not trace[c - 1], c
    await drain_log(env, 30)

    # A host start for a VI whose request is queued takes the request and its ecc flag
    t = env.cycle + 2
    env.ecc_plan[t] = {4: (0, 1, 0x20, 12, 1)}
    await env.wait_for(lambda: env.cycle >= t, 10)
    env.bus(40, 1, TEARDOWN, 0, 12, 0x01)
    await env.wait_for(lambda: 40 in env.issue_cycle, 10)
    issue = env.issue_cycle[40]
    assert issue <= t + 3
    await env.wait_for(lambda: env.cycle > t + 40, 60)
    assert pulses(env, t) == [(issue + 1, 12, 1)]
    await drain_log(env, 50)

    # A host start that meets a busy ECC teardown waits and follows it with ecc clear
    t = env.cycle + 2
    env.ecc_plan[t] = {0: (0, 1, 0x01, 22, 1)}
    env.td_busy_plan.update({t + 6 + k: 1 << 9 for k in range(10)})
    await env.wait_for(lambda: env.cycle >= t + 4, 10)
    env.bus(60, 1, TEARDOWN, 0, 23, 0x01)
    await env.wait_for(lambda: env.cycle > t + 60, 80)
    seen = pulses(env, t)
    trace = {c: b for c, _p, _pv, b, _bv, _e in env.td_trace}
    assert seen[0] == (t + 4, 22, 1)
    assert len(seen) == 2 and seen[1][1:] == (23, 0)
    first_idle = min(c for c in trace if c > t + 4 and not trace[c])
    assert seen[1][0] == first_idle + 1
    env.bus(61, 0, TEARDOWN, 0)
    await env.wait_for(lambda: 61 in env.rsp)
    assert (env.rsp[61][1] >> 64) & 0xFFFF == (23 << 8) | 0b010
    await drain_log(env, 70)

    # A teardown request without an error count asks for a teardown and logs nothing
    t = env.cycle + 2
    env.ecc_plan[t] = {6: (0, 0, 0x30, 14, 1)}
    await env.wait_for(lambda: env.cycle > t + 30, 40)
    assert pulses(env, t) == [(t + 4, 14, 1)]
    records, _overflow, _tag = await drain_log(env, 80)
    assert records == []
