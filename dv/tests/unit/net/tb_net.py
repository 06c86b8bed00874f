"""kh_net testbench: stream drivers, a fabric partner model and a path model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

NUM_VC = 2
# RX queues at the port to kh_fmt: VC0, VC1 data packets, VC1 answers
RX_QUEUES = 3
ANSWER_QUEUE = 2
ACK, NACK = 6, 7
CREDITS = 64
CREDIT_DELAY = 24
FLIT_MASK = (1 << 512) - 1
TIME_MASK = (1 << 32) - 1

CFG_FIELDS = (
    ("node_id", 16),
    ("incarnation", 16),
    ("timeout", 24),
    ("backoff_base", 24),
    ("backoff_max", 4),
    ("retry_limit", 4),
    ("lifetime", 32),
    ("fabric_lat", 24),
    ("rx_hold", 24),
    ("read_timeout", 32),
    ("path_fail_cnt", 8),
    ("path_holddown", 24),
    ("path_enable", 16),
    ("drain", 24),
    ("lifetime_written", 1),
)

SIDE_FIELDS = (
    ("nflits", 5),
    ("tracked", 1),
    ("tag", 32),
    ("mbx", 1),
    ("first_time", 32),
    ("first", 1),
    ("req_time", 25),
)
REQ_MASK = (1 << 25) - 1
# DRAIN once the quiet time after a reset is over, so the copy age bound D / 2 is far away
RUN_DRAIN = 1 << 22


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), name
        word = (word << width) | value
    return word


def default_cfg(**changes):
    cfg = {
        "lifetime": 1_000_000,
        "fabric_lat": 4096,
        "rx_hold": 2048,
        "path_fail_cnt": 3,
        "path_holddown": 200,
        "path_enable": 0xFFFF,
        "run_drain": RUN_DRAIN,
    }
    cfg.update(changes)
    return cfg


class Packet:
    def __init__(self, stream, nflits, tag, tracked, mbx=False, first=False, first_time=0, req_time=None):
        self.stream = stream
        self.nflits = nflits
        self.tag = tag
        self.tracked = tracked
        self.mbx = mbx
        self.first = first
        self.first_time = first_time
        self.req_time = req_time  # None: the cycle its head is first offered, as kh_fmt stamps it
        self.flits = [random.getrandbits(512) for _ in range(nflits)]
        self.vc = 0 if stream == "vc0" else 1

    def side(self):
        return pack(
            SIDE_FIELDS,
            {
                "nflits": self.nflits,
                "tracked": int(self.tracked),
                "tag": self.tag,
                "mbx": int(self.mbx),
                "first_time": self.first_time,
                "first": int(self.first),
                "req_time": (self.req_time or 0) & REQ_MASK,
            },
        )


class StreamDriver:
    """Offers packets flit by flit, with random gaps between flits when asked."""

    def __init__(self, dut, name, gap=0.0):
        self.valid = getattr(dut, f"i_{name}_valid")
        self.ready = getattr(dut, f"o_{name}_ready")
        self.flit = getattr(dut, f"i_{name}_flit")
        self.side = getattr(dut, f"i_{name}_side")
        self.queue = deque()
        self.gap = gap
        self.index = 0
        self.accepted = []  # (packet, cycle of head acceptance)
        self.valid.value = 0

    def pending(self):
        return bool(self.queue)

    def drive(self, cycle):
        """Drive this cycle's flit, and take it as accepted at the next edge when ready is high."""
        if not self.queue or random.random() < self.gap:
            self.valid.value = 0
            return
        packet = self.queue[0]
        head = int(self.index == 0)
        if head and packet.req_time is None:
            packet.req_time = cycle
        tail = int(self.index == packet.nflits - 1)
        self.valid.value = 1
        self.flit.value = (head << 513) | (tail << 512) | packet.flits[self.index]
        self.side.value = packet.side() if head else 0
        # o_ready does not depend on valid, so its value now holds for the coming edge
        if int(self.ready.value):
            if head:
                self.accepted.append((packet, cycle))
            self.index += 1
            if self.index == packet.nflits:
                self.queue.popleft()
                self.index = 0


