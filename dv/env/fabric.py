import bisect
import heapq
import logging
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotb.utils import get_sim_time

from .packet import (
    RX_CREDITS,
    Nack,
    Opcode,
    bytes_to_head,
    describe,
    flit_to_bytes,
    opcode_vc,
    packet_class,
    packet_flit_count,
    parse_packet,
)

NUM_VC = 2

FABRIC_PORTS = (
    "o_tx_valid",
    "o_tx_vc",
    "o_tx_head",
    "o_tx_tail",
    "o_tx_data",
    "i_tx_credit",
    "i_rx_valid",
    "i_rx_vc",
    "i_rx_head",
    "i_rx_tail",
    "i_rx_data",
    "o_rx_credit",
)


class ProtocolError(AssertionError):
    pass


@dataclass
class Packet:
    """One packet as seen by the fabric, from its first flit to its fate."""

    seq: int
    src: int  # port index, None for an injected packet
    vc: int
    head: dict
    epoch: int = 0  # sender reset epoch
    flits: list = field(default_factory=list)
    send_cycles: list = field(default_factory=list)
    arrivals: list = field(default_factory=list)
    dst: int = None  # port index, None when unroutable
    path: int = 0
    fate: str = "in flight"  # delivered, dropped, killed, unroutable, truncated, reset
    corrupted: bool = False
    crc_ok: bool = None  # as sent
    complete: bool = False
    duplicate_of: int = None
    next_flit: int = 0
    deliver_cycles: list = field(default_factory=list)
    marks: list = None  # (head, tail) of each flit of a raw injection, which no hook sees
    dropped_cycle: int = None  # a held packet dropped by discard()

    @property
    def opcode(self):
        return self.head["opcode"]

    @property
    def head_cycle(self):
        return self.send_cycles[0] if self.send_cycles else None

    @property
    def tail_cycle(self):
        return self.send_cycles[-1] if self.complete else None

    @property
    def delivered_head_cycle(self):
        return self.deliver_cycles[0] if self.deliver_cycles else None

    @property
    def delivered_tail_cycle(self):
        return self.deliver_cycles[-1] if self.fate == "delivered" else None

    def parsed(self):
        """(head, payload, crc_ok) of the flits as delivered."""
        return parse_packet(self.flits)

    def __str__(self):
        return f"#{self.seq} {describe(self.head)} src {self.src} dst {self.dst} {self.fate}"


class _Port:
    def __init__(self, pins, reset):
        self.pins = {name: pins(name) for name in FABRIC_PORTS}
        self.reset = reset
        self.credits = [RX_CREDITS] * NUM_VC  # sender credits the NIC should hold
        self.credit_pulse = [0] * NUM_VC  # pulses driven at the last edge
        self.credit_due = [deque() for _ in range(NUM_VC)]
        self.open = [None] * NUM_VC  # packet being received from this sender
        self.gate = [RX_CREDITS] * NUM_VC  # space in this receiver's buffer
        self.owners = [deque() for _ in range(NUM_VC)]  # sender of each buffered flit
        self.queued = [[] for _ in range(NUM_VC)]  # packets heading here
        self.active = [None] * NUM_VC
        self.hold_until = 0
        self.last_vc = 1
        self.in_reset = False
        self.epoch = 0  # advances at each reset, so stale credits are not returned
        self.withheld = [False] * NUM_VC  # credits toward this sender kept back
        self.flit_cycles = []  # cycle of every flit sent, in order
        self.flit_packets = []  # sequence number of the packet of each
        self.credit_log = [[(0, RX_CREDITS)] for _ in range(NUM_VC)]  # (cycle, credits held) at each change


