"""Testbench models for kh_mbx: packet source, memory client, answer sink and register bus."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge

# Register bus regions and counter numbers (interface specification)
RB_MBX = 5
RB_CONTEXT = 7
OP_MBX = 2
NACK_CODES = {1: "PROT", 2: "FAULT", 3: "FULL", 4: "BUSY"}
CTR = {
    "MBX_RX": 22,
    "MBX_DELIVERED": 23,
    "MBX_DUP": 24,
    "MBX_NACK_PROT": 25,
    "MBX_NACK_FULL": 26,
    "MBX_NACK_BUSY": 27,
    "MBX_NACK_FAULT": 28,
    "MBX_QUIET_DROP": 29,
    "MBX_HOLD_DROP": 30,
}
VERDICT_LATENCY = 2  # cycles from the tail flit, the specified worst case
RX_BUDGET = 10  # last flit to AWVALID, the specified bound
ECC_LAYOUT = [("corrected", 3), ("uncorrected", 3), ("ram", 8), ("index", 16), ("disable_vi", 1)]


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


ANSWER_LAYOUT = [
    ("nack", 1), ("code", 8), ("dst_node", 16), ("dst_vi", 8), ("src_vi", 8), ("path", 4),
    ("attempt", 4), ("gen", 16), ("index", 12), ("inc", 16),
]
AW_LAYOUT = [("addr", 48), ("len", 8), ("asid", 16), ("tag", 8)]
LOG_LAYOUT = [("kind", 8), ("vi", 8), ("node", 16), ("tag", 32), ("code", 8)]


def cfg_value(lifetime, rx_hold, lifetime_written):
    return pack([
        (0, 16), (0, 16), (16384, 24), (4096, 24), (4, 4), (8, 4), (lifetime, 32), (4096, 24),
        (rx_hold, 24), (4194304, 32), (4, 8), (65536, 24), (0xFFFF, 16), (8192, 24),
        (lifetime_written, 1),
    ])


class Packet:
    """One MBX packet as kh_fmt forwards it."""

    def __init__(self, src_node, inc, index, gen, attempt, dst_vi, src_vi, pdid, path, payload,
                 verdict_ok=True, arrival=None):
        self.src_node, self.inc, self.index, self.gen = src_node, inc, index, gen
        self.attempt, self.dst_vi, self.src_vi = attempt, dst_vi, src_vi
        self.pdid, self.path, self.payload = pdid, path, bytes(payload)
        self.verdict_ok = verdict_ok
        self.arrival = arrival
        self.tail_cycle = None
        self.head_cycle = None

    @property
    def key(self):
        return (self.src_node, self.inc, self.index, self.gen)

    def head_flit(self):
        raw = bytearray(64)
        raw[0] = OP_MBX
        raw[4:6] = self.src_node.to_bytes(2, "little")
        raw[6] = self.dst_vi
        raw[7] = self.src_vi
        raw[8:10] = self.pdid.to_bytes(2, "little")
        raw[10] = self.path
        tag = self.index | (self.gen << 12) | (self.attempt << 28)
        raw[12:16] = tag.to_bytes(4, "little")
        raw[32:36] = len(self.payload).to_bytes(4, "little")
        raw[36:38] = self.inc.to_bytes(2, "little")
        return int.from_bytes(raw, "little")

    def payload_flit(self):
        return int.from_bytes(self.payload.ljust(64, b"\0"), "little")

    def slot_image(self):
        return self.payload.ljust(64, b"\0")


def set_of(key, num_sets):
    src_node, inc, index, gen = key
    return (index ^ gen ^ src_node ^ inc) % num_sets


class Bench:
    """Drives every kh_mbx port once per cycle at the falling edge."""

    def __init__(self, dut, seed, num_sets):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_sets = num_sets
        self.cycle = 0
        self.limit = 0
        # Sources and sinks
        self.rx_queue = deque()
        self.rx_current = None
        self.rx_flit = 0
        self.rx_gap = 0.0
        self.verdicts = {}
        self.ans_ready_p = 1.0
        self.aw_ready_p = 1.0
        self.w_ready_p = 1.0
        self.b_latency = (2, 2)
        self.b_hold = False
        self.fault_slots = {}  # address -> fault code for the next write there
        self.aw_seen = {}
        self.aw_fifo = deque()
        self.w_fifo = deque()
        self.b_pending = []  # [due cycle, tag, fault, address]
        self.b_held = []
        self.rb_queue = deque()
        self.rb_inflight = deque()
        self.rb_results = []
        # Records
        self.answers = []
        self.writes = []
        self.b_sent = []
        self.logs = []
        self.counters = {name: 0 for name in CTR}
        self.aw_valid_rise = []
        self.prev_aw_valid = 0
        self.aw_since = None
        self.ecc_corrected = 0
        self.ecc_uncorrected = 0
        self.ecc_corrected_at = []
        self.ecc_logged = []  # (cycle, ram, index, disable_vi)
        self.teardown = None
        self.cfg = (1 << 20, 2048, 0)
        self.in_reset = False
        self.observers = []

    # SET-UP
    def start(self):
        # The first clock edge comes before scheduled writes, so reset is written at once
        self.dut.i_rst_n.value = Immediate(0)
        Clock(self.dut.i_clk, 2, unit="ns").start()
        self.idle_inputs()

    def idle_inputs(self):
        dut = self.dut
        dut.i_rx_valid.value = 0
        dut.i_rx_flit.value = 0
        dut.i_rx_arrival.value = 0
        dut.i_verdict_valid.value = 0
        dut.i_verdict_ok.value = 0
        dut.i_ans_ready.value = 0
        dut.i_aw_ready.value = 0
        dut.i_w_ready.value = 0
        dut.i_b_valid.value = 0
        dut.i_b.value = 0
        dut.i_rb_req.value = 0
        dut.i_teardown.value = 0
        dut.i_log_ready.value = 1
        dut.i_time.value = self.cycle & 0xFFFFFFFF
        dut.i_cfg.value = cfg_value(*self.cfg)

    def set_cfg(self, lifetime, rx_hold, written):
        self.cfg = (lifetime, rx_hold, written)

    async def reset(self, cycles=4):
        """Hold reset, checking that no valid or ready output is high, and drop all traffic."""
        self.in_reset = True
        self.dut.i_rst_n.value = 0
        self.rx_queue.clear()
        self.rx_current = None
        self.verdicts.clear()
        self.aw_seen.clear()
        self.aw_fifo.clear()
        self.w_fifo.clear()
        self.aw_since = None
        self.prev_aw_valid = 0
        self.b_pending.clear()
        self.b_held.clear()
        self.rb_queue.clear()
        self.rb_inflight.clear()
        self.set_cfg(self.cfg[0], self.cfg[1], 0)
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            self.idle_inputs()
            self.cycle += 1
            for name in ("o_rx_ready", "o_ans_valid", "o_aw_valid", "o_w_valid", "o_log_valid"):
                assert int(getattr(self.dut, name).value) == 0, f"{name} high in reset"
        self.dut.i_rst_n.value = 1
        self.in_reset = False

    # TRAFFIC API
    def send(self, packet):
        self.rx_queue.append(packet)

    def rb_write_context(self, vi, enable, pdid, asid, base, log2):
        data = bytearray(64)
        ctrl = enable | (pdid << 16) | (asid << 32)
        data[0:8] = ctrl.to_bytes(8, "little")
        data[16:24] = (log2 << 8).to_bytes(8, "little")
        data[24:32] = base.to_bytes(8, "little")
        self.rb_queue.append((1, RB_CONTEXT, vi, int.from_bytes(data, "little"), (1 << 64) - 1))

    def rb_write_head(self, vi, head, strobes=0xFF):
        self.rb_queue.append((1, RB_MBX, vi, head, strobes))

    def rb_read(self, vi):
        self.rb_queue.append((0, RB_MBX, vi, 0, 0))

    def release_b(self, address, fault=0):
        """Send the held B response of the write to this slot address."""
        for entry in self.b_held:
            if entry[3] == address:
                self.b_held.remove(entry)
                entry[0] = self.cycle + 1
                entry[2] = fault
                self.b_pending.append(entry)
                return
        raise AssertionError(f"no held write at {address:#x}")

    def held_addresses(self):
        return [entry[3] for entry in self.b_held]

    # ONE CYCLE
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        assert self.limit == 0 or self.cycle < self.limit, f"watchdog: cycle {self.cycle}"
        c = self.cycle
        dut.i_time.value = c & 0xFFFFFFFF
        dut.i_cfg.value = cfg_value(*self.cfg)

        # Outputs of this cycle, from registers
        rx_ready = int(dut.o_rx_ready.value)
        ans_valid = int(dut.o_ans_valid.value)
        aw_valid = int(dut.o_aw_valid.value)
        w_valid = int(dut.o_w_valid.value)
        if aw_valid and not self.prev_aw_valid:
            self.aw_valid_rise.append(c)
        self.prev_aw_valid = aw_valid
        if aw_valid and self.aw_since is None:
            self.aw_since = c
        ecc = unpack(int(dut.o_ecc.value), ECC_LAYOUT)
        self.ecc_corrected += ecc["corrected"]
        if ecc["corrected"]:
            self.ecc_corrected_at.append((c, ecc["corrected"]))
        self.ecc_uncorrected += ecc["uncorrected"]
        if ecc["uncorrected"]:
            self.ecc_logged.append((c, ecc["ram"], ecc["index"], ecc["disable_vi"]))
        ctr = int(dut.o_ctr.value)
        for name, bit in CTR.items():
            if (ctr >> bit) & 1:
                self.counters[name] += 1
        if int(dut.o_log_valid.value):
            self.logs.append(unpack(int(dut.o_log.value), LOG_LAYOUT))

        # Register bus responses, two cycles after each request
        while self.rb_inflight and self.rb_inflight[0][0] + 2 == c:
            req = self.rb_inflight.popleft()
            rsp = int(dut.o_rb_rsp.value)
            self.rb_results.append((req, rsp >> 512, rsp & ((1 << 512) - 1)))
        dut.i_rb_req.value = 0
        if self.rb_queue:
            write, region, vi, data, strb = self.rb_queue.popleft()
            dut.i_rb_req.value = pack([
                (1, 1), (write, 1), (1, 1), (region, 4), (vi, 8), (0, 2), (0, 6), (data, 512),
                (strb, 64)])
            self.rb_inflight.append((c, write, region, vi, data, strb))

        # Teardown pulse
        dut.i_teardown.value = 0
        if self.teardown is not None:
            dut.i_teardown.value = (1 << 8) | self.teardown
            for observer in self.observers:
                observer("teardown", self.teardown)
            self.teardown = None

        # Packet source
        if self.rx_current is None and self.rx_queue and self.rng.random() >= self.rx_gap:
            self.rx_current = self.rx_queue.popleft()
            self.rx_flit = 0
        packet = self.rx_current
        if packet is not None:
            head = self.rx_flit == 0
            tail = not head or not packet.payload
            data = packet.head_flit() if head else packet.payload_flit()
            dut.i_rx_valid.value = 1
            dut.i_rx_flit.value = (int(head) << 513) | (int(tail) << 512) | data
            arrival = packet.arrival if packet.arrival is not None else c
            dut.i_rx_arrival.value = arrival & 0xFFFFFFFF
            if rx_ready:
                if head:
                    packet.head_cycle = c
                    packet.arrival = arrival
                if tail:
                    packet.tail_cycle = c
                    self.verdicts[c + VERDICT_LATENCY] = packet.verdict_ok
                    self.rx_current = None
                    for observer in self.observers:
                        observer("tail", packet)
                else:
                    self.rx_flit += 1
        else:
            dut.i_rx_valid.value = 0
        verdict = self.verdicts.pop(c, None)
        dut.i_verdict_valid.value = int(verdict is not None)
        dut.i_verdict_ok.value = int(bool(verdict))

        # Answer sink
        ans_ready = int(self.rng.random() < self.ans_ready_p)
        dut.i_ans_ready.value = ans_ready
        if ans_valid and ans_ready:
            answer = unpack(int(dut.o_ans.value), ANSWER_LAYOUT)
            answer["cycle"] = c
            self.answers.append(answer)
            for observer in self.observers:
                observer("answer", answer)

        # Memory client
        aw_ready = int(self.rng.random() < self.aw_ready_p)
        w_ready = int(self.rng.random() < self.w_ready_p)
        dut.i_aw_ready.value = aw_ready
        dut.i_w_ready.value = w_ready
        if aw_valid and aw_ready:
            aw = unpack(int(dut.o_aw.value), AW_LAYOUT)
            aw["valid_cycle"] = self.aw_since
            self.aw_since = None
            assert aw["tag"] not in self.aw_seen, f"tag {aw['tag']} reused before its B"
            self.aw_seen[aw["tag"]] = c
            self.aw_fifo.append((c, aw))
        if w_valid and w_ready:
            beat = int(dut.o_w.value)
            strb = (beat >> 1) & ((1 << 64) - 1)
            assert strb == (1 << 64) - 1 and beat & 1, "slot write must be one full beat"
            self.w_fifo.append((c, (beat >> 65).to_bytes(64, "little")))
        self.pair_writes()

        # Write responses, in any order once due
        dut.i_b_valid.value = 0
        due = [entry for entry in self.b_pending if entry[0] <= c]
        if due:
            entry = self.rng.choice(due)
            self.b_pending.remove(entry)
            _, tag, fault, address = entry
            dut.i_b_valid.value = 1
            dut.i_b.value = (tag << 2) | fault
            self.aw_seen.pop(tag, None)
            self.b_sent.append((c, tag, fault, address))
            for observer in self.observers:
                observer("b", (tag, fault, address))

    def pair_writes(self):
        """Join AW and W of one slot write; both come in slot order."""
        while self.aw_fifo and self.w_fifo:
            aw_cycle, aw = self.aw_fifo.popleft()
            w_cycle, data = self.w_fifo.popleft()
            done = max(aw_cycle, w_cycle)
            fault = self.fault_slots.pop(aw["addr"], 0)
            record = {"cycle": done, "aw_cycle": aw_cycle, "aw_valid_cycle": aw["valid_cycle"],
                      "addr": aw["addr"], "data": data,
                      "tag": aw["tag"], "asid": aw["asid"], "fault": fault}
            self.writes.append(record)
            for observer in self.observers:
                observer("write", record)
            lo, hi = self.b_latency
            entry = [done + self.rng.randint(lo, hi), aw["tag"], fault, aw["addr"]]
            (self.b_held if self.b_hold else self.b_pending).append(entry)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        raise AssertionError(f"watchdog: {what} not seen within {limit} cycles")

    async def drain(self, limit=2000):
        """Run until every packet, write and answer has left."""
        def idle():
            return (not self.rx_queue and self.rx_current is None and not self.verdicts
                    and not self.b_pending and not self.aw_seen and not self.b_held
                    and not self.rb_queue and not self.rb_inflight
                    and not int(self.dut.o_ans_valid.value))
        await self.wait_for(idle, limit, "idle")
        await self.run(12)
