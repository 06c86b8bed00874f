import bisect
import random

import cocotb
from env.report import figure as record_figure
from rdma_tb import asid_of
from recovery_tb import VIS, MAILBOX_VIS, RecoveryBench, spread_paths, tag_key, watch_paths

from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_READ, DESC_WRITE
from khmodel.scoreboard import Scoreboard

NUM_TRACK = 128
NUM_PATH = 4
DATA_OPCODES = (pk.WRITE, pk.READ_RESP)
TRACKED = (pk.WRITE, pk.MBX, pk.READ_REQ, pk.READ_RESP)

# Timers for the small build. W covers the longest ACK hold below plus the path delays, and
# D > 2 * (W + H + M) holds for M up to MEMORY_BOUND
LANDING_GLOBALS = {
    "TIMEOUT": 1024,
    "BACKOFF_BASE": 512,
    "BACKOFF_MAX": 2,
    "RETRY_LIMIT": 8,
    "FABRIC_LAT": 1500,
    "RX_HOLD": 512,
    "DRAIN": 6144,
    "LIFETIME": 16384,
    "READ_TIMEOUT": 400000,
    "PATH_FAIL_CNT": 4,
    "PATH_HOLDDOWN": (1 << 24) - 1,
}
MEMORY_BOUND = 1000
LATE_ACK = (1100, 1400)  # past TIMEOUT, so the packet is sent again before its ACK lands
BLACKOUT = 1300
LOSS_BURST = 3000
SHORT_ACK = (50, 500)
OP_DEADLINE_RESET = 33554432


def op_deadline_floor(settings, memory=MEMORY_BOUND):
    """Right side of the OP_DEADLINE rule under Global registers."""
    t, b, d = settings["TIMEOUT"], settings["BACKOFF_BASE"], settings["DRAIN"]
    r, x = settings["RETRY_LIMIT"], settings["BACKOFF_MAX"]
    attempt = t + d // 2 + (r + 1) * b * (1 << x) + 32 * NUM_TRACK + NUM_TRACK // 8 * (d // 2 + memory)
    return settings["READ_TIMEOUT"] + memory + 2 * d + min(t, b) + 4096 + 4 * NUM_TRACK + r * attempt


assert LANDING_GLOBALS["DRAIN"] > 2 * (LANDING_GLOBALS["FABRIC_LAT"] + LANDING_GLOBALS["RX_HOLD"] + MEMORY_BOUND)
assert LANDING_GLOBALS["FABRIC_LAT"] > max(LATE_ACK[1], BLACKOUT) + 12 + 9 + 64
assert LANDING_GLOBALS["LIFETIME"] > LANDING_GLOBALS["FABRIC_LAT"] + LANDING_GLOBALS["RX_HOLD"]
assert OP_DEADLINE_RESET > op_deadline_floor(LANDING_GLOBALS)


# BENCH


