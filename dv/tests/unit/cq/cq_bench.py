"""Cycle driver for kh_cq: reservation and record source, register bus, memory client and checks."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

from cq_model import FAULT_NONE, M32, RECORD_BYTES, CqModel, Record

RB_MBX = 5
RB_CQ = 6
RB_CONTEXT = 7
CTR_RDMA_DONE = 35
NUM_CTR = 40


def pack(fields):
    """Pack (value, width) pairs, first pair in the most significant bits."""
    out = 0
    for value, width in fields:
        out = (out << width) | (value & ((1 << width) - 1))
    return out


def unpack(value, layout):
    """Split an integer by (name, width) pairs, first pair most significant."""
    out = {}
    shift = sum(width for _, width in layout)
    for name, width in layout:
        shift -= width
        out[name] = (value >> shift) & ((1 << width) - 1)
    return out


AW_LAYOUT = [("addr", 48), ("len", 8), ("asid", 16), ("tag", 8)]
W_LAYOUT = [("data", 512), ("strb", 64), ("last", 1)]
LOG_LAYOUT = [("kind", 8), ("vi", 8), ("node", 16), ("tag", 32), ("code", 8)]
RSP_LAYOUT = [("err", 1), ("rdata", 512)]


def cfg_value(node_id, backoff_base, retry_limit):
    return pack([
        (node_id, 16), (0, 16), (16384, 24), (backoff_base, 24), (4, 4), (retry_limit, 4),
        (1 << 20, 32), (4096, 24), (2048, 24), (4194304, 32), (4, 8), (65536, 24), (0xFFFF, 16),
        (8192, 24), (0, 1),
    ])


def rb_value(write, region, vi, wdata=0, wstrb=0, priv=0):
    return pack([(1, 1), (write, 1), (priv, 1), (region, 4), (vi, 8), (0, 2), (0, 6), (wdata, 512),
                 (wstrb, 64)])


def rec_value(record):
    return pack([(record.vi, 8), (record.cookie, 64), (record.desc_index, 32), (record.opcode, 8),
                 (record.status, 8), (record.length, 32)])


class Bench:
    """Drives every kh_cq input at the falling edge and checks the outputs before the next rising edge."""

    def __init__(self, dut, seed, num_vi, node_id=0x1234, retry_limit=8, backoff_base=64):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_vi = num_vi
        self.model = CqModel(num_vi, node_id, retry_limit, backoff_base)
        self.cycle = 0
        self.limit = 0
        self.in_reset = False
        self.release = False
        self.first_cycle = False
        self.resets = 0
        self.cookie_next = 1
        # Policies
        self.aw_ready_p = 1.0
        self.w_ready_p = 1.0
        self.log_ready_p = 1.0
        self.b_latency = (2, 30)
        self.fault_policy = lambda record, attempt: FAULT_NONE
        self.rsv_source = None  # callable: cycle -> vi to reserve or None
        self.rec_source = None  # callable: cycle -> Record or None
        # Traffic state
        self.rsv_vi = 0
        self.rsv_valid = 0
        self.rec_current = None
        self.rb_queue = deque()
        self.rb_inflight = deque()
        self.teardown_queue = deque()
        self.aw_queue = deque()  # accepted AWs waiting for W
        self.w_queue = deque()
        self.aw_valid_since = None
        self.b_pending = []  # [due cycle, tag, fault, record]
        self.b_now = None
        self.tags_out = {}
        self.expected_logs = deque()
        self.pending_fail = None
        # Results
        self.memory = {}  # record address -> 32 bytes
        self.rec_accepted = 0
        self.rec_dropped = 0
        self.reservations = 0
        self.ctr_done = 0
        self.logs = 0
        self.logs_lost = 0
        self.td_vi = None
        self.td_cycle = None
        self.rb_errors = []
        self.tail_reads = []
        self.observers = []
        self.ecc_reports = []  # (cycle, corrected, uncorrected, ram, index, disable_vi)
        self.inject = None  # callable run once before the next drive, for RAM faults

    # SET-UP
    def start(self):
        # The first clock edge comes before scheduled writes, so reset is written at once
        self.dut.i_rst_n.value = Immediate(0)
        Clock(self.dut.i_clk, 2, unit="ns").start()
        self.idle_inputs()

    def cfg(self):
        m = self.model
        return cfg_value(m.node_id, m.backoff_base, m.retry_limit)

    def idle_inputs(self):
        dut = self.dut
        dut.i_rb_req.value = 0
        dut.i_cfg.value = self.cfg()
        dut.i_time.value = self.cycle & M32
        dut.i_teardown.value = 0
        dut.i_log_ready.value = 0
        dut.i_rsv_valid.value = 0
        dut.i_rsv_vi.value = 0
        dut.i_rec_valid.value = 0
        dut.i_rec.value = 0
        dut.i_aw_ready.value = 0
        dut.i_w_ready.value = 0
        dut.i_b_valid.value = 0
        dut.i_b.value = 0

    async def reset(self, cycles=4):
        """Hold reset with every valid and ready output low, and drop all traffic in flight."""
        self.in_reset = True
        self.resets += 1
        self.rec_current = None
        self.rsv_valid = 0
        self.rb_queue.clear()
        self.rb_inflight.clear()
        self.teardown_queue.clear()
        self.aw_queue.clear()
        self.w_queue.clear()
        self.aw_valid_since = None
        self.b_pending.clear()
        self.tags_out.clear()
        self.expected_logs.clear()
        self.pending_fail = None
        self.td_vi = None
        self.ctr_done = self.logs = self.logs_lost = 0
        self.model.reset()
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            self.dut.i_rst_n.value = 0
            self.idle_inputs()
            # Inputs that would be transfers if the outputs were ready
            self.dut.i_rsv_valid.value = 1
            self.dut.i_rec_valid.value = 1
            await ReadOnly()
            for name in ("o_rsv_ready", "o_rec_ready", "o_aw_valid", "o_w_valid", "o_log_valid"):
                assert int(getattr(self.dut, name).value) == 0, f"{name} high in reset"
        self.release = True

    # REQUESTS
    def new_record(self, vi):
        cookie = (self.rng.getrandbits(32) << 32) | self.cookie_next
        self.cookie_next += 1
        return Record(vi=vi, cookie=cookie, desc_index=self.rng.getrandbits(32), opcode=self.rng.choice([1, 2]),
                      status=self.rng.choice([0, 0, 0, 1, 2, 3, 4, 7, 9]), length=self.rng.getrandbits(32))

    def context(self, vi, asid, base, log2, enable=True, split=False):
        """Context line write, whole, or as a field write followed by an ENABLE write."""
        line = bytearray(64)
        line[0] = 1 if enable else 0
        line[2:4] = (0x5500 + vi).to_bytes(2, "little")
        line[4:6] = asid.to_bytes(2, "little")
        line[0x12] = log2
        line[0x20:0x28] = base.to_bytes(8, "little")
        data = int.from_bytes(line, "little")
        if split and enable:
            self.rb_queue.append(("ctx", vi, data & ~1, (1 << 64) - 1 - 1, False, asid, base, log2))
            self.rb_queue.append(("ctx", vi, 1, 1, True, asid, base, log2))
        else:
            self.rb_queue.append(("ctx", vi, data, (1 << 64) - 1, enable, asid, base, log2))

    def read_cq(self, vi):
        self.rb_queue.append(("read", vi))

    def write_head(self, vi, value, strobe=0xF):
        self.rb_queue.append(("head", vi, value, strobe))

    def read_other(self, vi):
        self.rb_queue.append(("other", vi))

    def teardown(self, vi):
        self.teardown_queue.append(vi)

    # CYCLE
    async def step(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        assert self.limit == 0 or self.cycle < self.limit, f"watchdog: cycle {self.cycle}"
        self.first_cycle = self.release
        if self.release:
            self.dut.i_rst_n.value = 1
            self.in_reset = False
            self.release = False
        self.drive()
        await ReadOnly()
        self.sample()
        self.first_cycle = False

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def wait_for(self, condition, cycles, what):
        for _ in range(cycles):
            if condition():
                return
            await self.step()
        assert condition(), f"timeout after {cycles} cycles waiting for {what}"

    def drive(self):
        dut, rng, now = self.dut, self.rng, self.cycle
        if self.inject is not None:
            self.inject()
            self.inject = None
        dut.i_time.value = now & M32
        dut.i_cfg.value = self.cfg()

        # Teardown pulse
        self.td_now = None
        if self.teardown_queue:
            self.td_now = self.teardown_queue.popleft()
            dut.i_teardown.value = pack([(1, 1), (self.td_now, 8)])
        else:
            dut.i_teardown.value = 0

        # Register bus
        self.rb_now = None
        if self.rb_queue:
            self.rb_now = self.rb_queue.popleft()
            dut.i_rb_req.value = self.rb_encode(self.rb_now)
        else:
            dut.i_rb_req.value = 0

        # Reservation, ready checked for a random VI when idle
        vi = self.rsv_source(now) if self.rsv_source else None
        self.rsv_valid = int(vi is not None)
        self.rsv_vi = vi if vi is not None else rng.randrange(self.num_vi)
        dut.i_rsv_valid.value = self.rsv_valid
        dut.i_rsv_vi.value = self.rsv_vi

        # Record, held until taken
        if self.rec_current is None and self.rec_source:
            self.rec_current = self.rec_source(now)
        dut.i_rec_valid.value = int(self.rec_current is not None)
        dut.i_rec.value = rec_value(self.rec_current) if self.rec_current else 0

        # Memory client: W only behind its own AW, as kh_axi_m takes them
        self.aw_ready = int(rng.random() < self.aw_ready_p)
        aw_valid = int(dut.o_aw_valid.value)
        w_allowed = len(self.aw_queue) > len(self.w_queue) or (aw_valid and self.aw_ready)
        self.w_ready = int(rng.random() < self.w_ready_p and bool(w_allowed))
        dut.i_aw_ready.value = self.aw_ready
        dut.i_w_ready.value = self.w_ready

        # One B response per cycle, any due one
        self.b_now = None
        due = [entry for entry in self.b_pending if entry[0] <= now]
        if due:
            self.b_now = rng.choice(due)
            self.b_pending.remove(self.b_now)
            dut.i_b_valid.value = 1
            dut.i_b.value = pack([(self.b_now[1], 8), (self.b_now[2], 2)])
        else:
            dut.i_b_valid.value = 0
            dut.i_b.value = 0

        self.log_ready = int(rng.random() < self.log_ready_p)
        dut.i_log_ready.value = self.log_ready

    def ctx_write_now(self):
        """A context-line write on the bus holds both intake ports for the cycle."""
        return self.rb_now is not None and self.rb_now[0] == "ctx" and self.rb_now[1] < self.num_vi

    def rb_encode(self, request):
        kind, vi = request[0], request[1]
        if kind == "ctx":
            return rb_value(1, RB_CONTEXT, vi, request[2], request[3], priv=1)
        if kind in ("read", "read_bad"):
            return rb_value(0, RB_CQ, vi)
        if kind == "head":
            return rb_value(1, RB_CQ, vi, request[2], request[3])
        return rb_value(0, RB_MBX, vi)

    def sample(self):
        dut, model, now = self.dut, self.model, self.cycle

        # Register bus answers two cycles after the request
        rsp = unpack(int(dut.o_rb_rsp.value), RSP_LAYOUT)
        expected = None
        if self.rb_inflight and self.rb_inflight[0][0] == now - 2:
            expected = self.rb_inflight.popleft()
        self.check_rb(rsp, expected)
        if self.rb_now is not None:
            self.rb_inflight.append(self.issue_rb(self.rb_now, now))

        if self.td_now is not None:
            model.teardown(self.td_now, now)
            self.td_vi, self.td_cycle = self.td_now, now

        # Reservation ready follows the ring state, whether or not a request is up
        ready = int(dut.o_rsv_ready.value)
        want = model.reserve_ready(self.rsv_vi, now) and not self.ctx_write_now()
        assert ready == int(want), f"cycle {now}: o_rsv_ready {ready} for VI {self.rsv_vi}, model {want}"
        if self.first_cycle and not self.ctx_write_now():
            assert ready and int(dut.o_rec_ready.value), "not ready in the first cycle after reset"
        if self.rsv_valid and ready:
            model.reserve(self.rsv_vi, now)
            self.reservations += 1

        # Record intake
        if self.rec_current is not None and int(dut.o_rec_ready.value):
            if model.accept(self.rec_current, now):
                self.rec_accepted += 1
            else:
                self.rec_dropped += 1
            self.rec_current = None

        # Log, in failure order, or lost with a pulse one cycle after the failure
        lost = int(dut.o_log_lost.value)
        if self.pending_fail is not None and self.pending_fail[0] == now - 1:
            record = self.pending_fail[1]
            self.pending_fail = None
            if lost:
                self.logs_lost += 1
            else:
                self.expected_logs.append(model.log_record(record))
        else:
            assert not lost, f"cycle {now}: o_log_lost without a failure"
        if int(dut.o_log_valid.value) and self.log_ready:
            got = unpack(int(dut.o_log.value), LOG_LAYOUT)
            assert self.expected_logs, f"cycle {now}: unexpected log record {got}"
            want = self.expected_logs.popleft()
            assert got == want, f"cycle {now}: log record {got}, expected {want}"
            self.logs += 1

        # B response driven in this cycle
        if self.b_now is not None:
            _, tag, fault, record = self.b_now
            del self.tags_out[tag]
            result = model.b_response(record, fault, now)
            if result == "failed":
                self.pending_fail = (now, record)

        # Counters
        ctr = int(dut.o_ctr.value)
        assert ctr & ~(1 << CTR_RDMA_DONE) == 0, f"cycle {now}: counter outside kh_cq pulsed {ctr:#x}"
        self.ctr_done += (ctr >> CTR_RDMA_DONE) & 1

        # Record writes
        aw_valid = int(dut.o_aw_valid.value)
        if aw_valid and self.aw_valid_since is None:
            self.aw_valid_since = now
        if aw_valid and self.aw_ready:
            aw = unpack(int(dut.o_aw.value), AW_LAYOUT)
            aw["since"] = self.aw_valid_since
            self.aw_valid_since = None
            assert aw["tag"] not in self.tags_out, f"cycle {now}: tag {aw['tag']} reused before its B"
            assert int(dut.o_aw_full.value) == 0
            self.aw_queue.append(aw)
        if int(dut.o_w_valid.value) and self.w_ready:
            self.w_queue.append(unpack(int(dut.o_w.value), W_LAYOUT))
        while self.aw_queue and self.w_queue:
            self.pair(self.aw_queue.popleft(), self.w_queue.popleft(), now)

        # Teardown drain
        busy = int(dut.o_td_busy.value)
        if self.td_vi is not None and now > self.td_cycle:
            if model.outstanding(self.td_vi):
                assert busy, f"cycle {now}: o_td_busy low with records of VI {self.td_vi} in flight"
        # ECC reports
        ecc = int(dut.o_ecc.value)
        if ecc:
            self.ecc_reports.append((now, ecc >> 28 & 7, ecc >> 25 & 7, ecc >> 17 & 0xFF, ecc >> 1 & 0xFFFF, ecc & 1))

        for observer in self.observers:
            observer(now)

    def pair(self, aw, w, now):
        """One record write: check it against the model and schedule its B."""
        model = self.model
        assert aw["len"] == 0 and w["last"] == 1, f"cycle {now}: record write is not one beat"
        assert aw["addr"] % 64 == 0, f"cycle {now}: AW address {aw['addr']:#x} not aligned"
        low = (1 << 32) - 1
        assert w["strb"] in (low, low << 32), f"cycle {now}: strobes {w['strb']:#x}"
        half = 1 if w["strb"] == low << 32 else 0
        address = aw["addr"] + half * RECORD_BYTES
        data = w["data"].to_bytes(64, "little")[half * RECORD_BYTES:(half + 1) * RECORD_BYTES]
        cookie = int.from_bytes(data[0:8], "little")
        record = model.by_cookie.get(cookie)
        assert record is not None, f"cycle {now}: write of unknown record, cookie {cookie:#x}"
        assert record.final is None, f"cycle {now}: record {record.index} of VI {record.vi} written after its end"
        want_address, want_asid, want_image = model.expected_write(record)
        assert address == want_address, (
            f"cycle {now}: VI {record.vi} record {record.index} at {address:#x}, expected {want_address:#x}")
        assert aw["asid"] == want_asid, f"cycle {now}: ASID {aw['asid']:#x}, expected {want_asid:#x}"
        assert data == want_image, f"cycle {now}: record image {data.hex()}, expected {want_image.hex()}"
        assert record.attempts < model.limit, f"cycle {now}: attempt {record.attempts + 1} over the limit"
        if record.attempts:
            earliest = record.last_b_cycle + model.backoff_base
            assert aw["since"] >= earliest, (
                f"cycle {now}: retry AW at {aw['since']}, earliest {earliest} after the B at {record.last_b_cycle}")
        fault = self.fault_policy(record, record.attempts + 1)
        if fault == FAULT_NONE:
            self.memory[address] = data
        self.tags_out[aw["tag"]] = record
        self.b_pending.append([now + self.rng.randint(*self.b_latency), aw["tag"], fault, record])

    # REGISTER CHECKS
    def issue_rb(self, request, now):
        model = self.model
        kind, vi = request[0], request[1]
        if kind == "ctx":
            _, _, _, _, enable, asid, base, log2 = request
            if enable:
                model.context_write(vi, now, True, asid, base, log2)
            return (now, "none", vi, None)
        if kind == "read":
            ring = model.rings[vi]
            return (now, "read", vi, (ring.head, model.tail_allowed(vi, now), ring.tail_seen))
        if kind == "read_bad":
            model.ecc_disable(vi, now)
            return (now, "bad", vi, None)
        if kind == "head":
            value, strobe = request[2], request[3]
            ring = model.rings[vi]
            merged = 0
            for byte in range(4):
                source = value if (strobe >> byte) & 1 else ring.head
                merged |= source & (0xFF << (8 * byte))
            ok = model.head_write(vi, merged, now, model.tail_allowed(vi, now))
            assert ok is not None, f"cycle {now}: test wrote a head whose outcome is open"
            return (now, "head", vi, ok)
        return (now, "none", vi, None)

    def check_rb(self, rsp, expected):
        now = self.cycle
        if expected is None:
            assert rsp["err"] == 0 and rsp["rdata"] == 0, f"cycle {now}: answer without a request"
            return
        _, kind, vi, value = expected
        if kind == "none":
            assert rsp["err"] == 0 and rsp["rdata"] == 0, f"cycle {now}: answer to a region kh_cq does not own"
        elif kind == "bad":
            assert rsp["err"] == 1 and rsp["rdata"] == 0, f"cycle {now}: VI {vi} read of a bad word answered {rsp}"
        elif kind == "read":
            head, tail_max, tail_min = value
            got_head = rsp["rdata"] & M32
            got_tail = (rsp["rdata"] >> 64) & M32
            assert rsp["err"] == 0
            assert rsp["rdata"] & ~((M32 << 64) | M32) == 0, f"cycle {now}: stray read data bits"
            assert got_head == head, f"cycle {now}: VI {vi} CQ_HEAD {got_head}, expected {head}"
            assert tail_min <= got_tail <= tail_max, (
                f"cycle {now}: VI {vi} CQ_TAIL {got_tail}, allowed {tail_min} to {tail_max}")
            ring = self.model.rings[vi]
            ring.tail_seen = max(ring.tail_seen, got_tail)
            self.tail_reads.append((now, vi, got_tail))
        else:
            ok = value
            assert rsp["rdata"] == 0
            if ok is not None:
                assert rsp["err"] == int(not ok), f"cycle {now}: VI {vi} CQ_HEAD write err {rsp['err']}, model ok {ok}"
            self.rb_errors.append(rsp["err"])

    # SOFTWARE CONSUMER
    def check_slots(self, vi, first, last):
        """Slots first..last-1 hold their records with the right phase, except records that failed."""
        ring = self.model.rings[vi]
        for index in range(first, last):
            record = ring.records[index]
            if record.final != "ok":
                continue
            address, _, image = self.model.expected_write(record)
            assert self.memory.get(address) == image, f"VI {vi} slot of record {index} does not hold it"