class Fabric:
    """Router model joining kh_nic fabric ports with credits, delay, loss and checks."""

    def __init__(
        self,
        clock,
        pins,
        node_ids=None,
        resets=None,
        seed=1,
        round_trip=24,
        forward_delay=None,
        strict=True,
        period_ps=2500,
        name="fabric",
    ):
        self.clock = clock
        self.period_ps = period_ps
        self.log = logging.getLogger(f"cocotb.{name}")
        self.rng = random.Random(seed)
        resets = resets or [None] * len(pins)
        self.ports = [_Port(p, r) for p, r in zip(pins, resets)]
        self.node_ids = list(node_ids) if node_ids is not None else list(range(len(pins)))
        self.round_trip = round_trip
        self.forward_delay = forward_delay if forward_delay is not None else round_trip // 2
        self.strict = strict
        self.violations = []
        self.resend = ResendCheck(self)

        # Knobs
        self.drop_prob = {"request": 0.0, "answer": 0.0, "read": 0.0}
        self.corrupt_prob = 0.0
        self.path_delay = {}
        self.path_jitter = {}
        self.killed_paths = {}
        self.intercept = None
        self.max_extra_delay = 0

        # Log
        self.packets = []
        self.by_seq = {}  # sequence number -> packet
        self.on_send = []
        self.on_deliver = []
        self.event = Event()
        self._seq = 0
        self._last_arrival = {}
        self._timers = []
        self._timer_seq = 0
        self._task = None

    # CONTROL

    @property
    def back_delay(self):
        return max(1, self.round_trip - self.forward_delay)

    def start(self):
        for port in self.ports:
            self._drive_idle(port)
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def cycle(self):
        return int(get_sim_time("ps")) // self.period_ps

    def kill_path(self, path, from_cycle=None):
        """Drop every packet whose head leaves on path from from_cycle on."""
        self.killed_paths[path] = self.cycle() if from_cycle is None else from_cycle

    def revive_path(self, path):
        self.killed_paths.pop(path, None)

    def hold(self, port, cycles):
        """Deliver nothing to port for the given number of cycles."""
        self.ports[port].hold_until = max(self.ports[port].hold_until, self.cycle() + cycles + 1)

    def release(self, port):
        """End a hold of port at once."""
        self.ports[port].hold_until = 0

    def discard(self, packet, at=None):
        """Drop a packet that is still held in the fabric, now or at cycle at, as if lost there."""
        if at is not None and at > self.cycle():
            self._timer(at, lambda: self.discard(packet))
            return
        if packet.fate != "in flight" or packet.next_flit:
            self._violation(f"cannot discard {packet}, already {packet.fate} or being delivered")
            return
        now = self.cycle()
        packet.fate = "dropped"
        packet.dropped_cycle = now
        queued = self.ports[packet.dst].queued[packet.vc]
        if packet in queued:
            queued.remove(packet)
        self._release_sender(packet, now)

    def withhold_credits(self, port, vcs=(0, 1)):
        """Return no credit to a sender on the given VCs until give_credits."""
        for vc in vcs:
            self.ports[port].withheld[vc] = True

    def give_credits(self, port):
        """Return every credit kept back from a sender, at the usual pace of one per cycle."""
        self.ports[port].withheld = [False] * NUM_VC

    def port_of_node(self, node):
        try:
            return self.node_ids.index(node)
        except ValueError:
            return None

    def inject(self, dst, flits, vc=None, delay=1):
        """Deliver a packet that no NIC sent (for malformed or replayed traffic)."""
        head = bytes_to_head(flit_to_bytes(flits[0]))
        vc = vc if vc is not None else opcode_vc(head["opcode"])
        packet = self._new_packet(None, vc, head)
        packet.dst = dst
        packet.path = head["path"]
        now = self.cycle()
        for k, flit in enumerate(flits):
            packet.flits.append(flit)
            packet.send_cycles.append(now)
            packet.arrivals.append(now + delay + k)
        packet.complete = True
        _, _, packet.crc_ok = parse_packet(flits)
        self.ports[dst].queued[vc].append(packet)
        return packet

    def inject_raw(self, dst, vc, flits, marks, delay=1):
        """Deliver flits with the given head and tail bits, framed or not, on one VC."""
        packet = self._new_packet(None, vc, bytes_to_head(flit_to_bytes(flits[0])))
        packet.dst = dst
        packet.marks = list(marks)
        now = self.cycle()
        for k, flit in enumerate(flits):
            packet.flits.append(flit)
            packet.send_cycles.append(now)
            packet.arrivals.append(now + delay + k)
        packet.complete = True
        self.ports[dst].queued[vc].append(packet)
        return packet

    def drive_now(self, dst, vc, flit, head=True, tail=True):
        """Put one flit on a port's receive pins at once, outside the delivery loop.

        Called after the delivery loop has run for this edge (in the ReadWrite
        phase), so it overrides the idle drive. Used for a flit in the first
        cycle after a reset, which the loop cannot time.
        """
        port = self.ports[dst]
        port.gate[vc] -= 1
        port.owners[vc].append((None, port.epoch))
        pins = port.pins
        pins["i_rx_valid"].value = 1
        pins["i_rx_vc"].value = vc
        pins["i_rx_head"].value = int(head)
        pins["i_rx_tail"].value = int(tail)
        pins["i_rx_data"].value = flit

    # QUERIES

    def sent(self, src=None, opcode=None, after=None, pred=None):
        out = []
        for p in self.packets:
            if p.src is None or not p.send_cycles:
                continue
            if src is not None and p.src != src:
                continue
            if opcode is not None and p.opcode != opcode:
                continue
            if after is not None and p.head_cycle < after:
                continue
            if pred is not None and not pred(p):
                continue
            out.append(p)
        return out

    def delivered(self, dst=None, opcode=None, after=None, pred=None):
        out = []
        for p in self.packets:
            if p.fate != "delivered":
                continue
            if dst is not None and p.dst != dst:
                continue
            if opcode is not None and p.opcode != opcode:
                continue
            if after is not None and p.delivered_head_cycle < after:
                continue
            if pred is not None and not pred(p):
                continue
            out.append(p)
        return out

    def quiet(self):
        """True when no packet is in flight and every credit has been returned."""
        for port in self.ports:
            if any(port.credit_due) or any(port.open) or any(port.active) or any(port.queued):
                return False
        return True

    def first_tx_head(self, src, after, opcode=None):
        """Cycle of the first head flit sent by src at or after a cycle, or None."""
        cycles = [p.head_cycle for p in self.sent(src=src, opcode=opcode, after=after)]
        return min(cycles) if cycles else None

    async def wait_for(self, pred, timeout=100000):
        """Wait until pred() is true, checked after every packet event."""
        deadline = self.cycle() + timeout
        while not pred():
            if self.cycle() >= deadline:
                raise TimeoutError(f"fabric condition not met within {timeout} cycles")
            self.event.clear()
            await self.event.wait()
        return True

    # CHECKS

    def _violation(self, text):
        message = f"fabric cycle {self.cycle()}: {text}"
        self.violations.append(message)
        self.log.error(message)
        if self.strict:
            raise ProtocolError(message)

    # MAIN LOOP

    async def _run(self):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            now = self.cycle()
            self._fire_timers(now)
            for index, port in enumerate(self.ports):
                if port.reset is not None and not int(port.reset.value):
                    # Outputs settle low one edge after reset is first sampled
                    if port.in_reset:
                        self._check_quiet(index, port)
                    if not port.in_reset:
                        self._reset_port(index, now)
                    port.in_reset = True
                    continue
                port.in_reset = False
                self._sample_tx(index, port, now)
                self._sample_rx_credit(index, port, now)
            for index, port in enumerate(self.ports):
                if port.in_reset:
                    self._drive_idle(port)
                    continue
                self._drive_credit(port, now)
                self._deliver(index, port, now)
            self.event.set()

    def _timer(self, when, action):
        self._timer_seq += 1
        heapq.heappush(self._timers, (when, self._timer_seq, action))

    def _fire_timers(self, now):
        while self._timers and self._timers[0][0] <= now:
            _, _, action = heapq.heappop(self._timers)
            action()

    def _check_quiet(self, index, port):
        if int(port.pins["o_tx_valid"].value):
            self._violation(f"port {index} o_tx_valid high during reset")
        if int(port.pins["o_rx_credit"].value):
            self._violation(f"port {index} o_rx_credit high during reset")

    def _reset_port(self, index, now):
        """The link partner resets with the NIC. Traffic toward it is lost."""
        for vc in range(NUM_VC):
            packet = self.ports[index].open[vc]
            if packet is not None:
                self._truncate(packet, now)
        for vc in range(NUM_VC):
            for owner, epoch in self.ports[index].owners[vc]:
                self._return_credit(owner, vc, now + self.back_delay, epoch)
            for packet in self.ports[index].queued[vc]:
                if packet.fate in ("in flight", "truncated"):
                    packet.fate = "reset"
                    self._release_sender(packet, now)
            active = self.ports[index].active[vc]
            if active is not None and active.fate in ("in flight", "truncated"):
                active.fate = "reset"
                self._release_sender(active, now, start=active.next_flit)
        port = self.ports[index]
        port.epoch += 1
        port.credits = [RX_CREDITS] * NUM_VC
        for vc in range(NUM_VC):
            port.credit_log[vc].append((now, RX_CREDITS))
        port.withheld = [False] * NUM_VC
        self.resend.reset_port(index)
        port.credit_pulse = [0] * NUM_VC
        port.credit_due = [deque() for _ in range(NUM_VC)]
        port.open = [None] * NUM_VC
        port.gate = [RX_CREDITS] * NUM_VC
        port.owners = [deque() for _ in range(NUM_VC)]
        port.queued = [[] for _ in range(NUM_VC)]
        port.active = [None] * NUM_VC
        port.hold_until = 0

    def _release_sender(self, packet, now, start=0):
        """Give back the sender credits of flits that will never reach a buffer."""
        for _ in packet.flits[start:]:
            self._return_credit(packet.src, packet.vc, now + self.back_delay, packet.epoch)
        packet.next_flit = len(packet.flits)

    def _return_credit(self, src, vc, when, epoch):
        if src is not None and self.ports[src].epoch == epoch:
            self.ports[src].credit_due[vc].append(when)

    # SENDER SIDE

    def _new_packet(self, src, vc, head):
        self._seq += 1
        epoch = self.ports[src].epoch if src is not None else 0
        packet = Packet(seq=self._seq, src=src, epoch=epoch, vc=vc, head=head)
        self.packets.append(packet)
        self.by_seq[packet.seq] = packet
        return packet

    def _sample_tx(self, index, port, now):
        pins = port.pins
        if not int(pins["o_tx_valid"].value):
            self._credit_update(port, now)
            return
        vc = int(pins["o_tx_vc"].value)
        is_head = int(pins["o_tx_head"].value)
        is_tail = int(pins["o_tx_tail"].value)
        data = int(pins["o_tx_data"].value)

        if port.credits[vc] <= 0:
            self._violation(f"port {index} sent a flit on VC{vc} without a credit")
        port.credits[vc] -= 1
        self._credit_update(port, now)
        port.credit_log[vc].append((now, port.credits[vc]))
        port.flit_cycles.append(now)

        packet = port.open[vc]
        if is_head:
            if packet is not None:
                self._violation(f"port {index} VC{vc} head flit inside packet #{packet.seq}")
                self._truncate(packet, now)
            packet = self._start_packet(index, vc, data, now)
            port.open[vc] = packet
        elif packet is None:
            self._violation(f"port {index} VC{vc} body flit outside a packet")
            self._return_credit(index, vc, now + self.round_trip, port.epoch)
            port.flit_packets.append(None)
            return
        else:
            self._add_flit(packet, data, now)

        port.flit_packets.append(packet.seq)

        if is_tail:
            port.open[vc] = None
            self._finish_packet(index, packet, now)

    def _credit_update(self, port, now):
        # A pulse driven after the last edge is seen by the NIC at this one
        for vc in range(NUM_VC):
            if port.credit_pulse[vc]:
                port.credits[vc] += port.credit_pulse[vc]
                port.credit_pulse[vc] = 0
                port.credit_log[vc].append((now, port.credits[vc]))

    def _start_packet(self, index, vc, data, now):
        head = bytes_to_head(flit_to_bytes(data))
        packet = self._new_packet(index, vc, head)
        packet.path = head["path"]
        packet.dst = self.port_of_node(head["dst_node"])
        if vc != opcode_vc(head["opcode"]):
            self._violation(f"port {index} sent {describe(head)} on VC{vc}")

        extra = 0
        action = self.intercept(packet) if self.intercept is not None else None
        if isinstance(action, tuple) and action[0] == "delay":
            extra = action[1]
            action = None
        if packet.dst is None:
            packet.fate = "unroutable"
        elif packet.path in self.killed_paths and now >= self.killed_paths[packet.path]:
            packet.fate = "killed"
        elif action == "drop" or self.rng.random() < self.drop_prob.get(packet_class(head["opcode"]), 0.0):
            packet.fate = "dropped"
        if action == "corrupt" or (action is None and self.rng.random() < self.corrupt_prob):
            packet.corrupted = True
            packet.corrupt_flit = self.rng.randrange(packet_flit_count(head))
            packet.corrupt_bit = self.rng.randrange(512)
        packet.duplicate = action == "duplicate"

        delay = self.forward_delay + self.path_delay.get(packet.path, 0) + extra
        jitter = self.path_jitter.get(packet.path, 0)
        if jitter:
            delay += self.rng.randint(0, jitter)
        arrival = now + max(1, delay)
        if not extra:
            # Packets on one path keep their order
            key = (index, packet.dst, packet.path, vc)
            arrival = max(arrival, self._last_arrival.get(key, -1) + 1)
            self._last_arrival[key] = arrival
        packet.head_arrival = arrival

        if packet.fate == "in flight":
            self.ports[packet.dst].queued[vc].append(packet)
        self._add_flit(packet, data, now)
        return packet

    def _add_flit(self, packet, data, now):
        position = len(packet.flits)
        if packet.corrupted and position == min(packet.corrupt_flit, packet_flit_count(packet.head) - 1):
            data ^= 1 << packet.corrupt_bit
        packet.flits.append(data)
        packet.send_cycles.append(now)
        packet.arrivals.append(packet.head_arrival + (now - packet.send_cycles[0]))
        if packet.fate not in ("in flight", "truncated"):
            self._return_credit(packet.src, packet.vc, now + self.round_trip, packet.epoch)

    def _finish_packet(self, index, packet, now):
        packet.complete = True
        if packet.corrupted and len(packet.flits) < packet_flit_count(packet.head):
            # A short packet never reached its chosen flit, so it travels clean
            packet.corrupted = False
        original = list(packet.flits)
        if packet.corrupted:
            original[packet.corrupt_flit] ^= 1 << packet.corrupt_bit
        head, _, packet.crc_ok = parse_packet(original)
        if not packet.crc_ok:
            self._violation(f"port {index} sent a packet with a bad CRC: {packet}")
        if len(packet.flits) != packet_flit_count(head):
            self._violation(
                f"port {index} sent {len(packet.flits)} flits, head announces {packet_flit_count(head)}: {packet}"
            )
        self.log.debug("sent %s", packet)
        self.resend.on_send(packet)
        for hook in self.on_send:
            hook(packet)
        if packet.duplicate and packet.fate == "in flight":
            copy = self.inject(packet.dst, original, vc=packet.vc, delay=packet.arrivals[-1] - now + 1)
            copy.duplicate_of = packet.seq

    def _truncate(self, packet, now):
        """Close a packet cut short by its sender: pad it so the receiver sees a framed packet."""
        packet.complete = True
        if packet.fate != "in flight":
            return
        packet.fate = "truncated"
        # Padding flits belong to no sender, so their credits go nowhere
        while len(packet.flits) < packet_flit_count(packet.head):
            packet.flits.append(0)
            packet.send_cycles.append(now)
            packet.arrivals.append(packet.arrivals[-1] + 1)
        packet.padded_from = len(packet.send_cycles)

    # RECEIVER SIDE

    def _sample_rx_credit(self, index, port, now):
        pulses = int(port.pins["o_rx_credit"].value)
        for vc in range(NUM_VC):
            if not (pulses >> vc) & 1:
                continue
            if not port.owners[vc]:
                self._violation(f"port {index} returned a VC{vc} credit with no flit buffered")
                continue
            owner, epoch = port.owners[vc].popleft()
            self._return_credit(owner, vc, now + self.back_delay, epoch)
            self._timer(now + self.back_delay, lambda p=port, v=vc, e=port.epoch: self._gate_return(p, v, e))

    def _gate_return(self, port, vc, epoch):
        if port.epoch == epoch:
            port.gate[vc] += 1

    def _drive_credit(self, port, now):
        value = 0
        for vc in range(NUM_VC):
            due = port.credit_due[vc]
            if due and due[0] <= now and not port.withheld[vc]:
                due.popleft()
                port.credit_pulse[vc] = 1
                value |= 1 << vc
        port.pins["i_tx_credit"].value = value

    def _ready_flit(self, port, vc, now):
        packet = port.active[vc]
        if packet is None:
            best = None
            for candidate in port.queued[vc]:
                if candidate.fate not in ("in flight", "truncated") or not candidate.arrivals or candidate.arrivals[0] > now:
                    continue
                if best is None or (candidate.arrivals[0], candidate.seq) < (best.arrivals[0], best.seq):
                    best = candidate
            return best
        if packet.next_flit < len(packet.arrivals) and packet.arrivals[packet.next_flit] <= now:
            return packet
        return None

    def _deliver(self, index, port, now):
        pins = port.pins
        if now < port.hold_until:
            pins["i_rx_valid"].value = 0
            return
        choice = None
        for vc in (1 - port.last_vc, port.last_vc):
            if port.gate[vc] <= 0:
                continue
            packet = self._ready_flit(port, vc, now)
            if packet is not None:
                choice = (vc, packet)
                break
        if choice is None:
            pins["i_rx_valid"].value = 0
            return
        vc, packet = choice
        port.last_vc = vc
        if port.active[vc] is None:
            port.active[vc] = packet
            port.queued[vc].remove(packet)
        position = packet.next_flit
        packet.next_flit += 1
        last = packet.complete and packet.next_flit == len(packet.flits)
        port.gate[vc] -= 1
        padded = getattr(packet, "padded_from", None)
        owner = packet.src if padded is None or position < padded else None
        port.owners[vc].append((owner, packet.epoch))
        head, tail = packet.marks[position] if packet.marks else (position == 0, last)
        pins["i_rx_valid"].value = 1
        pins["i_rx_vc"].value = vc
        pins["i_rx_head"].value = int(head)
        pins["i_rx_tail"].value = int(tail)
        pins["i_rx_data"].value = packet.flits[position]
        packet.deliver_cycles.append(now + 1)
        if last:
            port.active[vc] = None
            if packet.fate == "in flight":
                packet.fate = "delivered"
            self.log.debug("delivered %s", packet)
            self.resend.on_deliver(packet)
            if packet.marks is None:
                for hook in self.on_deliver:
                    hook(packet)

    def _drive_idle(self, port):
        port.pins["i_rx_valid"].value = 0
        port.pins["i_rx_vc"].value = 0
        port.pins["i_rx_head"].value = 0
        port.pins["i_rx_tail"].value = 0
        port.pins["i_rx_data"].value = 0
        port.pins["i_tx_credit"].value = 0