class LandingBench(RecoveryBench):
    """RecoveryBench that checks the payload of every WRITE and READ_RESP copy as it leaves, and names the
    packet whose bytes it carries when it is wrong."""

    def __init__(self, dut, seed, watchdog=400000):
        super().__init__(dut, seed=seed, watchdog=watchdog)
        spread_paths(self)
        self.copies = []  # (head cycle, port, op, offset, len, attempt, tag index, gen), every data copy
        self.bad = []
        self.fabric.on_send.append(self._check_payload)
        # A late resend fails the test at its end, so the data and record checks run first
        self.fabric.resend.defer = True

    async def setup(self, vis=range(1, 7), globals_=None):
        await super().setup(vis=vis, globals_=dict(LANDING_GLOBALS, **(globals_ or {})))

    # PAYLOAD OF EVERY COPY

    def _owner(self, port, head):
        """(op, offset) of a WRITE or READ_RESP by its head, or None."""
        if head["opcode"] == pk.WRITE:
            for op in self.model.ops:
                if op.node != port or op.opcode != DESC_WRITE or op.vi != head["src_vi"]:
                    continue
                if op.remote_vi == head["dst_vi"] and op.remote_va <= head["va"] < op.remote_va + op.length:
                    return op, head["va"] - op.remote_va
            return None
        initiator = self.fabric.port_of_node(head["dst_node"])
        op = self.model.read_tags.get((initiator, head["read_tag"]))
        if op is None or not op.local_va <= head["va"] < op.local_va + op.length:
            return None
        return op, head["va"] - op.local_va

    def _check_payload(self, packet):
        if packet.src is None:
            return
        head, payload, ok = pk.parse(Scoreboard.original_flits(packet))
        if head["opcode"] not in DATA_OPCODES or not ok:
            return
        index, gen, attempt = pk.tag_fields(head["tag"])
        found = self._owner(packet.src, head)
        if found is None:
            return
        op, offset = found
        self.copies.append((packet.head_cycle, packet.src, op, offset, head["len"], attempt, index, gen))
        want = op.source[offset : offset + head["len"]]
        if payload == want:
            return
        wrong = [i for i in range(len(want)) if i >= len(payload) or payload[i] != want[i]]
        first = wrong[0]
        text = (
            f"cycle {packet.head_cycle} port {packet.src} {pk.OPCODE_NAMES[head['opcode']]} tag {index}/{gen}"
            f" attempt {attempt} path {head['path']} va {head['va']:#x} len {head['len']} of {op} at offset"
            f" {offset:#x}: {len(wrong)} wrong bytes, payload bytes {first} to {wrong[-1]}"
        )
        self.bad.append(text + self._source_of(payload[first : first + 32], packet.head_cycle))
        self.log.error("landing check: %s", self.bad[-1])

    def _source_of(self, chunk, before):
        """Which op's data the wrong bytes are, and the last copies that carried them."""
        if len(chunk) < 16:
            return ""
        for op in self.model.ops:
            at = op.source.find(chunk)
            if at < 0:
                continue
            carriers = [
                c for c in self.copies if c[2] is op and c[3] <= at < c[3] + c[4] and c[0] <= before
            ][-3:]
            text = ", ".join(
                f"tag {c[6]}/{c[7]} attempt {c[5]} at cycle {c[0]} (offset {c[3]:#x} len {c[4]})" for c in carriers
            )
            return f"; they are bytes from offset {at:#x} of {op}, last carried by {text or 'no copy yet'}"
        return "; they match no posted data"

    def raise_errors(self):
        assert not self.bad, "wrong payload left the port:\n" + "\n".join(self.bad[:10])
        super().raise_errors()

    # WORK

    def post_unaligned(self, k, vi, remote_vi, opcode, length, rng):
        """One op with its own buffers, local and remote VAs at odd byte offsets."""
        local = self.buffer(k, vi, 0, rng.randrange(0x400))
        remote = self.buffer(1 - k, remote_vi, 1, rng.randrange(0x400))
        return self.post(k, vi, opcode, length, local, remote, remote_vi)

    # STRESS REACHED

    def live_tags(self, port):
        """Lower bound of each tag's life at port: from its first copy to its first ACK, and at least D past
        every copy that had no answer before the next copy left. Sorted (start, end) pairs."""
        drain = self.settings["DRAIN"]
        answered = {}
        for answer in self.fabric.delivered(dst=port):
            if answer.opcode in (pk.ACK, pk.NACK) and answer.crc_ok is not False and not answer.corrupted:
                answered.setdefault(tag_key(answer.head), []).append(answer)
        spans = []
        for (src, index, gen), copies in self.requests.items():
            if src != port:
                continue
            copies = sorted(copies, key=lambda p: p.head_cycle)
            answers = answered.get((index, gen), [])
            acks = [a.delivered_tail_cycle for a in answers if a.opcode == pk.ACK]
            end = min(acks) if acks else copies[-1].head_cycle + drain
            for copy, after in zip(copies, copies[1:] + [None]):
                until = after.head_cycle if after is not None else 1 << 40
                attempt = copy.head["tag_attempt"]
                if not any(a.head["tag_attempt"] == attempt and a.delivered_tail_cycle < until for a in answers):
                    end = max(end, copy.head_cycle + drain)
            spans.append((copies[0].head_cycle, end))
        return sorted(spans)

    def peak_tags(self, port):
        """Most tags live at once at port, by the lower bound of live_tags."""
        spans = self.live_tags(port)
        events = sorted([(start, 1) for start, _ in spans] + [(end, -1) for _, end in spans])
        live = peak = 0
        for _, step in events:
            live += step
            peak = max(peak, live)
        return peak

    def resends_past_full_tags(self, port, margin):
        """Data resends of port that left while at least NUM_TRACK - margin tags were live and a first data
        copy of port was still to leave."""
        spans = self.live_tags(port)
        firsts = self.first_copies(port)
        count = 0
        for packet in self.fabric.sent(src=port):
            if packet.opcode not in DATA_OPCODES or not packet.head["tag_attempt"]:
                continue
            t = packet.head_cycle
            if bisect.bisect_right(firsts, t) == len(firsts):
                continue
            live = sum(1 for start, end in spans if start <= t < end)
            count += live >= NUM_TRACK - margin
        return count

    def first_copies(self, port):
        return sorted(
            p.head_cycle for p in self.fabric.sent(src=port) if p.opcode in DATA_OPCODES and not p.head["tag_attempt"]
        )

    def timed_out_on(self, port, path, before):
        """Head cycles of copies that port sent on path and that had no answer within TIMEOUT, the timeout
        falling before the given cycle."""
        timeout = self.settings["TIMEOUT"]
        out = []
        for packet in self.fabric.sent(src=port):
            if packet.opcode not in TRACKED or packet.path != path or packet.head_cycle + timeout > before:
                continue
            answers = self.answers_to(port, tag_key(packet.head))
            if not any(
                a.head["tag_attempt"] == packet.head["tag_attempt"]
                and a.delivered_tail_cycle <= packet.head_cycle + timeout
                for a in answers
            ):
                out.append(packet.head_cycle)
        return out

    def rules_kept(self):
        """The software rules hold for the memory times this run saw."""
        lines = self.h.software_rules()
        broken = [line for line in lines if not line.endswith("within the rules")]
        assert not broken, "software rules broken: " + "; ".join(broken)
        return lines


