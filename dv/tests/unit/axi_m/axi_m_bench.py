"""Client models and checkers around kh_axi_m, with the shared memory model on the master port."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

from env.memory import MemoryModel
from env.packet import FLIT_BYTES, PAGE_BYTES, MemFault

PERIOD_PS = 2500
REQ_W = 80  # kh_mem_req_t {addr 48, len 8, asid 16, tag 8}
WBEAT_W = 577  # kh_mem_wbeat_t {data 512, strb 64, last 1}
FULL_STROBE = (1 << FLIT_BYTES) - 1
MAX_TAGS = 64  # client tags in flight per client
CONTROL_LATENCY = 2  # request cycle to AWVALID, memory arbitration with the AW register


def pack_req(addr, length, asid, tag):
    return (addr << 32) | (length << 24) | (asid << 8) | tag


def pack_wbeat(data, strb, last):
    return (data << 65) | (strb << 1) | int(last)


def fault_of(user, resp):
    """Fault code as the specification defines it from RUSER/BUSER and RRESP/BRESP."""
    if user:
        return user
    return MemFault.OTHER if resp & 2 else MemFault.NONE


class TestMemory(MemoryModel):
    """Memory model with two extra error forms: SLVERR with code 0, and a fault on one beat only."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.err0_pages = set()  # (asid, page) answered SLVERR with user 0
        self.beat_faults = {}  # (asid, page) -> (beat index, code), that beat only

    def _complete_write(self, req, now):
        super()._complete_write(req, now)
        if (req.asid, req.addr >> 12) in self.err0_pages:
            req.fault = MemFault.OTHER
            req.landing = []

    def _read_beat(self, req, index, now):
        key = (req.asid, req.addr >> 12)
        if key in self.err0_pages:
            return 0, MemFault.OTHER
        if key in self.beat_faults:
            beat, code = self.beat_faults[key]
            if index == beat:
                return 0, code
            pa, _ = self.smmu.translate(req.asid, req.addr + index * FLIT_BYTES, False, now)
            return int.from_bytes(self.store.read(pa, FLIT_BYTES), "little"), MemFault.NONE
        return super()._read_beat(req, index, now)

    def _drive(self, now):
        super()._drive(now)
        p = self.pins
        if self._b_current is not None and (self._b_current.asid, self._b_current.addr >> 12) in self.err0_pages:
            p["i_m_buser"].value = 0
            p["i_m_bresp"].value = 2
        if self._r_current is not None and (self._r_current.asid, self._r_current.addr >> 12) in self.err0_pages:
            if self._r_current.presenting:
                p["i_m_ruser"].value = 0
                p["i_m_rresp"].value = 2


class ReadClient:
    def __init__(self, bench, index, control, base, asid):
        self.bench, self.index, self.control, self.base, self.asid = bench, index, control, base, asid
        self.queue = deque()
        self.outstanding = {}  # tag -> [addr, len, beats seen, faults seen]
        self.free_tags = deque(range(MAX_TAGS))
        self.done = 0
        self.first_seen = None

    def add(self, addr, length):
        self.queue.append((addr, length))

    def current(self):
        if self.queue and self.free_tags:
            return self.queue[0]
        return None


class WriteClient:
    def __init__(self, bench, index, control, base, asid):
        self.bench, self.index, self.control, self.base, self.asid = bench, index, control, base, asid
        self.pending = deque()  # bursts not yet offered
        self.aw = deque()  # offered AWs, oldest first
        self.w = deque()  # beats of offered bursts
        self.outstanding = {}
        self.free_tags = deque(range(MAX_TAGS))
        self.done = 0
        self.gap = 0
        self.ask_since = None  # cycle the head AW was first offered

    def add(self, addr, beats, full=None):
        """Queue a burst of random data. full forces all strobes."""
        rng = self.bench.rng
        if full is None:
            full = rng.random() < 0.3
        data = []
        for k in range(beats):
            strb = FULL_STROBE if full else rng.getrandbits(FLIT_BYTES)
            data.append((rng.getrandbits(FLIT_BYTES * 8), strb, k == beats - 1))
        self.pending.append({"addr": addr, "beats": data, "full": all(s == FULL_STROBE for _, s, _ in data)})

    def offer(self):
        """Move the next burst into the AW and W queues. Its beats follow the earlier ones."""
        if not self.pending or not self.free_tags or self.gap > 0:
            self.gap = max(0, self.gap - 1)
            return
        burst = self.pending.popleft()
        burst["tag"] = self.free_tags.popleft()
        self.aw.append(burst)
        self.w.extend(burst["beats"])
        self.gap = self.bench.rng.choice((0, 0, 0, 1, 3))