# RESEND BOUND

TRACKED = (Opcode.WRITE, Opcode.MBX, Opcode.READ_REQ, Opcode.READ_RESP)
SOURCE_READ = (Opcode.WRITE, Opcode.READ_RESP)
BACKOFF_CODES = (Nack.FAULT, Nack.FULL, Nack.BUSY)
TIMER_RESET = {
    "TIMEOUT": 16384,
    "BACKOFF_BASE": 4096,
    "BACKOFF_MAX": 4,
    "LIFETIME": 1048576,
    "FABRIC_LAT": 4096,
    "RX_HOLD": 2048,
    "DRAIN": 20480,
}
REQUEST_SLACK = 64  # resend requested within this many cycles of its due time
PER_DUE = 18  # and this much later for each other packet due in the same 32 cycles
DUE_WINDOW = 32
BACKOFF_CAP = 1 << 30
STAGED_FLITS = 64  # flits of its VC that may leave ahead of a resend
SOURCE_GROUP = 128  # R beats of one faulted source read, against a backoff of at least 2 * NUM_TRACK
LATE_TEXT = "resend late"


@dataclass
class _Track:
    copies: list = field(default_factory=list)
    answers: list = field(default_factory=list)  # (cycle, opcode, code, attempt)
    backoffs: int = 0
    source_faults: list = field(default_factory=list)  # [first, last R cycle] of resend reads that page-faulted