# FABRIC BEHAVIOUR


class Impairment:
    """First copies of data packets dropped, ACKs held or lost, by share. Later copies always pass."""

    def __init__(
        self, bench, rng, drop_data=0.3, drop_request=0.1, drop_mailbox=0.0, drop_ack=0.05, late_ack=0.05, short_ack=0.4
    ):
        self.bench = bench
        self.rng = rng
        self.drop_data = drop_data
        self.drop_request = drop_request
        self.drop_mailbox = drop_mailbox
        self.drop_ack = drop_ack
        self.late_ack = late_ack
        self.short_ack = short_ack
        self.on = True
        self.blackout = {}  # requester port -> cycle until which every ACK to it is held
        self.ack_loss = {}  # requester port -> cycle until which every first-copy ACK to it is lost
        names = ("data dropped", "request dropped", "mailbox dropped", "ACK dropped", "ACK late", "ACK held")
        self.counts = dict.fromkeys(names + ("ACK held long", "ACK lost in a burst"), 0)

    def __call__(self, packet):
        head = packet.head
        if not self.on or packet.src is None:
            return None
        opcode = head["opcode"]
        if head["tag_attempt"] == 0 and opcode in DATA_OPCODES and self.rng.random() < self.drop_data:
            self.counts["data dropped"] += 1
            return "drop"
        if head["tag_attempt"] == 0 and opcode == pk.READ_REQ and self.rng.random() < self.drop_request:
            self.counts["request dropped"] += 1
            return "drop"
        if head["tag_attempt"] == 0 and opcode == pk.MBX and self.rng.random() < self.drop_mailbox:
            self.counts["mailbox dropped"] += 1
            return "drop"
        if opcode != pk.ACK:
            return None
        requester = self.bench.fabric.port_of_node(head["dst_node"])
        copies = self.bench.requests.get((requester,) + tag_key(head))
        answered = DATA_OPCODES + ((pk.MBX,) if self.drop_mailbox else ())
        if not copies or copies[0].opcode not in answered:
            return None
        if head["tag_attempt"] == 0 and self.ack_loss.get(requester, 0) > self.bench.cycle:
            self.counts["ACK lost in a burst"] += 1
            return "drop"
        hold = self.blackout.get(requester, 0) - self.bench.cycle
        if hold > 0:
            self.counts["ACK held long"] += 1
            return ("delay", hold)
        draw = self.rng.random()
        if draw < self.drop_ack:
            if head["tag_attempt"]:
                return None
            self.counts["ACK dropped"] += 1
            return "drop"
        draw -= self.drop_ack
        if draw < self.late_ack:
            self.counts["ACK late"] += 1
            return ("delay", self.rng.randint(*LATE_ACK))
        draw -= self.late_ack
        if draw < self.short_ack:
            self.counts["ACK held"] += 1
            return ("delay", self.rng.randint(*SHORT_ACK))
        return None


