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
        return packet

    def _sample_tx(self, index, port, now):
        pins = port.pins
        if not int(pins["o_tx_valid"].value):
            self._credit_update(port)
            return
        vc = int(pins["o_tx_vc"].value)
        is_head = int(pins["o_tx_head"].value)
        is_tail = int(pins["o_tx_tail"].value)
        data = int(pins["o_tx_data"].value)

        if port.credits[vc] <= 0:
            self._violation(f"port {index} sent a flit on VC{vc} without a credit")
        port.credits[vc] -= 1
        self._credit_update(port)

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
            return
        else:
            self._add_flit(packet, data, now)

        if is_tail:
            port.open[vc] = None
            self._finish_packet(index, packet, now)

    def _credit_update(self, port):
        # A pulse driven after the last edge is seen by the NIC at this one
        for vc in range(NUM_VC):
            port.credits[vc] += port.credit_pulse[vc]
            port.credit_pulse[vc] = 0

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
            if due and due[0] <= now:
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