class Tb:
    def __init__(self, dut, num_path, cfg=None):
        self.dut = dut
        self.num_path = num_path
        self.cycle = 0
        self.streams = {name: StreamDriver(dut, name) for name in ("ans", "vc0", "vc1")}
        # Fabric partner, TX side
        self.credit_hold = False
        self.credit_returns = deque()  # (cycle, vc)
        self.tx_outstanding = [0, 0]
        self.tx_flits = []  # (cycle, vc, head, tail, data)
        self.tx_open = [None, None]  # flits of the packet being received per VC
        self.tx_packets = []  # (cycle of head, vc, flits)
        self.departs = []
        self.dropped = 0  # copies dropped for their age, which report a plain departure
        self.ctr_totals = {}
        # Fabric partner, RX side
        self.rx_credit = [CREDITS, CREDITS]
        self.rx_send = [deque(), deque()]  # (head, tail, data) per VC
        self.rx_sent = [deque(), deque(), deque()]  # (cycle, head, tail, data, arrival) per RX queue
        self.rx_ready_prob = 1.0
        self.rx_ready_queue = [None] * RX_QUEUES  # per-queue ready probability over rx_ready_prob
        self.rx_received = [[], []]  # per VC
        self.rx_latency = []
        self.rx_latency_queue = [[], [], []]
        self.rx_open_arrival = [None, None]
        self.vc1_answer = False  # VC1 packet being sent is an ACK or NACK
        self.rx_owed = [0, 0]  # flits taken by kh_fmt and not yet credited
        # kh_rel hold of VC1, and what crossed the buffer while it was high
        self.vc1_hold = 0
        self.vc1_hold_prev = 0
        self.vc1_offered = [False, False]  # a flit of a VC1 queue was shown and not taken last cycle
        self.owed_at_hold = 0
        self.after_quiet = False  # run_drain replaces drain from the second cycle after a reset
        self.release_cycle = 0
        self.held_pops = []  # cycles of VC1 flits taken while held
        self.held_credits = 0  # VC1 credits returned for flits taken while held
        self.set_cfg(cfg or default_cfg())
        dut.i_tx_credit.value = 0
        dut.i_rx_valid.value = 0
        dut.i_rx_vc.value = 0
        dut.i_rx_head.value = 0
        dut.i_rx_tail.value = 0
        dut.i_rx_data.value = 0
        dut.i_rx_ready.value = 0
        dut.i_rx_answer_ready.value = 0
        dut.i_vc1_hold.value = 0
        dut.i_path_req.value = 0
        dut.i_path_avoid_valid.value = 0
        dut.i_path_avoid.value = 0
        dut.i_path_rpt_valid.value = 0
        dut.i_path_rpt.value = 0
        dut.i_log_ready.value = 1
        dut.i_time.value = 0
        for name in ("ans", "vc0", "vc1"):
            getattr(dut, f"i_{name}_flit").value = 0
            getattr(dut, f"i_{name}_side").value = 0

    def set_cfg(self, cfg):
        self.cfg = cfg
        value = dict(cfg)
        if self.after_quiet and cfg.get("run_drain") is not None:
            value["drain"] = cfg["run_drain"]
        self.dut.i_cfg.value = pack(CFG_FIELDS, value)

    @property
    def limit(self):
        return (self.cfg["lifetime"] - self.cfg["fabric_lat"] - self.cfg["rx_hold"]) & TIME_MASK

    async def start(self):
        # The first clock edge comes before scheduled writes, so reset is written at once
        self.dut.i_rst_n.value = Immediate(0)
        self.dut.i_rx_rst_n.value = Immediate(0)
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        # The clock may also start high, so the reset checks wait for an edge in reset
        await RisingEdge(self.dut.i_clk)
        await self.reset()

    async def reset(self, cycles=3):
        # The link partner is reset with the NIC, so it drops its returns and flits
        self.dut.i_rst_n.value = 0
        self.dut.i_rx_rst_n.value = 0
        self.after_quiet = False
        self.set_cfg(self.cfg)
        self.dut.i_tx_credit.value = 0
        self.dut.i_rx_valid.value = 0
        for stream in self.streams.values():
            stream.valid.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            self.dut.i_time.value = self.cycle & TIME_MASK
            self.check_reset_outputs()
        self.tx_outstanding = [0, 0]
        self.credit_returns.clear()
        self.tx_open = [None, None]
        self.rx_credit = [CREDITS, CREDITS]
        for queue in range(RX_QUEUES):
            self.rx_sent[queue].clear()
        self.rx_open_arrival = [None, None]
        self.vc1_answer = False
        self.rx_owed = [0, 0]
        self.vc1_offered = [False, False]
        for stream in self.streams.values():
            stream.index = 0
        self.dut.i_rst_n.value = 1
        self.dut.i_rx_rst_n.value = 1
        self.release_cycle = self.cycle

    def check_reset_outputs(self):
        dut = self.dut
        for name in ("o_tx_valid", "o_ans_ready", "o_vc0_ready", "o_vc1_ready", "o_depart_valid", "o_log_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        assert int(dut.o_rx_credit.value) == 0
        assert int(dut.o_rx_valid.value) == 0
        assert int(dut.o_rx_answer_valid.value) == 0

    def add_ctr(self):
        value = int(self.dut.o_ctr.value)
        for bit in (3, 4, 18, 32):
            if (value >> bit) & 1:
                self.ctr_totals[bit] = self.ctr_totals.get(bit, 0) + 1

    async def step(self):
        """One cycle: sample outputs at the falling edge, check, then drive the next inputs."""
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        dut = self.dut
        assert int(dut.i_rst_n.value) == 1
        self.dut.i_time.value = self.cycle & TIME_MASK
        if not self.after_quiet and self.cycle >= self.release_cycle + 2:
            self.after_quiet = True
            self.set_cfg(self.cfg)
        self.add_ctr()
        self.monitor_tx()
        self.monitor_rx_credit()
        # Credits back to the NIC after the round trip, unless the partner holds them
        returns = 0
        while not self.credit_hold and self.credit_returns and self.credit_returns[0][0] <= self.cycle:
            _, vc = self.credit_returns.popleft()
            if returns & (1 << vc):
                self.credit_returns.appendleft((self.cycle + 1, vc))
                break
            returns |= 1 << vc
            self.tx_outstanding[vc] -= 1
        dut.i_tx_credit.value = returns
        for stream in self.streams.values():
            stream.drive(self.cycle)
        self.vc1_hold_prev = int(dut.i_vc1_hold.value)
        if self.vc1_hold and not self.vc1_hold_prev:
            self.owed_at_hold = self.rx_owed[1]
        dut.i_vc1_hold.value = self.vc1_hold
        # o_rx_valid follows the hold combinationally, so let it settle before sampling
        await Timer(1, unit="ns")
        self.drive_rx()

    def monitor_tx(self):
        dut = self.dut
        if int(dut.o_depart_valid.value):
            raw = int(dut.o_depart.value)
            self.departs.append(
                {"tag": raw >> 33, "expired": (raw >> 32) & 1, "time": raw & TIME_MASK, "cycle": self.cycle}
            )
        if not int(dut.o_tx_valid.value):
            return
        vc = int(dut.o_tx_vc.value)
        head = int(dut.o_tx_head.value)
        tail = int(dut.o_tx_tail.value)
        data = int(dut.o_tx_data.value)
        self.tx_flits.append((self.cycle, vc, head, tail, data))
        self.tx_outstanding[vc] += 1
        assert self.tx_outstanding[vc] <= CREDITS, f"VC{vc} flit sent without a credit"
        self.credit_returns.append((self.cycle + CREDIT_DELAY, vc))
        if head:
            assert self.tx_open[vc] is None, f"VC{vc} head inside a packet"
            self.tx_open[vc] = (self.cycle, self.tx_outstanding[vc] - 1, [])
        assert self.tx_open[vc] is not None, f"VC{vc} flit outside a packet"
        self.tx_open[vc][2].append(data)
        if tail:
            start, outstanding_before, flits = self.tx_open[vc]
            # The whole packet was covered by credits held when its head left
            assert outstanding_before + len(flits) <= CREDITS
            self.tx_packets.append((start, vc, flits))
            self.tx_open[vc] = None

    def drive_rx(self):
        dut = self.dut
        dut.i_rx_valid.value = 0
        order = [0, 1] if random.random() < 0.5 else [1, 0]
        ready_vcs = [vc for vc in order if self.rx_send[vc] and self.rx_credit[vc] > 0]
        if ready_vcs:
            vc = ready_vcs[0]
            head, tail, data = self.rx_send[vc][0]
            if True:
                self.rx_send[vc].popleft()
                self.rx_credit[vc] -= 1
                dut.i_rx_valid.value = 1
                dut.i_rx_vc.value = vc
                dut.i_rx_head.value = head
                dut.i_rx_tail.value = tail
                dut.i_rx_data.value = data
                arrival = self.cycle if head else self.rx_open_arrival[vc]
                if head:
                    self.rx_open_arrival[vc] = self.cycle
                self.rx_sent[self.queue_of(vc, head, data)].append((self.cycle, head, tail, data, arrival))
        ready = 0
        for queue in range(RX_QUEUES):
            prob = self.rx_ready_queue[queue]
            if random.random() < (self.rx_ready_prob if prob is None else prob):
                ready |= 1 << queue
        dut.i_rx_ready.value = ready & 3
        dut.i_rx_answer_ready.value = ready >> ANSWER_QUEUE
        self.monitor_rx(ready)

    def queue_of(self, vc, head, data):
        """VC1 heads are queued by opcode (byte 0), and the flits after a head follow it."""
        if vc == 0:
            return 0
        if head:
            self.vc1_answer = (data & 0xFF) in (ACK, NACK)
        return ANSWER_QUEUE if self.vc1_answer else 1

    def monitor_rx_credit(self):
        credit = int(self.dut.o_rx_credit.value)
        # A credit shows one cycle after its flit left, so judge it by the hold of that cycle
        if (credit >> 1) & 1 and self.vc1_hold_prev:
            self.held_credits += 1
        for vc in range(NUM_VC):
            if (credit >> vc) & 1:
                self.rx_credit[vc] += 1
                self.rx_owed[vc] -= 1
                assert self.rx_owed[vc] >= 0, f"VC{vc} credit for no flit"
                assert self.rx_credit[vc] <= CREDITS, f"VC{vc} credit returned twice"

    def monitor_rx(self, ready):
        """A flit shown now with ready driven high leaves the buffer at the next edge."""
        dut = self.dut
        valid = int(dut.o_rx_valid.value) | int(dut.o_rx_answer_valid.value) << ANSWER_QUEUE
        for queue in (1, ANSWER_QUEUE):
            shown = bool((valid >> queue) & 1)
            taken = shown and bool((ready >> queue) & 1)
            if self.vc1_hold and not self.vc1_offered[queue - 1]:
                assert not shown, f"new flit of RX queue {queue} offered while VC1 is held"
            if self.vc1_hold and taken:
                self.held_pops.append(self.cycle)
            self.vc1_offered[queue - 1] = shown and not taken
        for queue in range(RX_QUEUES):
            if (valid >> queue) & 1 and (ready >> queue) & 1:
                vc = min(queue, 1)
                if queue == ANSWER_QUEUE:
                    flit = int(dut.o_rx_answer_flit.value)
                else:
                    flit = int(dut.o_rx_flit[queue].value)
                    arrival = int(dut.o_rx_arrival[queue].value)
                assert self.rx_sent[queue], f"RX queue {queue} flit out of nothing"
                sent_cycle, head, tail, data, expected_arrival = self.rx_sent[queue].popleft()
                got = (flit >> 513, (flit >> 512) & 1, flit & FLIT_MASK)
                assert got == (head, tail, data), f"RX queue {queue} flit mismatch"
                if queue != ANSWER_QUEUE:
                    assert arrival == expected_arrival, f"VC{vc} arrival {arrival} != {expected_arrival}"
                self.rx_received[vc].append(sent_cycle)
                self.rx_owed[vc] += 1
                self.rx_latency.append(self.cycle - sent_cycle)
                self.rx_latency_queue[queue].append(self.cycle - sent_cycle)

    async def run_until(self, done, limit, name):
        for _ in range(limit):
            await self.step()
            if done():
                return
        raise AssertionError(f"{name}: watchdog expired after {limit} cycles")

    def tx_idle(self):
        accepted = sum(len(stream.accepted) for stream in self.streams.values())
        expired = sum(d["expired"] for d in self.departs)
        return (
            not any(stream.pending() for stream in self.streams.values())
            and self.tx_open == [None, None]
            and accepted == len(self.tx_packets) + expired + self.dropped
        )

    async def drain_credits(self):
        await self.run_until(lambda: self.tx_outstanding == [0, 0], 200, "credit return")

    def check_stream_order(self):
        """Each stream's packets leave in order, whole and unchanged, on the right VC."""
        sent = {"ans": [], "vc0": [], "vc1": []}
        by_data = {}
        for name, stream in self.streams.items():
            for packet, _ in stream.accepted:
                by_data[(packet.vc, tuple(packet.flits))] = name
        for start, vc, flits in self.tx_packets:
            name = by_data.get((vc, tuple(flits)))
            assert name is not None, f"unknown packet on VC{vc} at {start}"
            sent[name].append(tuple(flits))
        return sent


class PathModel:
    """Path choice and health from the specification, checked against o_path_id."""

    def __init__(self, num_path, cfg):
        self.num_path = num_path
        self.cfg = cfg
        self.pointer = 0
        self.state = ["ok"] * num_path
        self.count = [0] * num_path
        self.hold = [0] * num_path
        self.before = list(self.state)

    def enabled(self):
        return [(self.cfg["path_enable"] >> p) & 1 == 1 for p in range(self.num_path)]

    def failed(self):
        return [s != "ok" for s in self.state]

    def choose(self, avoid):
        enabled = self.enabled()
        healthy = [e and not f for e, f in zip(enabled, self.failed())]
        usable = healthy if any(healthy) else enabled
        probes = [enabled[p] and self.state[p] == "probe" and p != avoid for p in range(self.num_path)]
        if any(probes) and any(healthy):
            return probes.index(True), True
        candidates = [u and p != avoid for p, u in enumerate(usable)]
        if not any(candidates):
            candidates = usable
        for step in range(self.num_path):
            p = (self.pointer + step) % self.num_path
            if candidates[p]:
                return p, False
        return 0, False

    def take(self, path, probe):
        self.pointer = (path + 1) % self.num_path
        if probe:
            self.state[path] = "probing"

    def tick(self):
        for p in range(self.num_path):
            if self.state[p] == "failed":
                if self.hold[p] == 0:
                    self.state[p] = "probe"
                else:
                    self.hold[p] -= 1

    def report(self, path, timeout):
        state = self.before[path]
        if not timeout:
            self.count[path] = 0
            if state == "probing":
                self.state[path] = "ok"
            return False
        if state == "ok":
            if self.count[path] + 1 >= self.cfg["path_fail_cnt"]:
                self.state[path] = "failed"
                self.hold[path] = self.cfg["path_holddown"]
                self.count[path] = 0
                return True
            self.count[path] += 1
        elif state == "probing":
            self.state[path] = "failed"
            self.hold[path] = self.cfg["path_holddown"]
            return True
        return False