async def credit_pulses(bench, rng, ports, hold=(600, 1500), gap=(300, 900)):
    """Keep VC0 credits back from each port in turn, so new WRITEs wait while VC1 READ_RESP resends may leave."""
    windows = bench.credit_windows = {k: [] for k in ports}
    turn = 0
    while True:
        await bench.h.cycles(rng.randint(*gap))
        k = ports[turn % len(ports)]
        turn += 1
        start = bench.cycle
        bench.fabric.withhold_credits(k, vcs=(0,))
        await bench.h.cycles(rng.randint(*hold))
        bench.fabric.give_credits(k)
        windows[k].append((start, bench.cycle))


async def ack_blackouts(bench, impair, rng, ports, length=BLACKOUT, gap=(600, 1200)):
    """Hold every ACK to each port in turn for longer than TIMEOUT, so all its packets in flight fall due at
    once while their tags stay taken."""
    windows = bench.blackout_windows = {k: [] for k in ports}
    turn = 0
    while True:
        await bench.h.cycles(rng.randint(*gap))
        k = ports[turn % len(ports)]
        turn += 1
        impair.blackout[k] = bench.cycle + length
        windows[k].append((bench.cycle, bench.cycle + length))
        await bench.h.cycles(length)


async def ack_loss_bursts(bench, impair, rng, ports, length=LOSS_BURST, gap=(1000, 2000)):
    """Lose every first-copy ACK to each port in turn, so its tags stay taken for D while the resends of
    all its packets of the burst land and leave."""
    windows = bench.loss_windows = {k: [] for k in ports}
    turn = 0
    while True:
        await bench.h.cycles(rng.randint(*gap))
        k = ports[turn % len(ports)]
        turn += 1
        impair.ack_loss[k] = bench.cycle + length
        windows[k].append((bench.cycle, bench.cycle + length))
        await bench.h.cycles(length)


def longest_pause(bench, port):
    """(cycles, data resends inside) of the longest pause between two first data copies of port."""
    firsts = bench.first_copies(port)
    if len(firsts) < 2:
        return 0, 0
    start, end = max(zip(firsts, firsts[1:]), key=lambda pair: pair[1] - pair[0])
    resent = [
        p
        for p in bench.fabric.sent(src=port)
        if p.opcode in DATA_OPCODES and p.head["tag_attempt"] and start < p.head_cycle < end
    ]
    return end - start, len(resent)


def resends_in_windows(bench, port, windows, opcode):
    """Resends of the opcode that left port inside a credit window while a first WRITE copy of port was
    still to leave."""
    firsts = sorted(p.head_cycle for p in bench.fabric.sent(src=port, opcode=pk.WRITE) if p.head["tag_attempt"] == 0)
    count = 0
    for packet in bench.fabric.sent(src=port, opcode=opcode):
        t = packet.head_cycle
        if not packet.head["tag_attempt"] or bisect.bisect_right(firsts, t) == len(firsts):
            continue
        count += any(start <= t < end for start, end in windows)
    return count


def vc1_inside_holds(bench, port, windows, settle=100):
    """Flits of first READ_RESP copies, of READ_RESP resends and of answers that left port on VC1 inside its
    VC0 credit holds, from settle cycles after each hold began, when the flits staged before it have left."""
    state = bench.fabric.ports[port]
    counts = {"first": 0, "resent": 0, "answer": 0}
    for cycle, seq in zip(state.flit_cycles, state.flit_packets):
        packet = bench.fabric.by_seq.get(seq)
        if packet is None or packet.vc != 1 or not any(start + settle <= cycle < end for start, end in windows):
            continue
        if packet.opcode != pk.READ_RESP:
            counts["answer"] += 1
        else:
            counts["resent" if packet.head["tag_attempt"] else "first"] += 1
    return counts


