"""Packet source, answer sink, register bus and reference checks around kh_rx and kh_axi_m."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from env.memory import MemoryModel
from env.packet import FLIT_BYTES, PAGE_BYTES, MemFault, Nack, Opcode, head_to_bytes, place_payload, tag_pack

PERIOD_PS = 2500
VERDICT_DELAY = 2  # tail taken to verdict, at least
RB_CONTEXT = 7
CTR = {"WRITE_RX": 19, "NACK_PROT_TX": 20, "NACK_FAULT_TX": 21, "RX_HOLD_DROP": 31, "SERVED_BUSY": 39}
LOG_NACK_SENT = 3
LOG_RX_DROP = 2

CFG_FIELDS = (
    ("node_id", 16), ("incarnation", 16), ("timeout", 24), ("backoff_base", 24), ("backoff_max", 4),
    ("retry_limit", 4), ("lifetime", 32), ("fabric_lat", 24), ("rx_hold", 24), ("read_timeout", 32),
    ("path_fail_cnt", 8), ("path_holddown", 24), ("path_enable", 16), ("drain", 24),
    ("lifetime_written", 1),
)
ANSWER_FIELDS = (("nack", 1), ("code", 8), ("dst_node", 16), ("dst_vi", 8), ("src_vi", 8), ("path", 4),
                 ("tag", 32), ("inc", 16))
LOG_FIELDS = (("kind", 8), ("vi", 8), ("node", 16), ("tag", 32), ("code", 8))


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    out = {}
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        out[name] = (word >> shift) & ((1 << width) - 1)
    return out


class Vi:
    def __init__(self, vi, pdid, asid, base):
        self.vi, self.pdid, self.asid, self.base = vi, pdid, asid, base
        self.enabled = False
        self.cursor = base


class Packet:
    def __init__(self, bench, opcode, vi, va, payload, pdid, verdict_ok=True, arrival_age=0):
        self.opcode, self.vi, self.va, self.payload, self.pdid = opcode, vi, va, bytes(payload), pdid
        self.verdict_ok = verdict_ok
        self.arrival_age = arrival_age
        bench.serial += 1
        self.index = bench.serial & 0xFFF
        self.gen = (bench.serial >> 12) + 1
        self.tag = tag_pack(self.index, self.gen, bench.rng.randrange(16))
        self.src_node = bench.rng.randrange(1, 0xFFFF)
        self.src_vi = bench.rng.randrange(256)
        self.inc = bench.rng.randrange(0x10000)
        self.path = bench.rng.randrange(16)
        self.length = len(self.payload) if opcode == Opcode.WRITE else 64
        fields = {
            "opcode": opcode, "dst_node": 1, "src_node": self.src_node, "dst_vi": vi, "src_vi": self.src_vi,
            "pdid": pdid, "path": self.path, "tag": self.tag, "va": va, "len": self.length, "inc": self.inc,
        }
        self.flits = [int.from_bytes(head_to_bytes(fields), "little")]
        if opcode == Opcode.WRITE:
            self.flits += [int.from_bytes(f, "little") for f in place_payload(fields, self.payload)]
        self.expect = None  # answer as (nack, code), "drop", or None for no answer
        self.answered = 0
        self.answer_cycle = None
        self.lost = False  # in flight at a reset
        self.fenced = False  # its VI was torn down before the answer
        self.fault_based = False  # the outcome depends on memory faults


class Bench:
    def __init__(self, dut, seed, num_vi, rx_hold=100000, **memory_args):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_vi = num_vi
        self.cycle = 0
        self.limit = 0
        self.serial = 0
        self.errors = []
        self.cfg = {"node_id": 1, "rx_hold": rx_hold, "path_enable": 0xFFFF}
        self.memory = MemoryModel(dut.i_clk, lambda name: getattr(dut, name), reset=dut.i_rst_n, seed=seed + 1,
                                  period_ps=PERIOD_PS, **memory_args)
        self.vis = {}
        self.queue = deque()
        self.current = None
        self.flit = 0
        self.rx_gap = 0.0
        self.verdicts = deque()  # (cycle, ok)
        self.taken = deque()  # packets fully taken, waiting for a verdict
        self.by_tag = {}
        self.packets = []
        self.rb_queue = deque()
        self.teardown = None
        self.in_reset = False
        self.since_reset = 0
        self.ans_ready_p = 1.0
        self.log_ready_p = 1.0
        self.counters = {name: 0 for name in CTR}
        self.logs = []
        self.log_lost = 0
        self.td_busy = []
        self.head_ready_after_reset = []
        self.rx_ready_low = 0

    # SETUP

    def start(self):
        Clock(self.dut.i_clk, PERIOD_PS, unit="ps").start(start_high=True)
        self.dut.i_rst_n.value = 0
        self._idle()
        self.memory.start()

    def _idle(self):
        d = self.dut
        for name in ("i_rx0_valid", "i_rx0_flit", "i_rx0_arrival", "i_rx0_verdict_valid", "i_rx0_verdict_ok",
                     "i_rx1_valid", "i_rx1_flit", "i_rx1_arrival", "i_rx1_verdict_valid", "i_rx1_verdict_ok",
                     "i_rb_req", "i_teardown"):
            getattr(d, name).value = 0
        d.i_ans_ready.value = 0
        d.i_log_ready.value = 0
        d.i_time.value = self.cycle & 0xFFFFFFFF
        d.i_cfg.value = pack(CFG_FIELDS, self.cfg)

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def add_vi(self, vi, pdid, asid, enable=True, pages=64):
        ctx = Vi(vi, pdid, asid, 0x40000000 + vi * 0x1000000)
        self.vis[vi] = ctx
        self.memory.map(asid, ctx.base, pages * PAGE_BYTES)
        ctx.limit = ctx.base + pages * PAGE_BYTES
        self.write_context(vi, enable)
        return ctx

    def write_context(self, vi, enable, pdid=None, asid=None):
        ctx = self.vis[vi]
        if pdid is not None:
            ctx.pdid = pdid
        if asid is not None:
            ctx.asid = asid
        data = int(enable) | (ctx.pdid << 16) | (ctx.asid << 32)
        self.rb_queue.append(pack(
            (("valid", 1), ("write", 1), ("priv", 1), ("region", 4), ("vi", 8), ("chan", 2), ("line", 6),
             ("wdata", 512), ("wstrb", 64)),
            {"valid": 1, "write": 1, "priv": 1, "region": RB_CONTEXT, "vi": vi, "wdata": data, "wstrb": 0xFF}))
        ctx.enabled = enable

    # TRAFFIC

    def alloc_va(self, vi, length, align=None, straddle=False):
        ctx = self.vis[vi]
        if straddle:
            page_end = ((ctx.cursor + 1024) | (PAGE_BYTES - 1)) + 1
            va = page_end - self.rng.randint(1, min(length - 1, 63 * 16) if length > 1 else 1)
            if (va % FLIT_BYTES) + length > 1024:
                va = page_end - 1
        else:
            line = ((ctx.cursor + 63) & ~63) + self.rng.randint(0, 4) * 64
            va = line | (self.rng.randrange(64) if align is None else align)
        ctx.cursor = va + length
        assert ctx.cursor < ctx.limit, "VA region used up"
        return va

    def random_length(self, offset):
        choice = self.rng.random()
        if choice < 0.3:
            length = self.rng.randint(1, 64)
        elif choice < 0.5:
            length = 1024 - offset
        else:
            length = self.rng.randint(1, 1024)
        return max(1, min(length, 1024 - offset))

    def write_packet(self, vi, length=None, va=None, pdid=None, verdict_ok=True, arrival_age=0, straddle=False,
                     align=None):
        ctx = self.vis[vi]
        if length is None:
            length = self.random_length(self.rng.randrange(64) if align is None else align)
        if va is None:
            va = self.alloc_va(vi, length, align, straddle)
            if (va % 64) + length > 1024:
                length = 1024 - (va % 64)
                ctx.cursor = va + length
        payload = bytes(self.rng.getrandbits(8) for _ in range(length))
        packet = Packet(self, Opcode.WRITE, vi, va, payload, ctx.pdid if pdid is None else pdid, verdict_ok,
                        arrival_age)
        self.queue.append(packet)
        self.packets.append(packet)
        return packet

    def read_request(self, vi, pdid=None):
        ctx = self.vis[vi]
        packet = Packet(self, Opcode.READ_REQ, vi, 0x1000, b"", ctx.pdid if pdid is None else pdid)
        self.queue.append(packet)
        self.packets.append(packet)
        return packet

    # REFERENCE

    def outcome(self, packet):
        """Answer the specification gives, judged when the verdict arrives."""
        if not packet.verdict_ok:
            return None
        ctx = self.vis.get(packet.vi)
        if packet.opcode == Opcode.WRITE and packet.arrival_age > self.cfg["rx_hold"] + 64:
            return "drop"
        prot = ctx is None or not ctx.enabled or ctx.pdid != packet.pdid
        if packet.opcode == Opcode.READ_REQ:
            return (1, Nack.PROT if prot else Nack.BUSY)
        if prot:
            return (1, Nack.PROT)
        packet.fault_based = True
        codes = set()
        first = packet.va & ~63
        last = (packet.va + packet.length - 1) & ~63
        for page in range(first >> 12, (last >> 12) + 1):
            entry = self.memory.smmu.entry(ctx.asid, page << 12)
            codes.add(MemFault.PAGE if entry is None else entry.write_fault)
        if codes & {MemFault.PERM, MemFault.OTHER}:
            return (1, Nack.PROT)
        if MemFault.PAGE in codes:
            return (1, Nack.FAULT)
        return (0, Nack.NONE)

    # ONE CYCLE

    async def step(self):
        d = self.dut
        await FallingEdge(d.i_clk)
        self.cycle += 1
        self.since_reset += 1
        if self.limit and self.cycle > self.limit:
            raise AssertionError(f"watchdog: cycle {self.cycle}")
        d.i_rst_n.value = int(not self.in_reset)
        d.i_time.value = self.cycle & 0xFFFFFFFF
        d.i_cfg.value = pack(CFG_FIELDS, self.cfg)
        if self.in_reset:
            self._idle()
            return

        # Register bus and teardown
        d.i_rb_req.value = self.rb_queue.popleft() if self.rb_queue else 0
        d.i_teardown.value = 0
        if self.teardown is not None:
            d.i_teardown.value = (1 << 8) | self.teardown
            self.teardown = None

        # Packet flits
        if self.current is None and self.queue and self.rng.random() >= self.rx_gap:
            self.current = self.queue.popleft()
            self.flit = 0
            self.current.arrival = (self.cycle - self.current.arrival_age) & 0xFFFFFFFF
        packet = self.current
        if packet is not None:
            head = self.flit == 0
            tail = self.flit == len(packet.flits) - 1
            d.i_rx0_valid.value = 1
            d.i_rx0_flit.value = (int(head) << 513) | (int(tail) << 512) | packet.flits[self.flit]
            d.i_rx0_arrival.value = packet.arrival
        else:
            d.i_rx0_valid.value = 0

        # Verdicts in packet order
        d.i_rx0_verdict_valid.value = 0
        if self.verdicts and self.verdicts[0][0] <= self.cycle:
            _, verdict_packet = self.verdicts.popleft()
            d.i_rx0_verdict_valid.value = 1
            d.i_rx0_verdict_ok.value = int(verdict_packet.verdict_ok)
            verdict_packet.expect = self.outcome(verdict_packet)

        # VC1 traffic is taken and dropped
        d.i_rx1_valid.value = int(self.rng.random() < 0.05)
        d.i_rx1_flit.value = (3 << 512) | self.rng.getrandbits(64)

        ans_ready = int(self.rng.random() < self.ans_ready_p)
        log_ready = int(self.rng.random() < self.log_ready_p)
        d.i_ans_ready.value = ans_ready
        d.i_log_ready.value = log_ready

        await ReadOnly()
        self._sample(packet, ans_ready, log_ready)

    def _sample(self, packet, ans_ready, log_ready):
        d = self.dut
        rx_ready = int(d.o_rx0_ready.value)
        if self.since_reset == 1:
            self.head_ready_after_reset.append(rx_ready)
        if not int(d.o_rx1_ready.value):
            self.error("VC1 not ready")
        if packet is not None:
            if not rx_ready:
                self.rx_ready_low += 1
                if self.flit:
                    self.error("ready dropped inside a packet")
            else:
                if self.flit == len(packet.flits) - 1:
                    self.current = None
                    last = self.verdicts[-1][0] if self.verdicts else 0
                    when = max(self.cycle + VERDICT_DELAY + self.rng.choice((0, 0, 0, 1, 4)), last + 1)
                    self.verdicts.append((when, packet))
                else:
                    self.flit += 1

        for name, bit in CTR.items():
            if (int(d.o_ctr.value) >> bit) & 1:
                self.counters[name] += 1
        if int(d.o_log_valid.value) and log_ready:
            self.logs.append(unpack(LOG_FIELDS, int(d.o_log.value)))
        self.log_lost += int(d.o_log_lost.value)
        self.td_busy.append(int(d.o_td_busy.value))

        if int(d.o_ans_valid.value) and ans_ready:
            self._check_answer(unpack(ANSWER_FIELDS, int(d.o_ans.value)))

    def _check_answer(self, ans):
        packet = self.by_tag.get(ans["tag"])
        if packet is None:
            packet = next((p for p in self.packets if p.tag == ans["tag"] and not p.lost), None)
            if packet is None:
                self.error(f"answer for unknown tag {ans['tag']:#x}")
                return
            self.by_tag[packet.tag] = packet
        packet.answered += 1
        packet.answer_cycle = self.cycle
        packet.answer = (ans["nack"], ans["code"])
        if packet.answered > 1:
            self.error(f"tag {packet.tag:#x} answered twice")
        want = {"dst_node": packet.src_node, "dst_vi": packet.src_vi, "src_vi": packet.vi, "path": packet.path,
                "inc": packet.inc}
        for name, value in want.items():
            if ans[name] != value:
                self.error(f"tag {packet.tag:#x} answer {name} {ans[name]:#x}, expected {value:#x}")
        if packet.expect is None or packet.expect == "drop":
            self.error(f"tag {packet.tag:#x} answered {packet.answer}, expected {packet.expect}")
        elif packet.answer != tuple(int(x) for x in packet.expect) and not packet.fenced:
            self.error(f"tag {packet.tag:#x} answered {packet.answer}, expected {packet.expect}")
        if packet.answer == (0, 0):
            ctx = self.vis[packet.vi]
            if self.memory.read(ctx.asid, packet.va, packet.length) != packet.payload:
                self.error(f"tag {packet.tag:#x} ACKed before its data is in memory")

    # CONTROL

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def reset(self, cycles=5):
        self.in_reset = True
        for _ in range(cycles):
            await self.step()
        for packet in self.packets:
            if packet.answered == 0:
                packet.lost = True
        if self.current is not None:
            self.current.lost = True
        self.current = None
        self.verdicts.clear()
        self.rb_queue.clear()
        for ctx in self.vis.values():
            ctx.enabled = False
        self.in_reset = False
        self.since_reset = 0

    async def drain(self, limit):
        for _ in range(limit):
            if not self.queue and self.current is None and not self.verdicts and all(
                    p.answered or p.lost or p.expect in (None, "drop") for p in self.packets):
                await self.run(40)
                return
            await self.step()
        waiting = [hex(p.tag) for p in self.packets if not (p.answered or p.lost or p.expect in (None, "drop"))]
        raise AssertionError(f"watchdog: {len(waiting)} packets unanswered after {limit} cycles: {waiting[:5]}")

    # FINAL CHECKS

    def check_memory(self):
        """Every byte of every touched page against the reference."""
        pages = {}
        for packet in self.packets:
            if packet.opcode != Opcode.WRITE:
                continue
            ctx = self.vis[packet.vi]
            if packet.answered and packet.answer == (0, 0):
                rule = "must"
            elif packet.lost or packet.fenced or (packet.answered and packet.fault_based):
                rule = "may"
            else:
                rule = "never"
            for i, byte in enumerate(packet.payload):
                va = packet.va + i
                pages.setdefault((ctx.asid, va >> 12), {})[va & 0xFFF] = (byte, rule)
        for (asid, page_number), expected in pages.items():
            if self.memory.smmu.entry(asid, page_number << 12) is None:
                continue
            got = self.memory.read(asid, page_number << 12, PAGE_BYTES)
            for offset in range(PAGE_BYTES):
                byte, rule = expected.get(offset, (0, "never"))
                va = (page_number << 12) + offset
                if rule == "must" and got[offset] != byte:
                    self.error(f"asid {asid:#x} va {va:#x}: {got[offset]} != {byte}")
                    return
                if rule == "never" and got[offset] != 0:
                    self.error(f"asid {asid:#x} va {va:#x} written: {got[offset]}")
                    return
                if rule == "may" and got[offset] not in (0, byte):
                    self.error(f"asid {asid:#x} va {va:#x}: {got[offset]} is foreign")
                    return

    def check_counters(self):
        answers = [p.answer for p in self.packets if p.answered]
        acks = sum(1 for a in answers if a == (0, 0))
        prot = sum(1 for a in answers if a == (1, Nack.PROT))
        fault = sum(1 for a in answers if a == (1, Nack.FAULT))
        busy = sum(1 for a in answers if a == (1, Nack.BUSY))
        drops = sum(1 for p in self.packets if p.expect == "drop" and not p.lost)
        want = {"WRITE_RX": acks, "NACK_PROT_TX": prot, "NACK_FAULT_TX": fault, "SERVED_BUSY": busy,
                "RX_HOLD_DROP": drops}
        for name, value in want.items():
            if self.counters[name] != value:
                self.error(f"counter {name} {self.counters[name]}, expected {value}")
        nack_logs = sum(1 for r in self.logs if r["kind"] == LOG_NACK_SENT)
        if nack_logs + self.log_lost < prot + fault:
            self.error(f"{nack_logs} NACK log records and {self.log_lost} lost for {prot + fault} NACKs")

    def finish(self):
        for packet in self.packets:
            if packet.lost:
                continue
            if packet.expect in (None, "drop") and packet.answered:
                self.error(f"tag {packet.tag:#x} should have had no answer")
            if packet.expect not in (None, "drop") and not packet.answered:
                self.error(f"tag {packet.tag:#x} never answered")
        self.check_memory()
        self.check_counters()
        assert not self.memory.violations, self.memory.violations[:5]
        assert not self.errors, "\n".join(self.errors[:10])
