from collections import deque
from dataclasses import dataclass, field

from . import packet as pk
from . import regs as R

M32 = (1 << 32) - 1


@dataclass(frozen=True)
class Build:
    num_vi: int = 32
    num_track: int = 128
    num_path: int = 4
    num_dedup: int = 512

    @property
    def word(self):
        return self.num_vi | self.num_track << 16 | self.num_path << 32 | self.num_dedup << 40


SMALL = Build()
LARGE = Build(256, 1024, 16, 4096)


class ModelError(AssertionError):
    pass


@dataclass
class Beat:
    """Outcome of one host beat."""

    addr: int
    reason: int = 0  # SLVERR reason, 0 for OKAY
    launch: object = None
    open_reason: int = 0  # a reason that applies or not depending on NIC timing
    pending: tuple = None  # (vi, ring, value) that the beat sets if it was taken


@dataclass
class Launch:
    """One packetizer launch and everything seen of its packet."""

    node: int
    vi: int
    chan: int
    mailbox: bool
    dst_node: int
    dst_vi: int
    size: int
    va: int
    payload: bytes
    pdid: int
    inc: int
    cycle: int
    bad: bool = False
    index: int = None
    gen: int = None
    copies: list = field(default_factory=list)  # (attempt, cycle, path)
    answers: list = field(default_factory=list)  # (cycle, opcode, nack, attempt)
    backoff_nacks: int = 0
    resend_due: int = None  # earliest cycle of the next copy
    resend_kind: str = None
    final: tuple = None  # (state, code)
    final_cycle: int = None
    copy_owed: bool = False
    w_cycle: int = None  # W acceptance of the launching store

    @property
    def key(self):
        return (self.index, self.gen)

    def expected_head(self):
        return {
            "opcode": pk.MBX if self.mailbox else pk.WRITE,
            "nack": 0,
            "dst_node": self.dst_node,
            "dst_vi": self.dst_vi,
            "src_vi": self.vi,
            "pdid": self.pdid,
            "flags": 0,
            "va": 0 if self.mailbox else self.va,
            "aux_va": 0,
            "len": self.size,
            "inc": self.inc,
            "peer_inc": 0,
            "read_tag": 0,
            "reserved": bytes(16),
        }

    def __str__(self):
        kind = "MBX" if self.mailbox else f"WRITE va {self.va:#x}"
        return f"launch {self.vi}.{self.chan} -> {self.dst_node:#x}.{self.dst_vi} {kind} size {self.size}"


@dataclass
class Channel:
    payload: bytearray = field(default_factory=lambda: bytearray(64))
    command: bytearray = field(default_factory=lambda: bytearray(16))
    state: int = R.IDLE
    code: int = 0
    count: int = 0
    count_known: bool = True
    launch: Launch = None


@dataclass
class Context:
    ctrl: int = 0
    desc_base: int = 0
    sizes: int = 0
    mbx_base: int = 0
    cq_base: int = 0
    enabled: bool = False
    db_tail: int = 0
    db_head: int = 0  # DB_HEAD is at least this
    db_returned: int = 0  # descriptors whose reads have returned, so DB_HEAD is at most this
    db_started: int = 0  # descriptors whose fetch has started
    mbx_head: int = 0
    mbx_tail: int = 0
    cq_head: int = 0
    cq_tail: int = 0
    head_before: int = 0  # MBX_HEAD before its last write
    head_written: int = -(1 << 40)  # cycle of that write

    @property
    def pdid(self):
        return (self.ctrl >> 16) & 0xFFFF

    @property
    def asid(self):
        return (self.ctrl >> 32) & 0xFFFF

    def log2(self, shift):
        return (self.sizes >> shift) & 0x1F

    def words(self):
        return [self.ctrl, self.desc_base, self.sizes, self.mbx_base, self.cq_base]


@dataclass
class Message:
    """A mailbox message accepted into a slot."""

    key: tuple
    head: dict
    payload: bytes
    arrival: int
    tail: int = None  # cycle its last flit was on the link
    slot: int = None  # slot index in which its write landed
    written: bool = False
    delivered: bool = False


@dataclass
class Mailbox:
    reserved: int = 0
    pending: list = field(default_factory=list)  # accepted, not yet published, in accept order
    slot_writes_out: int = 0
    recovering: bool = False
    fault_seen: bool = False  # any slot fault since enable
    ring: dict = field(default_factory=dict)  # slot count -> Message, as published