def explain_late(bench):
    """Log, for every late resend, the resends of its port that left between its due time and its own
    departure, with their source reads, and what else the port sent once its payload had landed."""
    spans = {}
    for record in bench.fabric.resend.seen:
        if record.verdict != "late":
            continue
        if record.port not in spans:
            spans[record.port] = bench.live_tags(record.port)
        read = own_read(bench, record)
        landed = read[1] if read and read[1] is not None else record.due
        live = sum(1 for start, end in spans[record.port] if start <= landed < end)
        firsts = [
            p
            for p in bench.fabric.sent(src=record.port, after=landed)
            if p.head_cycle < record.depart and p.opcode in TRACKED and not p.head["tag_attempt"]
        ]
        credits = [credits_during(bench, record.port, vc, landed, record.depart) for vc in range(2)]
        bench.log.info(
            "late resend port %d tag %d/%d: from %d, when its payload had landed or it fell due, to its"
            " departure %d, %d first copies left the port (%s), tags live by the lower bound %d, (fewest"
            " credits, first cycle with 17) on VC0 and VC1 %s",
            record.port,
            record.head["tag_index"],
            record.head["tag_attempt"],
            landed,
            record.depart,
            len(firsts),
            ", ".join(f"{pk.OPCODE_NAMES[p.opcode]} at {p.head_cycle}" for p in firsts[:6]),
            live,
            credits,
        )
        ahead = [
            other
            for other in bench.fabric.resend.seen
            if other.port == record.port and record.due <= other.depart < record.depart and other is not record
        ]
        text = "; ".join(
            f"{pk.OPCODE_NAMES[other.head['opcode']]} {other.head['tag_index']}/{other.head['tag_attempt']}"
            f" due {other.due} read {other.read} left {other.depart}"
            for other in ahead
        )
        reads = bench.fabric.resend.reads.get(record.port, [])
        busy = sum(1 for start, end in reads if start <= record.due and (end is None or end > record.due))
        bench.log.info(
            "late resend port %d %s tag %d/%d due %d left %d, own source read %s, %d reads out at its due time,"
            " resends that left before it: %s",
            record.port,
            pk.OPCODE_NAMES[record.head["opcode"]],
            record.head["tag_index"],
            record.head["tag_attempt"],
            record.due,
            record.depart,
            read,
            busy,
            text or "none",
        )


def credits_during(bench, port, vc, first, last, need=17):
    """Fewest credits that port held on vc from first to last, and the first cycle of that span with at
    least need of them."""
    log = bench.fabric.ports[port].credit_log[vc]
    n = max(0, bisect.bisect_right(log, (first, 1 << 30)) - 1)
    fewest, enough = log[n][1], first if log[n][1] >= need else None
    for cycle, held in log[n + 1 :]:
        if cycle >= last:
            break
        fewest = min(fewest, held)
        if enough is None and held >= need:
            enough = cycle
    return fewest, enough


def own_read(bench, record):
    """(AR, last R) of the memory read that fetched this copy's first payload line, found by its address."""
    head = record.head
    if head["opcode"] not in DATA_OPCODES:
        return None
    found = bench._owner(record.port, head)
    if found is None:
        return None
    op, offset = found
    if head["opcode"] == pk.WRITE:
        asid, source = asid_of(record.port, op.vi), op.local_va + offset
    else:
        asid, source = asid_of(record.port, op.remote_vi), op.remote_va + offset
    ends = dict((start, end) for start, end in bench.fabric.resend.reads.get(record.port, []))
    mine = [
        req
        for req in bench.memory(record.port).requests
        if not req.write
        and req.asid == asid
        and (req.addr & ~63) <= source < (req.addr & ~63) + 64 * (req.len + 1)
        and record.due - 64 <= req.valid_cycle < record.depart
    ]
    return (mine[-1].valid_cycle, ends.get(mine[-1].valid_cycle)) if mine else None


