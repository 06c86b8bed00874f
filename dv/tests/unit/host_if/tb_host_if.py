"""cocotb tests of kh_host_if against the host window model."""

import random
from collections import Counter, deque
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import RisingEdge

from host_model import (CONTEXT, COMMAND, CQ, DOORBELL, ERRLOG, COUNTER, GLOBAL, MBX, PAYLOAD,
                        STATUS, TEARDOWN, HostModel, beat_addresses, unpack_cfg)

OKAY, SLVERR = 0, 2
USER_PAGE = 0x1000
PRIV = 1
CTX = 0x100000
GLB = 0x108000
TDB = 0x109000
LOGB = 0x10A000
CTRB = 0x10B000
TD_BUSY_CYCLES = 12
CLOCK_NS = 2.5
WATCHDOG_CYCLES = 60000  # every test fails on this cycle count, never on wall-clock
RING_BAD = 0xFFFFFFFF  # owner refuses a ring write of this value (reason 9)


class Timeout(Exception):
    pass


class Env:
    """Clock, raw AXI driver, register bus owner model and monitors."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_vi = int(dut.NUM_VI.value)
        self.model = HostModel(self.num_vi, int(dut.NUM_TRACK.value), int(dut.NUM_PATH.value),
                               int(dut.NUM_DEDUP.value))
        self.cycle = 0
        self.stall = 0.0
        self.bready_p = 1.0
        self.rready_p = 1.0
        self.log_ready_p = 1.0
        self.ongoing = set()
        self.rings = {}
        self.clear_run()

    def clear_run(self):
        self.aw_q = deque()
        self.w_q = deque()
        self.ar_q = deque()
        self.aw_cur = None
        self.w_cur = None
        self.ar_cur = None
        self.b_got = []
        self.r_got = []
        self.bus = []
        self.w_accept = []
        self.slverr_pulses = 0
        self.logs = []
        self.log_lost = 0
        self.rsp_next = (0, 0)
        self.td_count = 0
        self.td_pulses = []
        self.external_td = None
        self.first_cycle_ar = None
        self.first_cycle_aw = None
        self.reset_seen_ready = False
        self.armed = False
        self.release_cycle = None
        self.raw = True
        self.ecc_reports = []  # (cycle, corrected, uncorrected, ram, index, disable_vi)

    def release_with_access(self):
        """Leave reset with the queued AW and AR already valid in the first cycle."""
        self.armed = True
        self.release_cycle = None
        self.drive()
        self.dut.rst_n.value = 1

    async def start(self):
        # The first clock edge comes before scheduled writes, so reset is written at once
        self.dut.rst_n.value = Immediate(0)
        cocotb.start_soon(Clock(self.dut.clk, 2.5, unit="ns").start())
        for name in ("s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid", "s_axi_bready",
                     "s_axi_rready", "rsp_err", "rsp_rdata", "td_busy", "td_busy_vi",
                     "path_status", "mbx_quiet", "td_valid", "td_vi", "log_ready",
                     "s_axi_wlast", "s_axi_awid", "s_axi_arid"):
            getattr(self.dut, name).value = 0
        self.dut.rst_n.value = 0
        cocotb.start_soon(self.loop())
        await self.cycles(4)
        self.dut.rst_n.value = 1

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def reset(self, n=4):
        self.dut.rst_n.value = 0
        self.in_reset = True
        await self.cycles(n)
        self.model.reset()
        self.clear_run()
        self.td_count = 0
        self.dut.td_busy.value = 0
        self.dut.rst_n.value = 1

    # PER-CYCLE LOOP
    async def loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            in_reset = not int(dut.rst_n.value)
            if in_reset:
                for name in ("s_axi_awready", "s_axi_wready", "s_axi_arready", "s_axi_bvalid",
                             "s_axi_rvalid", "rb_valid", "log_valid"):
                    if int(getattr(dut, name).value):
                        self.reset_seen_ready = True
                if not self.armed:
                    dut.s_axi_awvalid.value = 0
                    dut.s_axi_wvalid.value = 0
                    dut.s_axi_arvalid.value = 0
                    self.aw_cur = self.w_cur = self.ar_cur = None
                continue
            if self.armed or self.release_cycle is None:
                self.release_cycle = self.cycle  # edge that ends the first cycle out of reset
            self.armed = False
            self.sample()
            if self.raw:
                self.drive()

    def sample(self):
        dut = self.dut
        if self.aw_cur is not None and int(dut.s_axi_awready.value):
            if self.first_cycle_aw is None:
                self.first_cycle_aw = self.cycle
            self.aw_cur = None
        if self.ar_cur is not None and int(dut.s_axi_arready.value):
            if self.first_cycle_ar is None:
                self.first_cycle_ar = self.cycle
            self.ar_cur = None
        if self.w_cur is not None and int(dut.s_axi_wready.value):
            self.w_accept.append(self.cycle)
            self.w_cur = None
        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            self.b_got.append((int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value)))
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            self.r_got.append((int(dut.s_axi_rid.value), int(dut.s_axi_rdata.value),
                               int(dut.s_axi_rresp.value), int(dut.s_axi_rlast.value)))
        if int(dut.ctr.value) & 1:
            self.slverr_pulses += 1
        if int(dut.ctr.value) >> 1:
            raise AssertionError("kh_host_if pulsed a counter it does not own")
        if int(dut.log_valid.value) and int(dut.log_ready.value):
            rec = int(dut.log_rec.value)
            self.logs.append(((rec >> 64) & 0xFF, (rec >> 56) & 0xFF, (rec >> 40) & 0xFFFF,
                              (rec >> 8) & 0xFFFFFFFF, rec & 0xFF))
        if int(dut.log_lost.value):
            self.log_lost += 1
        ecc = int(dut.ecc.value)
        if ecc:
            self.ecc_reports.append((self.cycle, ecc >> 28 & 7, ecc >> 25 & 7, ecc >> 17 & 0xFF,
                                     ecc >> 1 & 0xFFFF, ecc & 1))
        # Register bus owners answer two cycles after the request
        err, data = self.rsp_next
        dut.rsp_err.value = err
        dut.rsp_rdata.value = data
        self.rsp_next = (0, 0)
        if int(dut.rb_valid.value):
            req = dict(cycle=self.cycle, write=int(dut.rb_write.value),
                       priv=int(dut.rb_priv.value), region=int(dut.rb_region.value),
                       vi=int(dut.rb_vi.value), chan=int(dut.rb_chan.value),
                       line=int(dut.rb_line.value), wdata=int(dut.rb_wdata.value),
                       wstrb=int(dut.rb_wstrb.value))
            self.bus.append(req)
            self.rsp_next = self.owner(req)
        # Teardown control model
        dut.td_valid.value = 0
        if self.external_td is not None:
            dut.td_valid.value = 1
            dut.td_vi.value = self.external_td
            self.external_td = None
        if self.td_count:
            self.td_count -= 1
            if self.td_count == 0:
                dut.td_busy.value = 0
                self.model.td_busy = False

    def owner(self, req):
        """Answer of the other register bus owners."""
        region, vi, chan = req["region"], req["vi"], req["chan"]
        if region in (PAYLOAD, COMMAND):
            if req["write"] and (vi, chan) in self.ongoing:
                return 1, 0
            return 0, 0
        if region == STATUS:
            return 0, 0x1000 + vi * 4 + chan
        if region in (DOORBELL, MBX, CQ):
            key = (vi, region)
            old = self.rings.get(key, 0)
            if req["write"]:
                if req["wstrb"] & 0xF == 0xF and req["wdata"] & 0xFFFFFFFF == RING_BAD:
                    return 1, 0
                new = old
                for b in range(64):
                    if req["wstrb"] >> b & 1:
                        new = (new & ~(0xFF << (8 * b))) | (req["wdata"] & (0xFF << (8 * b)))
                self.rings[key] = new
                return 0, 0
            return 0, old
        if region == TEARDOWN:
            if req["write"] and req["wstrb"] & 1:
                self.dut.td_valid.value = 1
                self.dut.td_vi.value = req["wdata"] & 0xFF
                self.dut.td_busy.value = 1
                self.dut.td_busy_vi.value = req["wdata"] & 0xFF
                self.td_pulses.append(req["wdata"] & 0xFF)
                self.td_count = TD_BUSY_CYCLES
                return 0, 0
            return 0, 0x5A
        if region in (ERRLOG, COUNTER):
            return 0, 0 if req["write"] else 0xE000 + region * 64 + req["line"]
        return 0, 0

    def drive(self):
        dut = self.dut
        rng = self.rng
        if self.aw_cur is None and self.aw_q and rng.random() >= self.stall:
            self.aw_cur = self.aw_q.popleft()
            ident, addr, length, size, burst, prot = self.aw_cur
            dut.s_axi_awid.value = ident
            dut.s_axi_awaddr.value = addr
            dut.s_axi_awlen.value = length
            dut.s_axi_awsize.value = size
            dut.s_axi_awburst.value = burst
            dut.s_axi_awprot.value = prot
        dut.s_axi_awvalid.value = int(self.aw_cur is not None)
        if self.w_cur is None and self.w_q and rng.random() >= self.stall:
            self.w_cur = self.w_q.popleft()
            data, strb, last = self.w_cur
            dut.s_axi_wdata.value = data
            dut.s_axi_wstrb.value = strb
            dut.s_axi_wlast.value = last
        dut.s_axi_wvalid.value = int(self.w_cur is not None)
        if self.ar_cur is None and self.ar_q and rng.random() >= self.stall:
            self.ar_cur = self.ar_q.popleft()
            ident, addr, length, size, burst, prot = self.ar_cur
            dut.s_axi_arid.value = ident
            dut.s_axi_araddr.value = addr
            dut.s_axi_arlen.value = length
            dut.s_axi_arsize.value = size
            dut.s_axi_arburst.value = burst
            dut.s_axi_arprot.value = prot
        dut.s_axi_arvalid.value = int(self.ar_cur is not None)
        dut.s_axi_bready.value = int(rng.random() < self.bready_p)
        dut.s_axi_rready.value = int(rng.random() < self.rready_p)
        dut.log_ready.value = int(rng.random() < self.log_ready_p)

    # TRANSACTIONS
    def write(self, addr, beats, ident=0, size=6, burst=1, prot=PRIV):
        """Queue a write burst of (data, strb) beats."""
        self.aw_q.append((ident, addr, len(beats) - 1, size, burst, prot))
        for n, (data, strb) in enumerate(beats):
            self.w_q.append((data, strb, int(n == len(beats) - 1)))

    def read(self, addr, length=0, ident=0, size=6, burst=1, prot=PRIV):
        self.ar_q.append((ident, addr, length, size, burst, prot))

    async def wait_for(self, cond, limit=5000):
        for _ in range(limit):
            if cond():
                return
            await RisingEdge(self.dut.clk)
        raise Timeout(f"condition not met within {limit} cycles")

    async def write_sync(self, addr, beats, **kw):
        n = len(self.b_got)
        self.write(addr, beats, **kw)
        await self.wait_for(lambda: len(self.b_got) > n)
        return self.b_got[n][1]

    async def read_sync(self, addr, length=0, **kw):
        n = len(self.r_got)
        self.read(addr, length, **kw)
        await self.wait_for(lambda: len(self.r_got) > n + length)
        return [(d, r) for _i, d, r, _l in self.r_got[n:n + length + 1]]

    async def drain(self, limit=20000):
        await self.wait_for(lambda: not (self.aw_q or self.w_q or self.ar_q or self.aw_cur
                                         or self.w_cur or self.ar_cur), limit)
        await self.cycles(30)


def word(value, index):
    return value << (64 * index)


def strb_bytes(lo, hi):
    return ((1 << (hi - lo + 1)) - 1) << lo


async def setup(dut, seed):
    env = Env(dut, seed)
    await env.start()
    return env


async def enable_vi(env, vi, pdid=0x100, asid=0x200):
    data = 1 | (pdid << 16) | (asid << 32)
    resp = await env.write_sync(CTX + vi * 64, [(data, 0xFF)])
    assert resp == OKAY
    env.model.commit(CONTEXT, vi, 0, 0xFF, data)


def check_refusals(env, expected_codes):
    """Counter pulses and log records for the refused beats.

    Read and write beats interleave in the unit, so the records are compared as a multiset."""
    assert env.slverr_pulses == len(expected_codes), (env.slverr_pulses, expected_codes)
    got = Counter((kind, vi, tag, code) for kind, vi, node, tag, code in env.logs if node == 0)
    assert len(env.logs) == sum(got.values()), "log record with a node field"
    assert sum(got.values()) + env.log_lost == len(expected_codes)
    extra = got - Counter(expected_codes)
    assert not extra, f"unexpected log records {extra}"


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_reset_and_first_cycle(dut):
    """Ready outputs low in reset, an AR and an AW taken in the first cycle after it."""
    env = Env(dut, 11)
    # The first clock edge comes before scheduled writes, so reset is written at once
    dut.rst_n.value = Immediate(0)
    cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
    dut.rst_n.value = 0
    cocotb.start_soon(env.loop())
    for name in ("rsp_err", "rsp_rdata", "td_busy", "td_busy_vi", "path_status", "mbx_quiet",
                 "td_valid", "td_vi", "log_ready"):
        getattr(dut, name).value = 0
    await env.cycles(3)
    env.read(GLB + 0x40)
    env.write(GLB, [(word(0x1234, 0), 0x3)])
    await env.cycles(3)
    assert not env.reset_seen_ready
    env.release_with_access()
    await env.wait_for(lambda: len(env.r_got) == 1 and len(env.b_got) == 1, 200)
    release = env.release_cycle
    assert env.first_cycle_ar == release, (env.first_cycle_ar, release)
    assert env.first_cycle_aw == release, (env.first_cycle_aw, release)
    data = env.r_got[0][1]
    assert (data >> (64 * 7)) & ((1 << 64) - 1) == env.model.build
    assert env.b_got[0] == (0, OKAY)
    cfg = unpack_cfg(int(dut.cfg.value))
    env.model.commit(GLOBAL, 0, 0, 0x3, 0x1234)
    assert cfg == env.model.cfg(), cfg


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_access_rules(dut):
    """Every refusal reason, with its counter pulse, log record and absence from the bus."""
    env = await setup(dut, 12)
    env.log_ready_p = 1.0
    await enable_vi(env, 1)
    await enable_vi(env, 2)
    env.slverr_pulses = 0
    env.ongoing.add((2, 1))
    expected = []
    user = 0

    async def expect_write(addr, beats, resp, code=None, prot=PRIV):
        nbus = len(env.bus)
        got = await env.write_sync(addr, beats, prot=prot)
        assert got == resp, (hex(addr), got, resp)
        if code is not None:
            reason, _region, vi, _chan, _line = env.model.decode(addr, prot & 1, True,
                                                                 beats[0][1], beats[0][0])
            expected.append((1, vi, addr & 0x1FFFFF, code))
            if code not in (5, 9):
                assert len(env.bus) == nbus, f"refused beat {hex(addr)} reached the bus"

    async def expect_read(addr, resp, code=None, prot=PRIV):
        got = await env.read_sync(addr, prot=prot)
        assert got[0][1] == resp, (hex(addr), got, resp)
        if resp == SLVERR:
            assert got[0][0] == 0
        if code is not None:
            _r, _region, vi, _c, _l = env.model.decode(addr, prot & 1, False)
            expected.append((1, vi, addr & 0x1FFFFF, code))

    # 1 user access to the privileged area
    await expect_read(GLB, SLVERR, 1, prot=user)
    await expect_write(CTX + 3 * 64, [(0, 0xFF)], SLVERR, 1, prot=user)
    # 2 user access to a disabled VI or one past NUM_VI
    await expect_read(5 * USER_PAGE + 0x400, SLVERR, 2, prot=user)
    await expect_write(env.num_vi * USER_PAGE, [(0, 0xFF)], SLVERR, 2, prot=user)
    await expect_read(1 * USER_PAGE + 0x400, OKAY, prot=user)
    # 3 lines without a register
    await expect_read(1 * USER_PAGE + 0x0C0, SLVERR, 3, prot=user)
    await expect_read(1 * USER_PAGE + 0x4C0, SLVERR, 3)
    await expect_read(env.num_vi * USER_PAGE + 0x400, SLVERR, 3)
    await expect_read(CTX + env.num_vi * 64, SLVERR, 3)
    await expect_read(GLB + 3 * 64, SLVERR, 3)
    await expect_read(TDB + 64, SLVERR, 3)
    await expect_read(LOGB + 64, SLVERR, 3)
    await expect_read(CTRB + 6 * 64, SLVERR, 3)
    await expect_read(CTRB + 5 * 64, OKAY)
    await expect_read(0x10C000, SLVERR, 3)
    await expect_read(0x104000, SLVERR, 3)
    # 4 writes to read-only lines
    await expect_write(1 * USER_PAGE + 0x180, [(1, 0xFF)], SLVERR, 4, prot=user)
    await expect_write(LOGB, [(1, 0xFF)], SLVERR, 4)
    # 5 payload or command write to an ONGOING channel, from the owner
    await expect_write(2 * USER_PAGE + 0x100, [(7, 0xFF)], SLVERR, 5, prot=user)
    await expect_write(2 * USER_PAGE + 0x000, [(7, 0xFF)], OKAY, prot=user)
    # 6 context write while enabled
    await expect_write(CTX + 1 * 64, [(0, 0xFF00)], SLVERR, 6)
    # 7 TD_START for a disabled VI
    await expect_write(TDB, [(9, 0x1)], SLVERR, 7)
    # 8 CH_LAUNCH without all of bytes 0x48 to 0x4B
    await expect_write(1 * USER_PAGE + 0x40, [(0, 0x0700)], SLVERR, 8, prot=user)
    await expect_write(1 * USER_PAGE + 0x40, [(0, 0xF000)], SLVERR, 8, prot=user)
    await expect_write(1 * USER_PAGE + 0x40, [(0, 0x0F00)], OKAY, prot=user)
    await expect_write(1 * USER_PAGE + 0x40, [(0, 0x00FF)], OKAY, prot=user)
    # 9 ring pointer out of range, from the owner
    await expect_write(1 * USER_PAGE + 0x440, [(RING_BAD, 0xF)], SLVERR, 9, prot=user)
    await expect_write(1 * USER_PAGE + 0x440, [(3, 0xF)], OKAY, prot=user)
    # A burst with one refused beat: the rest take effect, B is SLVERR
    nbus = len(env.bus)
    beats = [(0x11, 0xFF), (0x22, 0xFF), (RING_BAD, 0xF), (0x44, 0xFF)]
    got = await env.write_sync(1 * USER_PAGE + 0x400, beats, burst=0, prot=user)
    assert got == SLVERR
    expected.append((1, 1, USER_PAGE + 0x400, 9))
    assert len(env.bus) == nbus + 4
    assert env.rings[(1, DOORBELL)] & 0xFF == 0x44
    await env.cycles(20)
    check_refusals(env, expected)


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_context_and_teardown(dut):
    """Context line read-back, enable, the locks of rules 6 and 7, teardown disabling a VI."""
    env = await setup(dut, 13)
    vi = 3
    lines = [0xABCD_1234_5678_FFFF, 0xFFFF_FFFF_FFFF_FFFF, 0xFFFF_FFFF, 0x1234_5678_9ABC_DEF0,
             0x0000_8765_4321_0FFF]
    data = sum(word(v & ~1, i) for i, v in enumerate(lines))
    strb = 0xFF_FFFE_FFFF  # byte 16 left out
    assert await env.write_sync(CTX + vi * 64, [(data, strb)]) == OKAY
    env.model.commit(CONTEXT, vi, 0, strb, data)
    got = (await env.read_sync(CTX + vi * 64))[0]
    assert got == (env.model.read_own(CONTEXT, vi, 0), OKAY), hex(got[0])
    # Narrow write of ENABLE alone, the rest kept
    assert await env.write_sync(CTX + vi * 64, [(1, 1)], size=0) == OKAY
    env.model.commit(CONTEXT, vi, 0, 1, 1)
    got = (await env.read_sync(CTX + vi * 64))[0]
    assert got == (env.model.read_own(CONTEXT, vi, 0), OKAY)
    assert got[0] & 1
    # The enabling write must not be followed by an accepted context write in the next beat
    env.write(CTX + 7 * 64, [(1, 1)])
    env.write(CTX + 7 * 64, [(0x10000, 0x4)])
    await env.drain()
    assert env.b_got[-2:] == [(0, OKAY), (0, SLVERR)]
    env.model.commit(CONTEXT, 7, 0, 1, 1)
    # User access now allowed, and a teardown followed at once by a second one
    assert (await env.read_sync(vi * USER_PAGE + 0x400, prot=0))[0][1] == OKAY
    env.write(TDB, [(vi, 1)])
    env.write(TDB, [(7, 1)])
    env.write(CTX + vi * 64, [(0, 0x2)])
    env.read(vi * USER_PAGE + 0x400, prot=0)
    await env.drain()
    assert env.b_got[-3:] == [(0, OKAY), (0, SLVERR), (0, SLVERR)], env.b_got[-3:]
    assert env.r_got[-1][2] == SLVERR
    assert env.td_pulses == [vi]
    await env.cycles(TD_BUSY_CYCLES + 5)
    env.model.enabled.discard(vi)
    # After the teardown the context line can be written again, VI 7 can be torn down
    assert await env.write_sync(CTX + vi * 64, [(0x10000, 0x4)]) == OKAY
    assert await env.write_sync(TDB, [(vi, 1)]) == SLVERR
    assert await env.write_sync(TDB, [(7, 1)]) == OKAY
    # An external teardown pulse also disables
    await env.cycles(TD_BUSY_CYCLES + 5)
    await enable_vi(env, 9)
    env.external_td = 9
    await env.cycles(3)
    assert (await env.read_sync(9 * USER_PAGE + 0x400, prot=0))[0][1] == SLVERR


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_global_registers(dut):
    """Every writable global register with partial strobes, read-back and o_cfg."""
    env = await setup(dut, 14)
    assert unpack_cfg(int(dut.cfg.value)) == env.model.cfg()
    dut.path_status.value = 0x5
    dut.mbx_quiet.value = 1
    rng = env.rng
    for _ in range(30):
        line = rng.randrange(3)
        data = rng.getrandbits(512)
        strb = rng.getrandbits(64) & rng.getrandbits(64)
        assert await env.write_sync(GLB + line * 64, [(data, strb)]) == OKAY
        env.model.commit(GLOBAL, 0, line, strb, data)
        assert unpack_cfg(int(dut.cfg.value)) == env.model.cfg()
    for line in range(3):
        t0 = int(dut.time_now.value)
        data, resp = (await env.read_sync(GLB + line * 64))[0]
        assert resp == OKAY
        exp = env.model.read_own(GLOBAL, 0, line, path_status=0x5, status=1)
        if line == 2:
            t = data & 0xFFFFFFFF
            assert t0 < t < t0 + 10, (t0, t)
            data &= ~0xFFFFFFFF
        assert data == exp, (line, hex(data), hex(exp))
    # Read-only words ignore writes
    assert await env.write_sync(GLB + 64, [(word(0xFFFF, 5) | word(0xFF, 6) | word(0xFF, 7),
                                            0xFFFFFF00)]) == OKAY
    data, _ = (await env.read_sync(GLB + 64))[0]
    assert (data >> (64 * 7)) & ((1 << 64) - 1) == env.model.build


# Software rules of the Global registers section, for the longest memory
# time that the OP_DEADLINE paragraph names and both builds' NUM_TRACK
RULE_MEMORY = 3000
BUILD_NUM_TRACK = {"large": 1024, "small": 128}
RULE_FIELDS = {  # offset, width
    "TIMEOUT": (0x010, 24),
    "BACKOFF_BASE": (0x018, 24),
    "BACKOFF_MAX": (0x020, 4),
    "RETRY_LIMIT": (0x028, 4),
    "LIFETIME": (0x030, 32),
    "FABRIC_LAT": (0x038, 24),
    "RX_HOLD": (0x040, 24),
    "READ_TIMEOUT": (0x048, 32),
    "DRAIN": (0x088, 24),
    "OP_DEADLINE": (0x090, 31),
}


def op_deadline_floor(reg, num_track, memory):
    """Right side of the OP_DEADLINE inequality, kept exact."""
    t, b, d = reg["TIMEOUT"], reg["BACKOFF_BASE"], Fraction(reg["DRAIN"])
    r, x = reg["RETRY_LIMIT"], reg["BACKOFF_MAX"]
    attempt = (t + d / 2 + (r + 1) * b * 2 ** x + 32 * num_track
               + Fraction(num_track, 8) * (d / 2 + memory))
    return reg["READ_TIMEOUT"] + memory + 2 * d + min(t, b) + 4096 + 4 * num_track + r * attempt


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_reset_values_keep_rules(dut):
    """Global registers read after reset keep every software rule together."""
    env = await setup(dut, 16)
    lines = []
    for line in range(3):
        data, resp = (await env.read_sync(GLB + line * 64))[0]
        assert resp == OKAY
        lines.append(data)
    window = sum(data << (512 * line) for line, data in enumerate(lines))
    reg = {name: (window >> (8 * offset)) & ((1 << width) - 1)
           for name, (offset, width) in RULE_FIELDS.items()}
    lifetime, fabric, hold, drain = reg["LIFETIME"], reg["FABRIC_LAT"], reg["RX_HOLD"], reg["DRAIN"]

    broken = []
    if not lifetime > fabric + hold:
        broken.append(f"L {lifetime} <= W + H {fabric + hold}")
    if not drain > 2 * (fabric + hold + RULE_MEMORY):
        broken.append(f"D {drain} <= 2 * (W + H + M) {2 * (fabric + hold + RULE_MEMORY)}")
    for build, num_track in BUILD_NUM_TRACK.items():
        for name in ("TIMEOUT", "BACKOFF_BASE"):
            if reg[name] < 2 * num_track:
                broken.append(f"{build}: {name} {reg[name]} < 2 * NUM_TRACK {2 * num_track}")
        floor = op_deadline_floor(reg, num_track, RULE_MEMORY)
        if not reg["OP_DEADLINE"] > floor:
            broken.append(f"{build}: OP_DEADLINE {reg['OP_DEADLINE']} <= {float(floor):.0f}")
    assert not broken, f"reset values {reg} break: " + ", ".join(broken)


async def random_traffic(env, count, check=True):
    """Random bursts on partitioned state, so read data does not depend on the interleaving."""
    rng = env.rng
    model = env.model
    num_vi = env.num_vi
    write_vis = [1, 2, 3]
    read_vis = [4, 5]
    for vi in write_vis + read_vis:
        await enable_vi(env, vi)
    for vi in read_vis:
        for off in (0x400, 0x440, 0x480):
            assert await env.write_sync(vi * USER_PAGE + off, [(rng.getrandbits(512), -1 & (2**64 - 1))]) == OKAY
    env.slverr_pulses = 0
    env.logs.clear()
    env.log_lost = 0
    exp_b = []
    bursts = []
    r_addrs = []
    exp_r = []
    exp_bus_w = []
    exp_codes = []
    nbus = len(env.bus)
    nb = len(env.b_got)
    nr = len(env.r_got)
    for n in range(count):
        ident = rng.randrange(256)
        size = rng.choice([6, 6, 6, 5, 3, 2, 0])
        burst = rng.choice([0, 1, 1, 2])
        length = rng.choice([0, 0, 1, 3, 7, 15]) if burst == 2 else rng.choice([0, 0, 1, 2, 5, 16])
        if burst == 2 and length == 0:
            length = 1
        prot = rng.choice([0, 1, 1])
        if rng.random() < 0.5:
            vi = rng.choice(write_vis + [7, num_vi + 1])
            off = rng.choice([0x000, 0x040, 0x100, 0x1C0, 0x400, 0x440, 0x480, 0x300, 0x4C0])
            addr = vi * USER_PAGE + off
            if rng.random() < 0.2:
                addr = rng.choice([GLB + 0x400, LOGB, CTX + 40 * 64, CTX + 20 * 64, 0x10F000])
                if addr < GLB:
                    burst = 0  # context lines read elsewhere in this run stay untouched
            addr += rng.randrange(64) & ~((1 << size) - 1)
            beats = []
            for a in beat_addresses(addr, length, size, burst):
                data = rng.getrandbits(512)
                if rng.random() < 0.1:
                    data = (data & ~0xFFFFFFFF) | RING_BAD
                if 0x100000 <= a & 0x1FFFFF < 0x104000:
                    data &= ~1  # never ENABLE, so the set of enabled VIs stays fixed
                lanes = ((1 << (1 << size)) - 1) << (a & 63 & ~((1 << size) - 1))
                strb = lanes & rng.choice([2**64 - 1, rng.getrandbits(64)])
                if rng.random() < 0.1:
                    strb |= 0xF
                beats.append((data, strb))
            env.write(addr, beats, ident=ident, size=size, burst=burst, prot=prot)
            bad = False
            for a, (data, strb) in zip(beat_addresses(addr, length, size, burst), beats):
                reason, region, bvi, chan, line = model.decode(a, prot, True, strb, data)
                if reason == 0 and region in (DOORBELL, MBX, CQ) and strb & 0xF == 0xF \
                        and data & 0xFFFFFFFF == RING_BAD:
                    reason = 9
                if reason == 0:
                    exp_bus_w.append((region, bvi, chan, line, data, strb))
                    if region == CONTEXT:
                        model.commit(CONTEXT, bvi, line, strb & ~1, data)
                    elif region == GLOBAL:
                        model.commit(GLOBAL, bvi, line, strb, data)
                if reason == 9:
                    exp_bus_w.append((region, bvi, chan, line, data, strb))
                if reason:
                    bad = True
                    exp_codes.append((1, bvi, a & 0x1FFFFF, reason))
            exp_b.append((ident, SLVERR if bad else OKAY))
            bursts.append((hex(addr), length, size, burst, prot, [hex(s) for _d, s in beats]))
        else:
            vi = rng.choice(read_vis + [6, num_vi + 2])
            off = rng.choice([0x080, 0x180, 0x400, 0x440, 0x480, 0x000, 0x0C0])
            addr = vi * USER_PAGE + off
            if rng.random() < 0.3:
                addr = rng.choice([CTX + 4 * 64, CTX + 9 * 64, GLB, GLB + 0x40, LOGB, CTRB + 0x80,
                                   CTRB + 0x140, TDB])
                if addr < GLB:
                    burst = 0
            addr += rng.randrange(64) & ~((1 << size) - 1)
            env.read(addr, length, ident=ident, size=size, burst=burst, prot=prot)
            addrs = beat_addresses(addr, length, size, burst)
            for k, a in enumerate(addrs):
                reason, region, bvi, chan, line = model.decode(a, prot, False)
                if reason:
                    exp_codes.append((1, bvi, a & 0x1FFFFF, reason))
                    exp_r.append((ident, 0, SLVERR, int(k == length)))
                    r_addrs.append((hex(a), region, bvi, line))
                    continue
                if region in (CONTEXT, GLOBAL):
                    value = model.read_own(region, bvi, line)
                elif region == STATUS:
                    value = 0x1000 + bvi * 4 + chan
                elif region in (DOORBELL, MBX, CQ):
                    value = env.rings.get((bvi, region), 0)
                elif region in (ERRLOG, COUNTER):
                    value = 0xE000 + region * 64 + line
                elif region == TEARDOWN:
                    value = 0x5A
                else:
                    value = 0
                if region == GLOBAL and line == 2:
                    value = ("time", value)
                exp_r.append((ident, value, OKAY, int(k == length)))
                r_addrs.append((hex(a), region, bvi, line))
        if rng.random() < 0.3:
            await env.cycles(rng.randrange(4))
    if not check:
        await env.drain(limit=40000)
        return
    await env.wait_for(lambda: len(env.b_got) >= nb + len(exp_b) and len(env.r_got) >= nr + len(exp_r),
                       40000)
    await env.cycles(30)
    for k, (got, exp) in enumerate(zip(env.b_got[nb:], exp_b)):
        assert got == exp, (k, got, exp, bursts[k])
    assert len(env.b_got[nb:]) == len(exp_b)
    assert len(env.r_got[nr:]) == len(exp_r)
    for k, (got, exp) in enumerate(zip(env.r_got[nr:], exp_r)):
        if isinstance(exp[1], tuple):
            # TIME runs on, so only the rest of its line is compared
            got = (got[0], got[1] & ~0xFFFFFFFF) + got[2:]
            exp = (exp[0], exp[1][1]) + exp[2:]
        if got != exp:
            diff = [(w, hex((got[1] >> 64 * w) & (2**64 - 1)), hex((exp[1] >> 64 * w) & (2**64 - 1)))
                    for w in range(8) if (got[1] ^ exp[1]) >> 64 * w & (2**64 - 1)]
            raise AssertionError(f"read beat {k} at {r_addrs[k]}: got {got[0]} {got[2:]}, "
                                 f"expected {exp[0]} {exp[2:]}, words differing {diff}")
    bus_w = [(r["region"], r["vi"], r["chan"], r["line"], r["wdata"], r["wstrb"])
             for r in env.bus[nbus:] if r["write"]]
    for k, (got, exp) in enumerate(zip(bus_w, exp_bus_w)):
        assert got == exp, (k, got[:4], hex(got[5]), exp[:4], hex(exp[5]))
    assert len(bus_w) == len(exp_bus_w)
    check_refusals(env, exp_codes)


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_bursts_random(dut):
    """Random INCR, FIXED and WRAP bursts of every size, refusals, stalls and backpressure."""
    env = await setup(dut, 15)
    env.stall = 0.3
    env.bready_p = 0.6
    env.rready_p = 0.5
    env.log_ready_p = 0.7
    await random_traffic(env, 300)


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_long_bursts(dut):
    """256-beat INCR write and read across user lines, checked beat by beat on the bus."""
    env = await setup(dut, 16)
    await enable_vi(env, 1)
    await enable_vi(env, 2)
    env.rready_p = 0.7
    nbus = len(env.bus)
    beats = [(env.rng.getrandbits(512), 2**64 - 1) for _ in range(256)]
    resp = await env.write_sync(USER_PAGE * 1 + 0x400, beats, ident=5)
    # Lines past the doorbell, mailbox and CQ lines of each page hold no register
    addrs = beat_addresses(USER_PAGE + 0x400, 255, 6, 1)
    reasons = [env.model.decode(a, 1, True, s, d)[0] for a, (d, s) in zip(addrs, beats)]
    assert resp == (SLVERR if any(reasons) else OKAY)
    bus = [r for r in env.bus[nbus:]]
    exp = [env.model.decode(a, 1, True)[1:] for a, r in zip(addrs, reasons) if r == 0]
    assert [(r["region"], r["vi"], r["chan"], r["line"]) for r in bus] == exp
    got = await env.read_sync(USER_PAGE * 1, 255, ident=6)
    assert len(got) == 256
    assert env.r_got[-1][3] == 1 and all(r[3] == 0 for r in env.r_got[-256:-1])


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_throughput_and_latency(dut):
    """Back-to-back 64-byte stores at one per cycle, W accept to bus in at most 2 cycles."""
    env = await setup(dut, 17)
    await enable_vi(env, 1)
    await env.cycles(10)
    count = 200
    nbus = len(env.bus)
    nw = len(env.w_accept)
    for n in range(count):
        env.write(USER_PAGE + (n % 4) * 0x100, [(n, 2**64 - 1)], ident=n & 0xFF, prot=0)
    await env.drain()
    accepts = env.w_accept[nw:]
    bus = [r["cycle"] for r in env.bus[nbus:] if r["write"]]
    assert len(bus) == count
    for a, b in zip(accepts, bus):
        assert 0 < b - a <= 2, (a, b)
    span = accepts[-1] - accepts[0] + 1
    assert span <= count + 2, f"{count} stores took {span} cycles"
    assert env.b_got[-count:] == [(n & 0xFF, OKAY) for n in range(count)]
    # Reads at one beat per cycle with RREADY high
    nr = len(env.r_got)
    first = env.cycle
    for n in range(count):
        env.read(USER_PAGE + 0x400, 0, ident=n & 0xFF, prot=0)
    await env.wait_for(lambda: len(env.r_got) >= nr + count, 2000)
    assert env.cycle - first <= count + 12, env.cycle - first
    # Reads and writes together share the bus fairly
    nbus = len(env.bus)
    for n in range(100):
        env.write(USER_PAGE + 0x000, [(n, 2**64 - 1)], prot=0)
        env.read(USER_PAGE + 0x400, 0, prot=0)
    first = env.cycle
    await env.drain()
    kinds = [r["write"] for r in env.bus[nbus:]]
    assert sum(kinds) == 100 and len(kinds) == 200
    starts = [r["cycle"] for r in env.bus[nbus:]]
    assert starts[-1] - starts[0] <= 210


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_reset_mid_traffic(dut):
    """Reset in the middle of traffic, then a clean start with an access in the first cycle."""
    env = await setup(dut, 18)
    env.stall = 0.2
    env.rready_p = 0.5
    traffic = cocotb.start_soon(random_traffic(env, 200, check=False))
    await env.cycles(150)
    dut.rst_n.value = 0
    await env.cycles(1)
    traffic.cancel()
    env.clear_run()
    await env.cycles(3)
    assert not env.reset_seen_ready
    env.model.reset()
    env.rings.clear()
    env.read(1 * USER_PAGE + 0x400, prot=0)
    env.write(GLB, [(0x77, 0x1)])
    env.release_with_access()
    await env.wait_for(lambda: len(env.r_got) == 1 and len(env.b_got) == 1, 200)
    release = env.release_cycle
    assert env.first_cycle_ar == release
    assert env.first_cycle_aw == release
    # VI 1 was enabled before the reset and is disabled now
    assert env.r_got[0][2] == SLVERR
    assert env.b_got[0] == (0, OKAY)
    env.model.commit(GLOBAL, 0, 0, 1, 0x77)
    assert unpack_cfg(int(dut.cfg.value)) == env.model.cfg()
    env.stall = 0.2
    await random_traffic(env, 100)


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_axi_master(dut):
    """Stores and loads through cocotbext-axi, full and narrow."""
    from cocotbext.axi import AxiBus, AxiMaster, AxiProt

    env = await setup(dut, 19)
    await enable_vi(env, 2)
    env.raw = False
    master = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, reset_active_level=False)
    user = AxiProt(0)
    priv = AxiProt.PRIVILEGED
    payload = bytes(range(64))
    await master.write(2 * USER_PAGE + 0x400, payload, prot=user)
    data = await master.read(2 * USER_PAGE + 0x400, 64, prot=user)
    assert data.data == payload
    await master.write(2 * USER_PAGE + 0x448, b"\x01\x02\x03", prot=user)
    data = await master.read(2 * USER_PAGE + 0x440, 64, prot=user)
    assert data.data[8:11] == b"\x01\x02\x03"
    await master.write(GLB + 0x10, (1000).to_bytes(4, "little"), prot=priv)
    data = await master.read(GLB + 0x10, 8, prot=priv)
    assert int.from_bytes(data.data, "little") == 1000
    assert unpack_cfg(int(dut.cfg.value))["timeout"] == 1000
    res = await master.write(GLB, b"\x00", prot=user)
    assert int(res.resp) == SLVERR
    res = await master.read(5 * USER_PAGE + 0x400, 4, prot=user)
    assert int(res.resp) == SLVERR
    # Several lines in one burst
    blob = bytes(env.rng.getrandbits(8) for _ in range(192))
    await master.write(2 * USER_PAGE + 0x400, blob, prot=user)
    data = await master.read(2 * USER_PAGE + 0x400, 192, prot=user)
    assert data.data == blob


ECC_RAM_HOST_CTX = 0x01
RSN_ECC = 10
LOG_HOST_SLVERR = 1
CTX_ALL = (1 << 40) - 1  # strobes of the five context words


def flip_ctx(dut, vi, bits):
    """Flip code bits of a context line in the behavioural array behind the ECC wrapper."""
    cell = dut.u_dut.u_regs.u_ctx_ram.u_ram.g_behav.mem_r[vi]
    value = int(cell.value)
    for bit in bits:
        value ^= 1 << bit
    cell.value = value


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_context_ecc(dut):
    """Context lines: single-bit errors corrected and counted, double-bit errors answered with SLVERR."""
    env = await setup(dut, 17)
    model = env.model
    lines = [0xABCD_1234_5678_FFFE, 0x0000_1234_5678_9AC0, 0x1F_0A03, 0x0000_8765_4321_0FC0,
             0x0000_0F0F_F0F0_0FE0]
    data = sum(word(v, i) for i, v in enumerate(lines))
    for vi in (5, 6, 7):
        assert await env.write_sync(CTX + vi * 64, [(data, CTX_ALL)]) == OKAY
        model.commit(CONTEXT, vi, 0, CTX_ALL, data)

    # Single-bit error: the read returns the line and counts one correction
    flip_ctx(dut, 5, [77])
    start = len(env.ecc_reports)
    got = (await env.read_sync(CTX + 5 * 64))[0]
    assert got == (model.read_own(CONTEXT, 5, 0), OKAY)
    assert [r[1:3] for r in env.ecc_reports[start:]] == [(1, 0)]
    # A deposit shows in the array only after the time step, so the next flip waits for it
    flip_ctx(dut, 5, [77])
    await env.cycles(1)

    # Double-bit error on a disabled VI: SLVERR with zero data, logged, no teardown request
    pulses, logs = env.slverr_pulses, len(env.logs)
    flip_ctx(dut, 5, [3, 200])
    start = len(env.ecc_reports)
    got = (await env.read_sync(CTX + 5 * 64))[0]
    assert got == (0, SLVERR)
    assert [r[2:] for r in env.ecc_reports[start:]] == [(1, ECC_RAM_HOST_CTX, 5, 0)]
    await env.cycles(4)
    assert env.slverr_pulses == pulses + 1
    assert env.logs[logs:] == [(LOG_HOST_SLVERR, 5, 0, CTX + 5 * 64, RSN_ECC)]

    # A partial write merges into zero and is never refused, and the line is whole again
    start = len(env.ecc_reports)
    assert await env.write_sync(CTX + 5 * 64, [(word(0x4444_0000_0040, 1), 0xFF00)]) == OKAY
    model.ctx_lost(5)
    model.commit(CONTEXT, 5, 0, 0xFF00, word(0x4444_0000_0040, 1))
    assert [r[2:] for r in env.ecc_reports[start:]] == [(1, ECC_RAM_HOST_CTX, 5, 0)]
    got = (await env.read_sync(CTX + 5 * 64))[0]
    assert got == (model.read_own(CONTEXT, 5, 0), OKAY)

    # A write of the whole line does not read it, so a bad line is simply replaced
    flip_ctx(dut, 6, [10, 11])
    start = len(env.ecc_reports)
    assert await env.write_sync(CTX + 6 * 64, [(data ^ word(0x100, 3), CTX_ALL)]) == OKAY
    model.commit(CONTEXT, 6, 0, CTX_ALL, data ^ word(0x100, 3))
    got = (await env.read_sync(CTX + 6 * 64))[0]
    assert got == (model.read_own(CONTEXT, 6, 0), OKAY)
    assert env.ecc_reports[start:] == []

    # Double-bit error on an enabled VI: SLVERR, and the report asks for its teardown
    await enable_vi(env, 7)
    flip_ctx(dut, 7, [0, 1])
    start = len(env.ecc_reports)
    got = (await env.read_sync(CTX + 7 * 64))[0]
    assert got == (0, SLVERR)
    assert [r[2:] for r in env.ecc_reports[start:]] == [(1, ECC_RAM_HOST_CTX, 7, 1)]