@dataclass
class Resend:
    """One retransmission and the bound it was held to."""

    port: int
    head: dict
    depart: int
    kind: str  # timeout, backoff or either
    due: int  # earliest allowed departure
    bound: int  # latest allowed departure on an idle port
    others: int  # other packets due in the same 32 cycles
    source_read: int
    own_flits: int  # store and forward after the source read
    wait: int  # cycles the specification lets credits, answers, staged flits and the other VC add
    previous: object = None  # the copy before
    verdict: str = "ok"  # ok, early, late, undecided
    read: tuple = None  # (AR, last R) of the longest source read counted
    usage: dict = None  # port cycles from the due time to the departure, by use
    reason: str = ""  # why an undecided copy could not be judged
    alternate: int = 0  # other-VC data cycles counted in wait
    alternate_limit: int = 0  # own-VC flit cycles allowed, plus the copy's own flits

    @property
    def late_by(self):
        return self.depart - self.bound - self.wait


class ResendCheck:
    """Holds every retransmission seen on a NIC's TX port to the Reliability section's bound.

    A copy must leave no earlier than its due time. On an idle port it leaves
    no later than the due time plus the request slack, 18 cycles for each
    other packet due in the same 32 cycles, and for a WRITE or READ_RESP one
    source read and one cycle for each of its own flits. Beyond that it may
    wait only for credits, for answers sent on VC1 and for at most 64 flits of
    its own VC staged ahead of it, so a copy later than the sum fails. Flits of
    other resent copies of its VC that fell due before it, or less than 32
    cycles after it, also count in full. Because the port alternates the data
    flits of the two VCs, one other-VC data flit may also sit beside each
    own-VC flit allowed so far and each flit of the copy itself. A copy
    whose attempt skips one that never left the port is undecided, because the
    port does not show when that copy was dropped, unless each skipped attempt
    is a resend whose source read page-faulted (source_fault). That copy falls
    due one backoff after the last of those faults.
    """

    def __init__(self, fabric):
        self.fabric = fabric
        self.registers = {}
        self.tracks = {}  # (port, epoch, inc, index, gen) -> _Track
        self.timers = {}  # port -> sorted [(due, cause cycle, key)] of every possible timer event
        self.reads = {}  # port -> [[AR cycle, last R cycle]] in AR order, filled by the harness
        self.allowances = []  # (port, index, first, last, extra) from a test that damaged a timer
        self.seen = []  # every Resend
        self.due_of = {}  # packet seq -> earliest due time of a judged copy
        self.late = []
        self.defer = False  # keep running after a late copy, for a test that reports first

    # SETTINGS

    def register(self, port, name):
        return self.registers.setdefault(port, dict(TIMER_RESET))[name]

    def set_register(self, port, name, value):
        self.registers.setdefault(port, dict(TIMER_RESET))[name] = value

    def allow(self, port, index, extra, first, last):
        """A resend of tag index due between first and last may be extra cycles later, as an ECC rule allows."""
        self.allowances.append((port, index, first, last, extra))

    def source_fault(self, port, inc, index, gen, cycle):
        """A resend of the packet met a page fault on its source read, seen at cycle. It is an attempt
        without a copy, and the packet falls due again one FAULT backoff later."""
        key = (port, self.fabric.ports[port].epoch, inc, index, gen)
        track = self.tracks.get(key)
        if track is None:
            return
        faults = track.source_faults
        if faults and cycle - faults[-1][1] < SOURCE_GROUP:
            faults[-1][1] = cycle
        else:
            faults.append([cycle, cycle])
        backoffs = track.backoffs + len(faults) - 1
        bisect.insort(self.timers.setdefault(port, []), (cycle + self._backoff(port, backoffs), cycle, key))

    def reset_port(self, port):
        self.registers[port] = dict(TIMER_RESET)
        self.tracks = {key: track for key, track in self.tracks.items() if key[0] != port}
        self.timers[port] = []

    # EVENTS

    def on_send(self, packet):
        if packet.src is None or packet.opcode not in TRACKED:
            return
        head = packet.head
        key = (packet.src, packet.epoch, head["inc"], head["tag_index"], head["tag_gen"])
        track = self.tracks.get(key)
        if track is None:
            track = self.tracks[key] = _Track()
        elif track.copies:
            self._judge(key, track, packet)
        track.copies.append(packet)
        timeout = self.register(packet.src, "TIMEOUT")
        bisect.insort(self.timers.setdefault(packet.src, []), (packet.head_cycle + timeout, packet.head_cycle, key))

    def on_deliver(self, packet):
        if packet.opcode not in (Opcode.ACK, Opcode.NACK) or packet.dst is None or packet.corrupted:
            return
        if packet.crc_ok is False:
            return
        head = packet.head
        port = self.fabric.ports[packet.dst]
        key = (packet.dst, port.epoch, head["inc"], head["tag_index"], head["tag_gen"])
        track = self.tracks.get(key)
        if track is None:
            return
        now = packet.deliver_cycles[-1]
        track.answers.append((now, packet.opcode, head["nack"], head["tag_attempt"]))
        if packet.opcode == Opcode.NACK and head["nack"] in BACKOFF_CODES:
            due = now + self._backoff(packet.dst, track.backoffs)
            bisect.insort(self.timers.setdefault(packet.dst, []), (due, now, key))

    # BOUND

    def _backoff(self, port, count):
        shift = min(count, self.register(port, "BACKOFF_MAX"))
        return min(self.register(port, "BACKOFF_BASE") << shift, BACKOFF_CAP)

    def _judge(self, key, track, copy):
        port = copy.src
        last = track.copies[-1]
        attempt = last.head["tag_attempt"]
        depart = copy.head_cycle
        timeout = self.register(port, "TIMEOUT")
        # A copy has left somewhere between its head and its tail flit
        candidates = [(last.head_cycle + timeout, (last.tail_cycle or last.head_cycle) + timeout, "timeout")]
        nacks = [
            (cycle, code)
            for cycle, opcode, code, tag_attempt in track.answers
            if opcode == Opcode.NACK and tag_attempt == attempt and last.head_cycle < cycle < depart
        ]
        if nacks and nacks[0][1] in BACKOFF_CODES:
            arrival = nacks[0][0]
            due = arrival + self._backoff(port, track.backoffs)
            if arrival + REQUEST_SLACK < candidates[0][0]:
                candidates = [(due, due, "backoff")]
            else:
                # The NACK met the timeout: either may have asked for this copy
                candidates.append((due, due, "either"))
            if depart >= due:
                track.backoffs += 1
        skipped = copy.head["tag_attempt"] - attempt - 1
        faults = [f for f in track.source_faults if last.head_cycle < f[0] < depart]
        if skipped > 0 and skipped == len(faults):
            # Whether a source fault raises the backoff shift is left open, so both shifts are allowed
            fault = faults[-1]
            before = next(n for n, f in enumerate(track.source_faults) if f is fault)
            low = fault[0] + self._backoff(port, track.backoffs)
            high = fault[1] + self._backoff(port, track.backoffs + before)
            candidates = [(low, high, "source fault")]
            skipped = 0
        kind = candidates[0][2] if len(candidates) == 1 else "either"
        due_low = min(c[0] for c in candidates)
        due_high = max(c[1] for c in candidates)

        others = self._others_due(port, key, due_low - DUE_WINDOW + 1, due_high + DUE_WINDOW - 1)
        read = self._source_read(port, due_low, depart) if copy.opcode in SOURCE_READ else None
        source = read[1] - read[0] if read else 0
        # The whole copy is held for its CRC before the head leaves
        own = packet_flit_count(copy.head) if copy.opcode in SOURCE_READ else 0
        extra = sum(
            a[4] for a in self.allowances if a[0] == port and a[1] == key[3] and a[2] <= due_high and a[3] >= due_low
        )
        bound = due_high + REQUEST_SLACK + PER_DUE * others + source + own + extra
        self.due_of[copy.seq] = due_low
        wait, usage, alternate, limit = self._port_wait(port, copy, due_low, depart, due_high + DUE_WINDOW - 1)
        record = Resend(port, copy.head, depart, kind, due_low, bound, others, source, own, wait, last)
        record.read, record.usage = read, usage
        record.alternate, record.alternate_limit = alternate, limit
        self.seen.append(record)

        if skipped > 0:
            # The copy between was dropped inside the sender, at a time the port does not show
            record.verdict = "undecided"
            record.reason = f"{skipped} attempt(s) between never left the port"
            self.fabric.log.warning("port %d %s: undecided, %s", port, describe(copy.head), record.reason)
        elif depart < due_low:
            record.verdict = "early"
            self._fail(record, f"left {due_low - depart} cycles before its due time {due_low}")
        elif depart > bound + wait:
            record.verdict = "late"
            where = (
                "on an idle port"
                if wait == 0
                else f"beyond the {wait} cycles of credits, answers, staged flits and other-VC data"
            )
            self._fail(record, f"{LATE_TEXT} by {depart - bound - wait} cycles {where}")

    def _others_due(self, port, key, first, last):
        """Other packets of the port whose timeout or backoff fell due between first and last."""
        events = self.timers.get(port, [])
        low = bisect.bisect_left(events, (first,))
        found = set()
        for due, origin, other in events[low:]:
            if due > last:
                break
            if other == key or other in found:
                continue
            track = self.tracks.get(other)
            if track is None:
                continue
            # An ACK before the due time, or a copy sent in between, means nothing fell due
            if any(opcode == Opcode.ACK and cycle <= due for cycle, opcode, _, _ in track.answers):
                continue
            if any(origin < c.head_cycle < due for c in track.copies):
                continue
            found.add(other)
        return len(found)

    def _source_read(self, port, first, depart):
        """Longest memory read of the port that started after first and ended before depart."""
        reads = self.reads.get(port, [])
        longest = None
        for n in range(bisect.bisect_left(reads, [first]), len(reads)):
            start, end = reads[n]
            if start >= depart:
                break
            if end is not None and end <= depart and (longest is None or end - start > longest[1] - longest[0]):
                longest = (start, end)
        return longest

    def _port_wait(self, port, copy, first, depart, ahead_due):
        """Cycles from first to depart that the Reliability section lets delay copy.

        These are the cycles in which the port sent an answer, or held fewer
        credits on the copy's VC than the next data packet to start there needs, or
        sent a flit of another resent copy of its VC due no later than
        ahead_due, and at most 64 of the other cycles that carried a flit of
        its VC. Other-VC data cycles outside those are added up to the number
        of own-VC flit cycles allowed plus the flits of the copy. Returns the
        wait, the port usage, and the other-VC cycles added with their limit.
        """
        state = self.fabric.ports[port]
        low = bisect.bisect_left(state.flit_cycles, first)
        high = bisect.bisect_left(state.flit_cycles, depart)
        packets = self.fabric.by_seq
        answers, same, other, ahead = set(), set(), set(), set()
        heads = []  # (head cycle, flits) of the data packets that started on the copy's VC
        resent = 0
        for n in range(low, high):
            cycle = state.flit_cycles[n]
            seq = state.flit_packets[n]
            packet = packets.get(seq)
            if seq == copy.seq or packet is None:
                continue
            if packet.opcode in (Opcode.ACK, Opcode.NACK):
                answers.add(cycle)
            elif packet.vc == copy.vc:
                same.add(cycle)
                if self.due_of.get(seq, ahead_due + 1) <= ahead_due:
                    ahead.add(cycle)
            else:
                other.add(cycle)
            if packet.vc == copy.vc and packet.head_cycle == cycle and cycle not in answers:
                heads.append((cycle, packet_flit_count(packet.head)))
            if packet.opcode in TRACKED and packet.head["tag_attempt"]:
                resent += 1
        heads.append((depart, packet_flit_count(copy.head)))

        # Credit waits, each cycle judged by the next data packet to start on the VC. A one-flit
        # answer can start with a credit that a waiting data packet cannot use, and answers count
        # apart.
        short = set()
        log = state.credit_log[copy.vc]
        start = max(0, bisect.bisect_right(log, (first, 1 << 30)) - 1)
        for n in range(start, len(log)):
            cycle, held = log[n]
            if cycle >= depart:
                break
            until = log[n + 1][0] if n + 1 < len(log) else depart
            for c in range(max(cycle, first), min(until, depart)):
                if c in same or c in answers:
                    continue
                following = heads[bisect.bisect_left(heads, (c, -1))]
                if held < following[1] and not self._inside(state, copy.vc, c, packets):
                    short.add(c)

        staged = same - short - answers - ahead
        allowed_same = len(ahead) + min(STAGED_FLITS, len(staged))

        # Other-VC data beside own-VC flits
        # A credit-short cycle is allowed already, so other-VC data sent in it adds nothing more.
        limit = allowed_same + packet_flit_count(copy.head)
        alternate = min(len(other - short - answers), limit)

        wait = len(answers | short) + allowed_same + alternate
        usage = {
            "answers": len(answers),
            "short of credits": len(short),
            "same VC": len(same),
            "other VC data": len(other),
            "of them resent copies": resent,
            "resent copies due ahead": len(ahead),
            "packets started on its VC": len(heads) - 1,
        }
        return wait, usage, alternate, limit

    @staticmethod
    def _inside(state, vc, cycle, packets):
        """A packet of vc started before cycle and ends after it, so no credit is needed then."""
        n = bisect.bisect_left(state.flit_cycles, cycle) - 1
        for n in range(n, max(-1, n - 256), -1):
            packet = packets.get(state.flit_packets[n])
            if packet is not None and packet.vc == vc:
                return not (packet.complete and packet.tail_cycle < cycle)
        return False

    @staticmethod
    def details(record):
        read = f" (AR {record.read[0]}, last R {record.read[1]})" if record.read else ""
        usage = ", ".join(f"{name} {count}" for name, count in record.usage.items())
        return (
            f"left at {record.depart}, {record.depart - record.bound} cycles after its idle bound {record.bound}"
            f" = due {record.due} ({record.kind}) + {REQUEST_SLACK} + {PER_DUE} x {record.others} others due"
            f" + source read {record.source_read}{read} + own flits {record.own_flits}, allowed {record.wait} more"
            f" for credits, answers, staged flits and other-VC data ({record.alternate} other-VC data cycles"
            f" of at most {record.alternate_limit}); port cycles from due to departure: {usage};"
            f" last copy left at {record.previous.head_cycle}"
        )

    def _fail(self, record, text):
        message = f"port {record.port} {describe(record.head)}: {text}; {self.details(record)}"
        self.late.append(message)
        if self.defer:
            self.fabric.log.error("fabric cycle %d: %s", self.fabric.cycle(), message)
        else:
            self.fabric._violation(message)

    # RESULTS

    def check(self):
        assert not self.late, "\n".join(self.late[:20])

    def summary(self):
        idle = [r for r in self.seen if not r.wait]
        worst = max((r.depart - r.due for r in self.seen), default=0)
        counts = {v: sum(r.verdict == v for r in self.seen) for v in ("ok", "late", "early", "undecided")}
        decided = counts["ok"] + counts["late"] + counts["early"]
        return (
            f"{len(self.seen)} resends, {decided} decided, {counts['undecided']} undecided,"
            f" {counts['late'] + counts['early']} failed ({counts['late']} late, {counts['early']} early);"
            f" {len(idle)} on an idle port, worst {worst} cycles after due"
        )