def summary(bench, impair, label):
    explain_late(bench)
    resends = [
        p for p in bench.fabric.sent() if p.opcode in DATA_OPCODES and p.head["tag_attempt"]
    ]
    firsts = [p for p in bench.fabric.sent() if p.opcode in DATA_OPCODES and not p.head["tag_attempt"]]
    line = (
        f"{label}: {len(bench.model.ops)} RDMA operations, {len(firsts)} first data copies, {len(resends)} data"
        f" resends, fabric {impair.counts}, resend bound {bench.fabric.resend.summary()}"
    )
    record_figure(bench.log, line)


def sizes(rng, count, longest=40000):
    """Lengths that cross 1 KiB boundaries: short ones across one boundary, and long odd ones."""
    out = []
    for n in range(count):
        if n % 4 == 0:
            out.append(rng.randint(70, 1100))
        else:
            out.append(rng.randint(5000, longest) | 1)
    return out


async def wait_all(bench, timeout):
    await bench.wait_ops(bench.model.ops, timeout)


# TESTS

LANDING_VIS = (1, 2, 3, 4, 5, 6)
TAG_MARGIN = 8  # the bound ends at the ACK, while the tag stays taken until the wheel visits it


@cocotb.test()
async def test_landing_tags_busy(dut):
    """Every tag taken while a third of the first copies are lost: resends keep leaving while new packets
    wait for tags."""
    bench = LandingBench(dut, seed=1301)
    rng = random.Random(1301)
    await bench.setup()
    impair = Impairment(bench, rng, drop_data=0.45, drop_request=0.15, late_ack=0.08)
    bench.fabric.intercept = impair
    for k in range(2):
        lengths = sizes(rng, 4 * len(LANDING_VIS), longest=60000)
        for n, length in enumerate(lengths):
            vi = LANDING_VIS[n % len(LANDING_VIS)]
            remote_vi = LANDING_VIS[(n + 1 + k) % len(LANDING_VIS)]
            opcode = DESC_READ if n % 3 == 2 else DESC_WRITE
            bench.post_unaligned(k, vi, remote_vi, opcode, length, rng)
    await bench.ring_all()
    await wait_all(bench, 250000)
    impair.on = False
    await bench.finish(timeout=60000)
    bench.rules_kept()
    summary(bench, impair, "LANDING TAGS")

    peaks = [bench.peak_tags(k) for k in range(2)]
    passed = [bench.resends_past_full_tags(k, TAG_MARGIN) for k in range(2)]
    record_figure(
        bench.log,
        f"LANDING TAGS most tags live at once {peaks} of {NUM_TRACK}, data resends with at least"
        f" {NUM_TRACK - TAG_MARGIN} live and new data waiting {passed}",
    )
    for op in bench.model.ops:
        assert op.record["status"] == R.ST_OK, f"{op}: status {op.record['status']}"
    bench.fabric.resend.check()
    assert min(passed) >= 20, f"only {passed} resends left while the tags were taken, the stress was not reached"


@cocotb.test()
async def test_landing_credits_held(dut):
    """VC0 credits kept back from each node in turn while it serves reads whose first READ_RESP copies are
    often lost, so VC1 resends can leave while new WRITEs wait."""
    bench = LandingBench(dut, seed=1302)
    rng = random.Random(1302)
    await bench.setup()
    impair = Impairment(bench, rng, drop_data=0.3, drop_request=0.05, short_ack=0.3)
    bench.fabric.intercept = impair
    for k in range(2):
        lengths = sizes(rng, 3 * len(LANDING_VIS))
        for n, length in enumerate(lengths):
            vi = LANDING_VIS[n % len(LANDING_VIS)]
            remote_vi = LANDING_VIS[(n + 2 + k) % len(LANDING_VIS)]
            opcode = DESC_READ if n % 2 else DESC_WRITE
            bench.post_unaligned(k, vi, remote_vi, opcode, length, rng)
    await bench.ring_all()
    pulses = cocotb.start_soon(credit_pulses(bench, random.Random(1312), (0, 1)))
    await wait_all(bench, 250000)
    pulses.cancel()
    for k in range(2):
        bench.fabric.give_credits(k)
    impair.on = False
    await bench.finish(timeout=60000)
    bench.rules_kept()
    summary(bench, impair, "LANDING CREDITS")

    windows = bench.credit_windows
    passed = [resends_in_windows(bench, k, windows[k], pk.READ_RESP) for k in range(2)]
    vc1 = [vc1_inside_holds(bench, k, windows[k]) for k in range(2)]
    held = [sum(end - start for start, end in windows[k]) for k in range(2)]
    record_figure(
        bench.log,
        f"LANDING CREDITS VC0 held {held} cycles in {[len(windows[k]) for k in range(2)]} holds, READ_RESP resends"
        f" inside them with WRITEs waiting {passed}, VC1 (READ_RESP, answer) flits inside them {vc1}",
    )
    for k in range(2):
        bench.log.info("nic%d VC0 credit holds: %s", k, windows[k])
    for op in bench.model.ops:
        assert op.record["status"] == R.ST_OK, f"{op}: status {op.record['status']}"
    bench.fabric.resend.check()
    assert sum(passed) >= 10, f"only {passed} READ_RESP resends left inside the credit holds"