class NicModel:
    """Transaction-level model of one NIC: registers, channels, receive decisions, counters."""

    # Cycles from the model's view of an MBX_HEAD store to the NIC's accept decisions that may still miss it
    HEAD_RACE = 32
    # An ACK this close to the end of the drain wait may land either side of it
    DRAIN_SLACK = 16

    def __init__(self, build=SMALL, name="nic", fault_of=None):
        self.build = build
        self.name = name
        # fault_of(asid, va) -> (code, transient) as the SMMU would answer a write now
        self.fault_of = fault_of or (lambda asid, va: (R.MF_NONE, False))
        self.errors = []
        self.expected_answers = []  # answers this NIC must send
        self.history = []  # every message published, across resets
        self.reset(0)

    # STATE

    def reset(self, now):
        self.globals = {}
        for name, (_, width, value, _) in R.GLOBALS.items():
            if value is None:
                value = (1 << self.build.num_path) - 1 if name == "PATH_ENABLE" else self.build.word
            self.globals[name] = value
        self.ctx = [Context() for _ in range(self.build.num_vi)]
        self.chan = [[Channel() for _ in range(4)] for _ in range(self.build.num_vi)]
        self.mbx = [Mailbox() for _ in range(self.build.num_vi)]
        self.counters = [0] * len(R.COUNTERS)
        self.loose = set()  # counters whose value the spec leaves open in what was run
        self.log = deque()
        self.log_overflow = 0
        self.live = {}  # (index, gen) -> Launch in flight
        self.fenced = {}  # (index, gen) -> Launch of a torn-down VI, never finished
        self.done = {}  # (index, gen) -> finished Launch
        self.launches = []
        self.dedup = {}  # key -> ("pending" | "delivered", timestamp)
        self.quiet_from = now
        self.quiet_until = None  # set by the first LIFETIME write after reset
        self.td_busy = False
        self.expected_answers = []
        self.reset_cycle = now
        self.path_timeouts = [0] * self.build.num_path  # consecutive timeouts with no answer on the path
        self.path_answered = [None] * self.build.num_path  # cycle of the last answer on the path
        self.failed_paths = set()

    def g(self, name):
        return self.globals[name]

    def count(self, name, amount=1):
        self.counters[R.COUNTER_INDEX[name]] = min(M32, self.counters[R.COUNTER_INDEX[name]] + amount)

    def error(self, text):
        self.errors.append(f"{self.name}: {text}")

    # HOST ACCESS DECODE

    def decode(self, addr, write, privileged, strobe):
        """(reason, kind, vi, chan, line) for one beat. reason 0 means the beat is taken."""
        a = addr & R.WINDOW_MASK
        line = a & ~0x3F
        if a < R.PRIV_BASE:
            vi = a >> 12
            off = line & 0xFFF
            if not privileged and (vi >= self.build.num_vi or not self.ctx[vi].enabled):
                return R.R_USER_PAGE, None, vi, None, line
            if vi >= self.build.num_vi:
                return R.R_NO_REGISTER, None, vi, None, line
            chan = None
            if off < 0x400:
                chan, sub = off >> 8, off & 0xFF
                kind = {0x00: "payload", 0x40: "command", 0x80: "status"}.get(sub)
            else:
                kind = {R.DB_LINE: "db", R.MBX_LINE: "mbx", R.CQ_LINE: "cq"}.get(off)
            if kind is None:
                return R.R_NO_REGISTER, None, vi, chan, line
            if write and kind == "status":
                return R.R_READ_ONLY, kind, vi, chan, line
            if write and kind in ("payload", "command") and not privileged:
                if self.chan[vi][chan].state == R.ONGOING:
                    return R.R_ONGOING, kind, vi, chan, line
            if write and kind == "command":
                launch_bytes = (strobe >> 8) & 0xFF
                if launch_bytes and (launch_bytes & 0xF) != 0xF:
                    return R.R_LAUNCH_STROBE, kind, vi, chan, line
            return 0, kind, vi, chan, line
        if not privileged:
            return R.R_PRIV_AREA, None, None, None, line
        if a < R.CTX_BASE + self.build.num_vi * 0x40:
            vi = (a - R.CTX_BASE) >> 6
            if write and (self.ctx[vi].enabled or (self.td_busy and self.td_vi == vi)):
                return R.R_CTX_ENABLED, "ctx", vi, None, line
            return 0, "ctx", vi, None, line
        if R.GLOBAL_BASE <= line < R.GLOBAL_BASE + 0xC0:
            return 0, "global", None, None, line
        if line == R.TEARDOWN_BASE:
            return 0, "teardown", None, None, line
        if line == R.ERRLOG_BASE:
            return (R.R_READ_ONLY if write else 0), "errlog", None, None, line
        if R.COUNTER_BASE <= line < R.COUNTER_BASE + 8 * len(R.COUNTERS):
            return 0, "counter", None, None, line
        return R.R_NO_REGISTER, None, None, None, line

    # HOST WRITES

    def write(self, addr, data, privileged=False, now=0):
        """Apply a store as the slave splits it into beats. Returns (resp, beats)."""
        beats = []
        data = bytes(data)
        pos = 0
        cursor = addr
        while pos < len(data):
            line = cursor & ~0x3F
            take = min(len(data) - pos, line + 64 - cursor)
            lane = cursor - line
            buf = bytearray(64)
            buf[lane : lane + take] = data[pos : pos + take]
            strobe = ((1 << take) - 1) << lane
            beats.append(self.write_beat(line, bytes(buf), strobe, privileged, now))
            pos += take
            cursor += take
        if any(b.reason for b in beats):
            resp = 2
        elif any(b.open_reason for b in beats):
            resp = None
        else:
            resp = 0
        return resp, beats

    def resolve(self, beats, resp):
        """Settle the beats of a store whose outcome write() left open, from the response seen."""
        for beat in beats:
            if not beat.open_reason:
                continue
            if resp == 0:
                vi, ring, value = beat.pending
                self.set_ring(vi, ring, value)
            else:
                # No other beat of the store was refused, so the SLVERR is this beat's
                beat.reason = beat.open_reason
                self.refuse(beat.pending[0], beat.open_reason)
            beat.open_reason = 0

    def write_beat(self, line, data, strobe, privileged, now):
        reason, kind, vi, chan, line = self.decode(line, True, privileged, strobe)
        beat = Beat(line)
        if reason:
            beat.reason = reason
            self.refuse(vi if line < R.PRIV_BASE else 0, reason)
            return beat
        off = line & 0xFFF
        if kind == "payload":
            merge(self.chan[vi][chan].payload, 0, data, strobe)
        elif kind == "command":
            channel = self.chan[vi][chan]
            merge(channel.command, 0, data[:16], strobe & 0xFFFF)
            if (strobe >> 8) & 0xF == 0xF:
                beat.launch = self.launch(vi, chan, now)
        elif kind == "db":
            self.ring_write(vi, "db", data, strobe, beat)
        elif kind == "mbx":
            self.ctx[vi].head_before = self.ctx[vi].mbx_head
            self.ctx[vi].head_written = now
            self.ring_write(vi, "mbx", data, strobe, beat)
        elif kind == "cq":
            self.ring_write(vi, "cq", data, strobe, beat)
        elif kind == "ctx":
            self.ctx_write(vi, data, strobe, now)
        elif kind == "global":
            self.global_write(line, data, strobe, now)
        elif kind == "teardown":
            self.teardown_write(data, strobe, beat, now)
        elif kind == "counter":
            for k in range(8):
                index = ((line - R.COUNTER_BASE) >> 3) + k
                if (strobe >> (8 * k)) & 0xFF and index < len(R.COUNTERS):
                    self.counters[index] = 0
        return beat

    def refuse(self, vi, reason):
        self.count("HOST_SLVERR")
        self.push_log(R.LOG_HOST_SLVERR, reason, vi or 0, 0, 0)

    def push_log(self, kind, code, vi, node, tag):
        if len(self.log) >= R.LOG_DEPTH:
            self.log_overflow = min(M32, self.log_overflow + 1)
            return
        self.log.append((kind, code, vi, node, tag))

    def ring_write(self, vi, ring, data, strobe, beat):
        ctx = self.ctx[vi]
        word = strobe & 0xFF
        if not word:
            return
        old = {"db": ctx.db_tail, "mbx": ctx.mbx_head, "cq": ctx.cq_head}[ring]
        raw = bytearray(old.to_bytes(8, "little"))
        merge(raw, 0, data[:8], word)
        new = int.from_bytes(raw, "little") & M32
        if ring == "db":
            # DB_HEAD lies between the descriptors known passed and those whose reads returned
            ok = self.tail_fits(ctx, new, ctx.db_head)
            if not ok and self.tail_fits(ctx, new, ctx.db_returned):
                beat.open_reason = R.R_RING_RANGE
                beat.pending = (vi, ring, new)
                return
        elif ring == "mbx":
            ok = (new - ctx.mbx_head) & M32 <= (ctx.mbx_tail - ctx.mbx_head) & M32
        else:
            ok = (new - ctx.cq_head) & M32 <= (ctx.cq_tail - ctx.cq_head) & M32
        if not ok:
            beat.reason = R.R_RING_RANGE
            self.refuse(vi, R.R_RING_RANGE)
            return
        self.set_ring(vi, ring, new)

    @staticmethod
    def tail_fits(ctx, tail, head):
        ahead = (tail - head) & M32
        return (ctx.db_started - head) & M32 <= ahead <= 1 << ctx.log2(0)

    def set_ring(self, vi, ring, value):
        ctx = self.ctx[vi]
        if ring == "db":
            ctx.db_tail = value
        elif ring == "mbx":
            ctx.mbx_head = value
        else:
            ctx.cq_head = value

    def ctx_write(self, vi, data, strobe, now):
        ctx = self.ctx[vi]
        words = ctx.words()
        for k, name in enumerate(("ctrl", "desc_base", "sizes", "mbx_base", "cq_base")):
            raw = bytearray(words[k].to_bytes(8, "little"))
            merge(raw, 0, data[8 * k : 8 * k + 8], (strobe >> (8 * k)) & 0xFF)
            setattr(ctx, name, int.from_bytes(raw, "little"))
        if ctx.ctrl & 1:
            ctx.enabled = True
            ctx.db_tail = ctx.db_head = ctx.mbx_head = ctx.mbx_tail = ctx.cq_head = ctx.cq_tail = 0
            ctx.db_returned = ctx.db_started = 0
            self.mbx[vi] = Mailbox()
            for channel in self.chan[vi]:
                channel.state, channel.code, channel.count, channel.count_known = R.IDLE, 0, 0, True
                channel.launch = None

    def global_write(self, line, data, strobe, now):
        for k in range(8):
            offset = line - R.GLOBAL_BASE + 8 * k
            name = R.GLOBAL_BY_OFFSET.get(offset)
            byte_mask = (strobe >> (8 * k)) & 0xFF
            if name is None or not byte_mask or not R.GLOBALS[name][3]:
                continue
            raw = bytearray(self.globals[name].to_bytes(8, "little"))
            merge(raw, 0, data[8 * k : 8 * k + 8], byte_mask)
            self.globals[name] = int.from_bytes(raw, "little") & ((1 << R.GLOBALS[name][1]) - 1)
            if name == "LIFETIME" and self.quiet_until is None:
                self.quiet_until = now + self.globals[name]

    def teardown_write(self, data, strobe, beat, now):
        if not strobe & 0x1:
            return
        vi = data[0]
        if self.td_busy or vi >= self.build.num_vi or not self.ctx[vi].enabled:
            beat.reason = R.R_TEARDOWN
            self.refuse(0, R.R_TEARDOWN)
            return
        self.ctx[vi].enabled = False
        self.ctx[vi].ctrl &= ~1
        self.td_vi = vi
        # Fenced: no retransmission, no channel change, answers counted as stale
        for key, launch in list(self.live.items()):
            if launch.vi == vi:
                launch.resend_due = None
                self.fenced[key] = self.live.pop(key)
        # The teardown of an idle VI ends quickly, so tests wait on TD_STATUS before the next one
        self.td_busy = False

    # LAUNCH

    def launch(self, vi, chan, now):
        channel = self.chan[vi][chan]
        word = int.from_bytes(channel.command[8:12], "little")
        dst_node = word & 0xFFFF
        dst_vi = (word >> 16) & 0xFF
        size = (word >> 24) & 0x7F
        mailbox = bool(word >> 31)
        va = int.from_bytes(channel.command[0:8], "little") & ((1 << 48) - 1)
        ctx = self.ctx[vi]
        launch = Launch(
            node=self.g("NODE_ID"),
            vi=vi,
            chan=chan,
            mailbox=mailbox,
            dst_node=dst_node,
            dst_vi=dst_vi,
            size=size,
            va=va,
            payload=bytes(channel.payload[: min(size, 64)]),
            pdid=ctx.pdid,
            inc=self.g("INCARNATION"),
            cycle=now,
        )
        channel.launch = launch
        channel.count = (channel.count + 1) & 0xFFFF
        self.launches.append(launch)
        if size == 0 or size > 64 or dst_vi >= self.build.num_vi or dst_node == 0xFFFF:
            launch.bad = True
            launch.final = (R.NACKED, R.ST_BAD_DESC)
            launch.final_cycle = now
            channel.state, channel.code = R.NACKED, R.ST_BAD_DESC
            # Whether a rejected launch counts as a launch is not stated
            channel.count_known = False
            self.loose.add("PKT_LAUNCH")
            self.count("PKT_BAD_CMD")
            return launch
        channel.state, channel.code = R.ONGOING, 0
        self.count("PKT_LAUNCH")
        return launch

    # HOST READS

    def read_word(self, addr, privileged=False, now=None):
        """(expected 64-bit value or None when the model cannot know it, reason)."""
        a = addr & R.WINDOW_MASK
        reason, kind, vi, chan, line = self.decode(a, False, privileged, 0)
        if reason:
            return 0, reason
        off = a & 0x3F
        if kind in ("payload", "command"):
            return 0, 0
        if kind == "status":
            channel = self.chan[vi][chan]
            if off != 0:
                return 0, 0
            if not channel.count_known:
                return None, 0
            return channel.state | channel.code << 8 | channel.count << 16, 0
        ctx = self.ctx[vi] if vi is not None else None
        if kind == "db":
            if off == 8 and ctx.db_head != ctx.db_returned:
                return None, 0
            return {0: ctx.db_tail, 8: ctx.db_head}.get(off, 0), 0
        if kind == "mbx":
            return {0: ctx.mbx_head, 8: ctx.mbx_tail}.get(off, 0), 0
        if kind == "cq":
            return {0: ctx.cq_head, 8: ctx.cq_tail}.get(off, 0), 0
        if kind == "ctx":
            index = off >> 3
            if index >= 5:
                return 0, 0
            value = ctx.words()[index]
            masks = (0xFFFF_FFFF_0001, (1 << 48) - 64, 0x1F1F1F, (1 << 48) - 64, (1 << 48) - 32)
            return value & masks[index], 0
        if kind == "global":
            name = R.GLOBAL_BY_OFFSET.get(a - R.GLOBAL_BASE)
            if name is None:
                return 0, 0
            if name in ("TIME", "STATUS", "PATH_STATUS"):
                return None, 0
            return self.globals[name], 0
        if kind == "counter":
            index = (a - R.COUNTER_BASE) >> 3
            if index >= len(R.COUNTERS):
                return 0, 0
            return self.counters[index], 0
        return None, 0

    # DESCRIPTOR FETCH
    # Counts are free-running modulo 2^32. A count at or behind the one held
    # is old news and changes nothing.

    def _advance(self, vi, held, count, limit, what):
        ctx = self.ctx[vi]
        count &= M32
        if (held - count) & M32 <= 1 << ctx.log2(0):
            return held
        if (count - held) & M32 > (limit - held) & M32:
            self.error(f"VI {vi}: {what} {count} is past {limit}")
            return held
        return count

    def on_desc_read(self, vi, count):
        """The fetch of descriptors below count has started (the AR of descriptor count - 1 was seen)."""
        ctx = self.ctx[vi]
        ctx.db_started = self._advance(vi, ctx.db_started, count, ctx.db_tail, "fetch started up to DB_TAIL")

    def on_desc_returned(self, vi, count):
        """The reads of descriptors below count have all returned."""
        ctx = self.ctx[vi]
        ctx.db_returned = self._advance(vi, ctx.db_returned, count, ctx.db_started, "reads returned up to fetch started")

    def on_db_head(self, vi, count):
        """DB_HEAD is known to be at least count, from a read of it or from a descriptor seen executed."""
        ctx = self.ctx[vi]
        ctx.db_head = self._advance(vi, ctx.db_head, count, ctx.db_returned, "DB_HEAD up to reads returned")

    # SENDER SIDE

    def on_tx_request(self, head, payload, now):
        """A request packet left this NIC. Returns the launch it belongs to."""
        index, gen, attempt = pk.tag_fields(head["tag"])
        key = (index, gen)
        if index >= self.build.num_track:
            self.error(f"tag index {index} beyond NUM_TRACK")
        if head["path"] >= self.build.num_path or not (self.g("PATH_ENABLE") >> head["path"]) & 1:
            self.error(f"packet sent on path {head['path']}, not an enabled path")
        launch = self.live.get(key)
        late = self.done.get(key)
        if key in self.fenced:
            self.error(f"{self.fenced[key]}: copy with attempt {attempt} at cycle {now} after its VI was torn down")
            return self.fenced[key]
        if launch is None and late is not None:
            # A copy requested before the ACK still leaves, once
            if not late.copy_owed:
                self.error(f"{late}: copy at cycle {now} after it finished")
            late.copy_owed = False
            late.copies.append((attempt, now, head["path"]))
            return late
        if launch is None:
            if attempt != 0:
                self.error(f"first copy of tag {index}/{gen} has attempt {attempt}")
            launch = self._match_launch(head, payload)
            if launch is None:
                self.error(f"packet {pk.OPCODE_NAMES.get(head['opcode'])} tag {index}/{gen} matches no launch")
                return None
            launch.index, launch.gen = index, gen
            self.live[key] = launch
        else:
            last_attempt = launch.copies[-1][0]
            if attempt != (last_attempt + 1) & 0xF:
                self.error(f"{launch}: copy with attempt {attempt} after attempt {last_attempt}")
            if launch.resend_due is None:
                self.error(f"{launch}: copy at cycle {now} that no timeout or NACK asked for")
            elif now < launch.resend_due:
                self.error(f"{launch}: copy at cycle {now}, earlier than {launch.resend_due}")
            if payload != launch.payload:
                self.error(f"{launch}: resent payload differs")
            last_path = launch.copies[-1][2]
            if head["path"] == last_path and len(self.usable_paths() - {last_path}) > 0:
                self.error(f"{launch}: resend on path {last_path} again while another path is usable")
            if launch.mailbox and launch.copies:
                stop = self.g("LIFETIME") - self.g("FABRIC_LAT") - self.g("RX_HOLD")
                if now - launch.copies[0][1] > stop:
                    self.error(f"{launch}: mailbox copy left {now - launch.copies[0][1]} cycles after the first")
            launch.resend_due = None
        if launch.copies and len(launch.copies) >= self.g("RETRY_LIMIT"):
            self.error(f"{launch}: copy beyond RETRY_LIMIT")
        for name, value in launch.expected_head().items():
            if head[name] != value:
                self.error(f"{launch}: head field {name} is {head[name]!r}, expected {value!r}")
        if head["src_node"] != self.g("NODE_ID"):
            self.error(f"{launch}: src_node {head['src_node']:#x}")
        if payload != launch.payload:
            self.error(f"{launch}: payload differs")
        launch.copies.append((attempt, now, head["path"]))
        return launch

    def _match_launch(self, head, payload):
        for launch in self.launches:
            if launch.index is None and not launch.bad and launch.final is None:
                want = launch.expected_head()
                if all(head[k] == v for k, v in want.items()) and payload == launch.payload:
                    return launch
        return None

    def on_rx_answer(self, head, now):
        """An ACK or NACK was delivered to this NIC."""
        index, gen, attempt = pk.tag_fields(head["tag"])
        if head["path"] < self.build.num_path:
            self.path_timeouts[head["path"]] = 0
            self.path_answered[head["path"]] = now
            self.failed_paths.discard(head["path"])
        if head["inc"] != self.g("INCARNATION"):
            self.count("STALE_INCARNATION")
            return
        if (index, gen) in self.fenced:
            self.count("STALE_ANSWER")
            return
        launch = self.live.get((index, gen))
        if launch is None:
            late = self.done.get((index, gen))
            if late is not None and head["opcode"] == pk.ACK and late.final[0] != R.ACKED:
                drain = getattr(late, "drain_until", None)
                if drain is not None and now <= drain + self.DRAIN_SLACK:
                    if now >= drain - self.DRAIN_SLACK:
                        self.loose.update(("ACK_RX", "STALE_ANSWER"))
                    self.count("ACK_RX")
                    late.answers.append((now, head["opcode"], head["nack"], attempt))
                    self._set_final(late, R.ACKED, R.ST_OK, now)
                    return
            self.count("STALE_ANSWER")
            return
        launch.answers.append((now, head["opcode"], head["nack"], attempt))
        if head["opcode"] == pk.ACK:
            if launch.resend_due is not None and launch.resend_kind == "timeout":
                # The NIC may not have popped its timer yet, so it may count no timeout
                self.loose.update(("TIMEOUT", "RETRANSMIT"))
            self.count("ACK_RX")
            self.finish(launch, R.ACKED, R.ST_OK, now)
            return
        if attempt != launch.copies[-1][0]:
            self.count("STALE_ANSWER")
            return
        self.count("NACK_RX")
        code = head["nack"]
        if code == pk.N_PROT or code == pk.N_STALE:
            self.finish(launch, R.NACKED, R.ST_PROT if code == pk.N_PROT else R.ST_OK, now)
            return
        if code not in R.NACK_TO_STATUS:
            self.error(f"{launch}: NACK code {code}")
            return
        if len(launch.copies) >= self.g("RETRY_LIMIT"):
            self.count("RETRY_EXHAUSTED")
            self.finish(launch, R.NACKED, R.NACK_TO_STATUS[code], now)
            return
        shift = min(launch.backoff_nacks, self.g("BACKOFF_MAX"))
        launch.backoff_nacks += 1
        self.count("RETRANSMIT")
        launch.resend_due = now + (self.g("BACKOFF_BASE") << shift) - 2
        launch.resend_kind = "nack"
        self._check_mailbox_stop(launch)

    def tick(self, now):
        """Run the timeouts whose windows have closed. Returns launches finished by timeout."""
        finished = []
        for launch in list(self.live.values()):
            if launch.resend_due is not None or not launch.copies:
                continue
            due = launch.copies[-1][1] + self.g("TIMEOUT")
            if now < due:
                continue
            self.count("TIMEOUT")
            self._path_timeout(launch.copies[-1][2], now)
            if len(launch.copies) >= self.g("RETRY_LIMIT"):
                self.count("RETRY_EXHAUSTED")
                self.finish(launch, R.TIMEOUT, R.ST_TIMEOUT, now)
                finished.append(launch)
                continue
            self.count("RETRANSMIT")
            launch.resend_due = due - 2
            launch.resend_kind = "timeout"
            self._check_mailbox_stop(launch)
        return finished

    def _path_timeout(self, path, now=None):
        if path >= self.build.num_path:
            return
        answered = self.path_answered[path]
        if answered is not None and now is not None and now - answered <= min(self.g("TIMEOUT"), self.g("BACKOFF_BASE")) + 64:
            # The lazy wheel may pop this timeout after that answer, so the run of timeouts can differ
            self.loose.add("PATH_FAILED")
        self.path_timeouts[path] += 1
        if self.path_timeouts[path] >= self.g("PATH_FAIL_CNT") and path not in self.failed_paths:
            self.failed_paths.add(path)
            self.count("PATH_FAILED")

    def usable_paths(self):
        enabled = {p for p in range(self.build.num_path) if (self.g("PATH_ENABLE") >> p) & 1}
        return (enabled - self.failed_paths) or enabled

    def _check_mailbox_stop(self, launch):
        if not launch.mailbox:
            return
        stop = self.g("LIFETIME") - self.g("FABRIC_LAT") - self.g("RX_HOLD")
        if launch.resend_due - launch.copies[0][1] > stop:
            self.count("MBX_EXPIRED")
            self.finish(launch, R.TIMEOUT, R.ST_TIMEOUT, launch.resend_due)

    def finish(self, launch, state, code, now):
        if state != R.ACKED and launch.mailbox and len(launch.copies) > 1 and state == R.NACKED:
            # An earlier copy may have been enqueued, so the NACK's code is not reported
            state, code = R.TIMEOUT, R.ST_TIMEOUT
        if state != R.ACKED and (len(launch.copies) > 1 or code == R.ST_TIMEOUT):
            # The failure waits D after the last copy, and an ACK in that time turns it into OK
            launch.drain_until = launch.copies[-1][1] + self.g("DRAIN")
        self.live.pop(launch.key, None)
        self.done[launch.key] = launch
        launch.copy_owed = launch.resend_due is not None and state == R.ACKED
        launch.resend_due = None
        self._set_final(launch, state, code, now)

    def _set_final(self, launch, state, code, now):
        launch.final = (state, code)
        launch.final_cycle = now
        channel = self.chan[launch.vi][launch.chan]
        if channel.launch is launch:
            channel.state, channel.code = state, code

    def resend_overdue(self, now, window):
        """Launches whose requested copy has not left within the window."""
        return [x for x in self.live.values() if x.resend_due is not None and now > x.resend_due + window]

    # RECEIVER SIDE

    def on_rx_packet(self, flits, vc, now, head_cycle=None):
        """A packet was delivered whole to this NIC. Returns the verdict as text."""
        head, payload, ok = pk.parse(flits)
        if not ok:
            self.count("RX_CRC_ERR")
            return "crc"
        opcode = head["opcode"]
        if opcode not in pk.VC_OF or pk.VC_OF[opcode] != vc:
            self.count("RX_BAD_OPCODE")
            self._loosen_drop(opcode)
            return "opcode"
        ranges = {pk.WRITE: (1, 1024), pk.MBX: (1, 64), pk.READ_REQ: (1, 65536), pk.READ_RESP: (1, 1024)}
        low, high = ranges.get(opcode, (0, 0))
        count = 1 + pk.payload_flits(opcode, head["va"], head["len"])
        if not low <= head["len"] <= high or count != len(flits):
            self.count("RX_BAD_LEN")
            self._loosen_drop(opcode)
            return "len"
        if head["dst_node"] != self.g("NODE_ID"):
            self.count("RX_BAD_NODE")
            self._loosen_drop(opcode)
            return "node"
        if head["dst_vi"] >= self.build.num_vi:
            self.count("RX_BAD_VI")
            self._loosen_drop(opcode)
            return "vi"
        self.count("RX_PACKETS")
        if opcode in (pk.ACK, pk.NACK):
            self.on_rx_answer(head, now)
            return "answer"
        if opcode == pk.WRITE:
            return self._rx_write(head, payload, now)
        if opcode == pk.MBX:
            return self._rx_mailbox(head, payload, now, head_cycle if head_cycle is not None else now)
        return "unmodelled"

    def _loosen_drop(self, opcode):
        self.loose.add("RX_PACKETS")
        if opcode == pk.MBX:
            self.loose.add("MBX_RX")

    def _answer(self, head, opcode, code, options=None):
        self.expected_answers.append(
            {
                "opcode": opcode,
                "nack": code,
                "dst_node": head["src_node"],
                "src_node": self.g("NODE_ID"),
                "dst_vi": head["src_vi"],
                "tag": head["tag"],
                "inc": head["inc"],
                "path": head["path"],
                "options": options or [(opcode, code)],
            }
        )

    def _rx_write(self, head, payload, now):
        ctx = self.ctx[head["dst_vi"]]
        if not ctx.enabled or ctx.pdid != head["pdid"]:
            self.count("NACK_PROT_TX")
            self._answer(head, pk.NACK, pk.N_PROT)
            return "prot"
        faults = set()
        transient = False
        for page in range(head["va"] >> 12, ((head["va"] + head["len"] - 1) >> 12) + 1):
            code, passing = self.fault_of(ctx.asid, page << 12)
            if code != R.MF_NONE:
                faults.add(code)
                transient |= passing
        if faults - {R.MF_PAGE}:
            self.count("NACK_PROT_TX")
            self._answer(head, pk.NACK, pk.N_PROT)
            return "prot"
        if faults:
            options = [(pk.NACK, pk.N_FAULT)] + ([(pk.ACK, 0)] if transient else [])
            self._answer(head, pk.NACK, pk.N_FAULT, options)
            self.loose.update(("NACK_FAULT_TX", "WRITE_RX") if transient else ())
            if not transient:
                self.count("NACK_FAULT_TX")
            return "fault"
        self.count("WRITE_RX")
        self._answer(head, pk.ACK, 0)
        return "ack"

    def dedup_set(self, head):
        index, gen, _ = pk.tag_fields(head["tag"])
        return (index ^ gen ^ head["src_node"] ^ head["inc"]) % (self.build.num_dedup // 4)

    def _rx_mailbox(self, head, payload, now, head_cycle):
        self.count("MBX_RX")
        if self.quiet_until is None or now < self.quiet_until:
            self.count("MBX_QUIET_DROP")
            return "quiet"
        ctx = self.ctx[head["dst_vi"]]
        box = self.mbx[head["dst_vi"]]
        if not ctx.enabled or ctx.pdid != head["pdid"]:
            self.count("MBX_NACK_PROT")
            self._answer(head, pk.NACK, pk.N_PROT)
            return "prot"
        index, gen, _ = pk.tag_fields(head["tag"])
        key = (head["src_node"], head["inc"], index, gen)
        entry = self.dedup.get(key)
        lifetime = self.g("LIFETIME")
        if entry is not None and entry[0] == "delivered" and head_cycle - entry[1] > lifetime:
            entry = None
        if entry is not None:
            self.count("MBX_DUP")
            if entry[0] == "delivered":
                self._answer(head, pk.ACK, 0)
                return "dup_ack"
            return "dup_drop"
        if box.recovering or self._set_live(head, now) >= 4:
            self.count("MBX_NACK_BUSY")
            self._answer(head, pk.NACK, pk.N_BUSY)
            return "busy"
        size = 1 << ctx.log2(8)
        if box.reserved - ctx.mbx_head >= size:
            self.count("MBX_NACK_FULL")
            self._answer(head, pk.NACK, pk.N_FULL)
            return "full"
        box.reserved += 1
        self.dedup[key] = ("pending", head_cycle)
        message = Message(key, head, payload, head_cycle, tail=now)
        box.pending.append(message)
        if box.reserved - 1 - ctx.head_before >= size and now - ctx.head_written <= self.HEAD_RACE:
            # The NIC may have judged FULL against the head before the write
            self._answer(head, pk.NACK, pk.N_FULL)
            self.expected_answers[-1]["alternative"] = (head["dst_vi"], message)
            return "accept_or_full"
        return "accept"

    def _set_live(self, head, now):
        target = self.dedup_set(head)
        live = 0
        for key, (state, stamp) in self.dedup.items():
            probe = {"tag": pk.make_tag(key[2], key[3]), "src_node": key[0], "inc": key[1]}
            if self.dedup_set(probe) != target:
                continue
            # A delivered way stops hitting at age L but is free only past L + H
            if state == "pending" or now - stamp <= self.g("LIFETIME") + self.g("RX_HOLD"):
                live += 1
        return live

    def mailbox_of(self, asid, addr):
        """(vi, slot position in the ring) of a mailbox slot address, or None."""
        for vi, ctx in enumerate(self.ctx):
            if not ctx.enabled or ctx.asid != asid:
                continue
            base = ctx.mbx_base & ((1 << 48) - 64)
            size = 1 << ctx.log2(8)
            if base <= addr < base + size * 64:
                return vi, (addr - base) >> 6
        return None

    def on_slot_aw(self, vi):
        self.mbx[vi].slot_writes_out += 1

    def on_slot_bresp(self, vi, position, data, fault, now):
        """A slot write got its B response. Publishes, and asks for ACKs or FAULT NACKs."""
        ctx = self.ctx[vi]
        box = self.mbx[vi]
        box.slot_writes_out -= 1
        size = 1 << ctx.log2(8)
        match = None
        for message in box.pending:
            if not message.written and data == message.payload + bytes(64 - len(message.payload)):
                match = message
                break
        if match is None:
            self.error(f"VI {vi} slot {position} written with data of no pending message")
        elif fault:
            box.recovering = True
            box.fault_seen = True
        else:
            match.written = True
            match.slot = position
            window = [(ctx.mbx_tail + k) % size for k in range(len(box.pending))]
            taken = [m.slot for m in box.pending if m is not match and m.written]
            if position not in window or position in taken:
                self.error(f"VI {vi} message written to slot {position}, free slots were {window}")
        if box.recovering and box.slot_writes_out == 0:
            for message in box.pending:
                self._drop_alternative(message)
                self.count("MBX_NACK_FAULT")
                self._answer(message.head, pk.NACK, pk.N_FAULT)
                self.dedup.pop(message.key, None)
            box.pending = []
            box.reserved = ctx.mbx_tail
            box.recovering = False
            return match
        while not box.recovering:
            ready = [m for m in box.pending if m.written and m.slot == ctx.mbx_tail % size]
            if not ready:
                break
            message = ready[0]
            box.pending.remove(message)
            self._drop_alternative(message)
            message.delivered = True
            box.ring[ctx.mbx_tail] = message
            self.history.append(message)
            ctx.mbx_tail = (ctx.mbx_tail + 1) & M32
            self.dedup[message.key] = ("delivered", message.arrival)
            self.count("MBX_DELIVERED")
            self._answer(message.head, pk.ACK, 0)
        return match

    def _drop_alternative(self, message):
        self.expected_answers = [a for a in self.expected_answers if a.get("alternative", (None, None))[1] is not message]

    def _take_alternative(self, vi, message):
        """The NIC answered FULL for a message the model had accepted: undo the reservation."""
        box = self.mbx[vi]
        if message in box.pending and not message.written:
            box.pending.remove(message)
            box.reserved -= 1
            self.dedup.pop(message.key, None)
            self.count("MBX_NACK_FULL")
        else:
            self.error(f"NACK FULL for a mailbox message already written to VI {vi}")

    # ANSWERS SENT BY THIS NIC

    def on_tx_answer(self, head, now):
        """An ACK or NACK left this NIC: it must be one the model asked for."""
        for k, want in enumerate(self.expected_answers):
            if want["tag"] == head["tag"] and want["inc"] == head["inc"] and want["dst_node"] == head["dst_node"]:
                del self.expected_answers[k]
                if "alternative" in want:
                    self._take_alternative(*want["alternative"])
                if (head["opcode"], head["nack"]) not in want["options"]:
                    self.error(
                        f"answer to tag {pk.tag_fields(head['tag'])} is {pk.OPCODE_NAMES[head['opcode']]} "
                        f"code {head['nack']}, expected one of {want['options']}"
                    )
                for name in ("dst_vi", "path", "src_node"):
                    if head[name] != want[name]:
                        self.error(f"answer field {name} is {head[name]}, expected {want[name]}")
                if head["pdid"] != 0 or head["va"] != 0 or head["len"] != 0:
                    self.error("answer carries non-zero pdid, va or len")
                return want
        self.error(f"unexpected answer {pk.OPCODE_NAMES.get(head['opcode'])} tag {pk.tag_fields(head['tag'])}")
        return None


def merge(target, offset, data, strobe):
    for i in range(len(data)):
        if (strobe >> i) & 1:
            target[offset + i] = data[i]