class Bench:
    """Drives the client ports at the falling edge and samples every handshake after it settles."""

    def __init__(self, dut, seed, num_rd=2, num_wr=3, rd_control=(True, False),
                 wr_control=(True, True, False), **memory_args):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.limit = 0
        self.errors = []
        self.memory = TestMemory(dut.i_clk, lambda name: getattr(dut, name), reset=dut.i_rst_n,
                                 seed=seed + 1, period_ps=PERIOD_PS, **memory_args)
        self.readers = [ReadClient(self, i, rd_control[i], 0x100000 * (i + 1), 0x10 + i)
                        for i in range(num_rd)]
        self.writers = [WriteClient(self, i, wr_control[i], 0x1000000 * (i + 1), 0x20 + i)
                        for i in range(num_wr)]
        self.expected_mem = {}  # (asid, va) -> byte, for written lines
        self.read_faults = {}  # (asid, page) -> code
        self.write_faults = {}
        self.latencies = []
        self.max_out = [0, 0]
        self.in_reset = False
        self.since_reset = 0
        self.grants_after_reset = []  # (cycles since reset, AW grants, read grants)
        self.memory.on_aw.append(self._on_aw)
        self.memory.on_ar.append(self._on_ar)
        self.aw_log = {}  # (asid, addr) -> burst

    # SETUP

    def start(self):
        # The first clock edge comes before scheduled writes, so reset is written at once
        self.dut.i_rst_n.value = Immediate(0)
        Clock(self.dut.i_clk, PERIOD_PS, unit="ps").start(start_high=True)
        self.dut.i_rst_n.value = 0
        self._idle_inputs()
        self.memory.start()

    def _idle_inputs(self):
        d = self.dut
        d.i_rd_valid.value = 0
        d.i_aw_valid.value = 0
        d.i_w_valid.value = 0
        d.i_aw_full.value = 0
        d.i_rd_req_flat.value = 0
        d.i_aw_flat.value = 0
        d.i_w_flat.value = 0

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def fill_read_region(self, reader, pages):
        for page in range(pages):
            va = reader.base + page * PAGE_BYTES
            self.memory.write(reader.asid, va, bytes(self.rng.getrandbits(8) for _ in range(PAGE_BYTES)))

    def map_write_region(self, writer, pages):
        self.memory.map(writer.asid, writer.base, pages * PAGE_BYTES)

    # MONITORS ON THE MASTER PORT

    def _on_aw(self, req):
        burst = self.aw_log.get((req.asid, req.addr))
        if burst is None:
            self.error(f"AW at {req.addr:#x} asid {req.asid:#x} matches no client burst")
            return
        writer = burst["client"]
        if req.len != len(burst["beats"]) - 1:
            self.error(f"AW len {req.len} for a burst of {len(burst['beats'])}")
        if req.qos != int(writer.control):
            self.error(f"AW qos {req.qos} for client {writer.index}")
        if req.snoop != int(burst["full"]):
            self.error(f"AW snoop {req.snoop} for a burst with full={burst['full']}")
        if writer.control and "ask_cycle" in burst:
            self.latencies.append(req.valid_cycle - burst["ask_cycle"])

    def _on_ar(self, req):
        reader = next((r for r in self.readers if r.asid == req.asid), None)
        if reader is None or req.qos != int(reader.control):
            self.error(f"AR qos {req.qos} asid {req.asid:#x}")

    # ONE CYCLE

    async def step(self):
        d = self.dut
        await FallingEdge(d.i_clk)
        self.cycle += 1
        if self.limit and self.cycle > self.limit:
            raise AssertionError(f"watchdog: cycle {self.cycle}")
        d.i_rst_n.value = int(not self.in_reset)
        self.since_reset += 1
        if self.in_reset:
            self._idle_inputs()
            await ReadOnly()
            if int(d.o_aw_ready.value) or int(d.o_rd_ready.value) or int(d.o_w_ready.value):
                self.error("ready high in reset")
            return

        # Drive reads
        valid = 0
        flat = 0
        for reader in self.readers:
            head = reader.current()
            if head is not None:
                valid |= 1 << reader.index
                flat |= pack_req(head[0], head[1], reader.asid, reader.free_tags[0]) << (REQ_W * reader.index)
        d.i_rd_valid.value = valid
        d.i_rd_req_flat.value = flat

        # Drive writes
        aw_valid = w_valid = full = 0
        aw_flat = w_flat = 0
        for writer in self.writers:
            writer.offer()
            if writer.aw and writer.w:
                burst = writer.aw[0]
                aw_valid |= 1 << writer.index
                full |= int(burst["full"]) << writer.index
                aw_flat |= pack_req(burst["addr"], len(burst["beats"]) - 1, writer.asid, burst["tag"]) << (
                    REQ_W * writer.index)
                if "ask_cycle" not in burst:
                    # The memory model numbers the rising edge that first sees the request
                    burst["ask_cycle"] = self.memory.cycle() + 1
                    burst["client"] = writer
                    self.aw_log[(writer.asid, burst["addr"])] = burst
            if writer.w:
                w_valid |= 1 << writer.index
                data, strb, last = writer.w[0]
                w_flat |= pack_wbeat(data, strb, last) << (WBEAT_W * writer.index)
        d.i_aw_valid.value = aw_valid
        d.i_aw_full.value = full
        d.i_aw_flat.value = aw_flat
        d.i_w_valid.value = w_valid
        d.i_w_flat.value = w_flat

        await ReadOnly()
        self._sample(valid, aw_valid, w_valid)

    def _sample(self, rd_valid, aw_valid, w_valid):
        d = self.dut
        rd_ready = int(d.o_rd_ready.value)
        aw_ready = int(d.o_aw_ready.value)
        w_ready = int(d.o_w_ready.value)
        if self.since_reset <= 2:
            self.grants_after_reset.append((self.since_reset, aw_ready, rd_ready, aw_valid & w_valid, rd_valid))

        # Control before bulk
        ask = aw_valid & w_valid
        control_ask = sum(1 << w.index for w in self.writers if w.control and (ask >> w.index) & 1)
        if aw_ready & ~ask:
            self.error(f"write grant {aw_ready:#x} without AW and first W {ask:#x}")
        if control_ask and any((aw_ready >> w.index) & 1 and not w.control for w in self.writers):
            self.error("bulk write granted while a control write waits")
        control_rd = sum(1 << r.index for r in self.readers if r.control and (rd_valid >> r.index) & 1)
        if control_rd and any((rd_ready >> r.index) & 1 and not r.control for r in self.readers):
            self.error("bulk read granted while a control read waits")

        for reader in self.readers:
            if (rd_ready >> reader.index) & 1:
                addr, length = reader.queue.popleft()
                tag = reader.free_tags.popleft()
                reader.outstanding[tag] = [addr, length, 0, None]
        for writer in self.writers:
            if (aw_ready >> writer.index) & 1:
                burst = writer.aw.popleft()
                writer.outstanding[burst["tag"]] = burst
            if (w_ready >> writer.index) & 1 and (w_valid >> writer.index) & 1:
                writer.w.popleft()

        # Read data, one beat per cycle, routed by tag
        r_valid = int(d.o_r_valid.value)
        if r_valid:
            if r_valid & (r_valid - 1):
                self.error(f"o_r_valid {r_valid:#x} names two clients")
            reader = self.readers[r_valid.bit_length() - 1]
            word = int(d.o_r.value)
            fault = word & 3
            last = (word >> 2) & 1
            data = (word >> 3) & ((1 << 512) - 1)
            tag = word >> 515
            self._check_read_beat(reader, tag, data, last, fault)

        b_valid = int(d.o_b_valid.value)
        if b_valid:
            if b_valid & (b_valid - 1):
                self.error(f"o_b_valid {b_valid:#x} names two clients")
            writer = self.writers[b_valid.bit_length() - 1]
            word = int(d.o_b.value)
            self._check_bresp(writer, word >> 2, word & 3)

        reads, writes = self.memory.outstanding()
        self.max_out = [max(self.max_out[0], reads), max(self.max_out[1], writes)]

    def _check_read_beat(self, reader, tag, data, last, fault):
        entry = reader.outstanding.get(tag)
        if entry is None:
            self.error(f"read beat for client {reader.index} tag {tag} not outstanding")
            return
        addr, length, seen, _ = entry
        va = addr + seen * FLIT_BYTES
        key = (reader.asid, addr >> 12)
        expect_fault = MemFault.NONE
        if key in self.memory.err0_pages:
            expect_fault = MemFault.OTHER
        elif key in self.memory.beat_faults:
            beat, code = self.memory.beat_faults[key]
            expect_fault = code if seen >= beat else MemFault.NONE
        elif key in self.read_faults:
            expect_fault = self.read_faults[key]
        if fault != expect_fault:
            self.error(f"read tag {tag} beat {seen} fault {fault}, expected {int(expect_fault)}")
        if expect_fault == MemFault.NONE:
            want = int.from_bytes(self.memory.read(reader.asid, va, FLIT_BYTES), "little")
            if data != want:
                self.error(f"read tag {tag} beat {seen} at {va:#x} data differs")
        if bool(last) != (seen == length):
            self.error(f"read tag {tag} beat {seen} of {length + 1} last {last}")
        entry[2] += 1
        if last:
            del reader.outstanding[tag]
            reader.free_tags.append(tag)
            reader.done += 1

    def _check_bresp(self, writer, tag, fault):
        burst = writer.outstanding.pop(tag, None)
        if burst is None:
            self.error(f"B for client {writer.index} tag {tag} not outstanding")
            return
        writer.free_tags.append(tag)
        writer.done += 1
        key = (writer.asid, burst["addr"] >> 12)
        expect = self.write_faults.get(key, MemFault.NONE)
        if key in self.memory.err0_pages:
            expect = MemFault.OTHER
        if fault != expect:
            self.error(f"B tag {tag} at {burst['addr']:#x} fault {fault}, expected {int(expect)}")
            return
        if expect != MemFault.NONE:
            return
        for k, (data, strb, _) in enumerate(burst["beats"]):
            va = burst["addr"] + k * FLIT_BYTES
            raw = data.to_bytes(FLIT_BYTES, "little")
            got = self.memory.read(writer.asid, va, FLIT_BYTES)
            for i in range(FLIT_BYTES):
                want = raw[i] if (strb >> i) & 1 else 0
                if got[i] != want:
                    self.error(f"write tag {tag} beat {k} byte {i} at {va + i:#x}: {got[i]} != {want}")
                    return

    # CONTROL

    async def reset(self, cycles=5):
        self.in_reset = True
        for _ in range(cycles):
            await self.step()
        for reader in self.readers:
            reader.outstanding.clear()
            reader.free_tags = deque(range(MAX_TAGS))
        for writer in self.writers:
            writer.outstanding.clear()
            writer.aw.clear()
            writer.w.clear()
            writer.free_tags = deque(range(MAX_TAGS))
        self.in_reset = False
        self.since_reset = 0

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def busy(self):
        return any(r.queue or r.outstanding for r in self.readers) or any(
            w.pending or w.aw or w.w or w.outstanding for w in self.writers)

    async def drain(self, limit):
        for _ in range(limit):
            if not self.busy():
                await self.run(4)
                return
            await self.step()
        raise AssertionError(f"watchdog: clients still busy after {limit} cycles")

    def finish(self):
        assert not self.memory.violations, self.memory.violations[:5]
        assert not self.errors, "\n".join(self.errors[:10])