@cocotb.test()
async def test_landing_ack_blackout(dut):
    """Every ACK to one node held past TIMEOUT in turn, so a wave of resends with source reads passes the new
    packets that wait for tags."""
    bench = LandingBench(dut, seed=1304)
    rng = random.Random(1304)
    await bench.setup()
    impair = Impairment(bench, rng, drop_data=0.2, drop_request=0.1, late_ack=0.0, short_ack=0.2)
    bench.fabric.intercept = impair
    for k in range(2):
        lengths = sizes(rng, 4 * len(LANDING_VIS), longest=60000)
        for n, length in enumerate(lengths):
            vi = LANDING_VIS[n % len(LANDING_VIS)]
            remote_vi = LANDING_VIS[(n + 3 + k) % len(LANDING_VIS)]
            opcode = DESC_READ if n % 3 == 0 else DESC_WRITE
            bench.post_unaligned(k, vi, remote_vi, opcode, length, rng)
    await bench.ring_all()
    blackouts = cocotb.start_soon(ack_blackouts(bench, impair, random.Random(1314), (0, 1)))
    await wait_all(bench, 250000)
    blackouts.cancel()
    impair.on = False
    await bench.finish(timeout=60000)
    bench.rules_kept()
    summary(bench, impair, "LANDING BLACKOUT")

    windows = bench.blackout_windows
    passed = [
        resends_in_windows(bench, k, windows[k], pk.WRITE) + resends_in_windows(bench, k, windows[k], pk.READ_RESP)
        for k in range(2)
    ]
    peaks = [bench.peak_tags(k) for k in range(2)]
    for k in range(2):
        bench.log.info("nic%d ACK blackouts: %s", k, windows[k])
    record_figure(
        bench.log,
        f"LANDING BLACKOUT ACKs held in {[len(windows[k]) for k in range(2)]} windows of {BLACKOUT} cycles, data"
        f" resends inside them with new WRITEs waiting {passed}, most tags live at once {peaks}",
    )
    for op in bench.model.ops:
        assert op.record["status"] == R.ST_OK, f"{op}: status {op.record['status']}"
    bench.fabric.resend.check()
    assert min(passed) >= 15, f"only {passed} data resends left inside the ACK blackouts"


@cocotb.test()
async def test_landing_ack_loss(dut):
    """Every first-copy ACK to one node lost for a while in turn. Its tags then stay taken for D, and its
    oldest new packet waits for a tag while the resends of all the packets of the burst pass it."""
    bench = LandingBench(dut, seed=1305)
    rng = random.Random(1305)
    await bench.setup()
    impair = Impairment(bench, rng, drop_data=0.15, drop_request=0.05, late_ack=0.0, short_ack=0.2)
    bench.fabric.intercept = impair
    for k in range(2):
        lengths = sizes(rng, 4 * len(LANDING_VIS), longest=60000)
        for n, length in enumerate(lengths):
            vi = LANDING_VIS[n % len(LANDING_VIS)]
            remote_vi = LANDING_VIS[(n + 2) % len(LANDING_VIS)]
            opcode = DESC_READ if n % 3 == 1 else DESC_WRITE
            bench.post_unaligned(k, vi, remote_vi, opcode, length, rng)
    await bench.ring_all()
    bursts = cocotb.start_soon(ack_loss_bursts(bench, impair, random.Random(1315), (0, 1)))
    await wait_all(bench, 250000)
    bursts.cancel()
    impair.on = False
    await bench.finish(timeout=60000)
    bench.rules_kept()
    summary(bench, impair, "LANDING ACK LOSS")

    pauses = [longest_pause(bench, k) for k in range(2)]
    peaks = [bench.peak_tags(k) for k in range(2)]
    passed = [bench.resends_past_full_tags(k, TAG_MARGIN) for k in range(2)]
    for k in range(2):
        bench.log.info("nic%d ACK loss bursts: %s", k, bench.loss_windows[k])
    record_figure(
        bench.log,
        f"LANDING ACK LOSS most tags live at once {peaks}, data resends with at least {NUM_TRACK - TAG_MARGIN}"
        f" live and new data waiting {passed}, longest pause of new data and the data resends inside it {pauses}",
    )
    for op in bench.model.ops:
        assert op.record["status"] == R.ST_OK, f"{op}: status {op.record['status']}"
    bench.fabric.resend.check()
    assert min(passed) >= 20, f"only {passed} resends left while the tags were taken, the stress was not reached"


KILLED_PATH = 1


@cocotb.test()
async def test_landing_mixed_path_lost(dut):
    """Mailbox messages and RDMA on both nodes with lost first copies and held ACKs, and one path lost a
    third of the way in."""
    bench = LandingBench(dut, seed=1303, watchdog=500000)
    rng = random.Random(1303)
    await bench.setup()
    impair = Impairment(bench, rng, drop_data=0.2, drop_request=0.1, drop_mailbox=0.1, short_ack=0.3)
    bench.fabric.intercept = impair
    bench.mailboxes.start_consumers(VIS + MAILBOX_VIS)
    seen = {}
    watcher = cocotb.start_soon(watch_paths(bench, seen))
    for k in range(2):
        lengths = sizes(rng, 3 * len(VIS))
        for n, length in enumerate(lengths):
            vi = VIS[n % len(VIS)]
            remote_vi = VIS[(n + 1) % len(VIS)]
            opcode = DESC_READ if n % 3 == 1 else DESC_WRITE
            bench.post_unaligned(k, vi, remote_vi, opcode, length, rng)
    start = bench.cycle
    await bench.ring_all()
    senders = [
        cocotb.start_soon(bench.mailboxes.sender(k, vi, vi, 24, rng, (20, 200))) for k in range(2) for vi in MAILBOX_VIS
    ]
    await bench.h.wait_for(lambda: len(bench.fabric.packets) > 400, 40000, "traffic on every path")
    bench.fabric.kill_path(KILLED_PATH)
    killed_at = bench.cycle
    await wait_all(bench, 300000)
    for task in senders:
        await task
    await bench.mailboxes.finish()
    watcher.cancel()
    impair.on = False
    await bench.finish(timeout=60000)
    bench.mailboxes.check()
    bench.rules_kept()
    summary(bench, impair, "LANDING MIXED")
    record_figure(
        bench.log,
        f"LANDING MIXED path {KILLED_PATH} killed at {killed_at} (work from {start}), shown failed at {seen},"
        f" {len(bench.mailboxes.messages)} messages",
    )
    for op in bench.model.ops:
        assert op.record["status"] == R.ST_OK, f"{op}: status {op.record['status']}"
    for (k, path), failed_at in sorted(seen.items()):
        lost = bench.timed_out_on(k, path, failed_at)
        bench.log.info("nic%d path %d shown failed at %d, %d copies unanswered for TIMEOUT", k, path, failed_at, len(lost))
        assert len(lost) >= LANDING_GLOBALS["PATH_FAIL_CNT"], f"nic{k} failed path {path} at {failed_at}, lost {lost}"
    for k in range(2):
        assert (k, KILLED_PATH) in seen, f"nic{k} PATH_STATUS never showed path {KILLED_PATH} failed: {seen}"
        if len([p for (j, p) in seen if j == k]) == NUM_PATH:
            continue
        later = [
            p
            for p in bench.fabric.sent(src=k, after=seen[(k, KILLED_PATH)] + 1)
            if p.opcode in TRACKED and p.path == KILLED_PATH
        ]
        assert not later, f"nic{k} sent {len(later)} packets on the failed path, first {later[0]}"
    bench.fabric.resend.check()
