"""Packet source, answer sink, register bus and reference checks around kh_rx and kh_axi_m."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

from env.memory import MemoryModel
from env.packet import (
    FLIT_BYTES,
    PAGE_BYTES,
    MemFault,
    Nack,
    Opcode,
    Status,
    head_to_bytes,
    place_payload,
    read_tag_pack,
    tag_pack,
)

PERIOD_PS = 2500
VERDICT_DELAY = 2  # tail taken to verdict, at least
RB_CONTEXT = 7
CTR = {"WRITE_RX": 19, "NACK_PROT_TX": 20, "NACK_FAULT_TX": 21, "RX_HOLD_DROP": 31, "RESP_NO_ACK_SLOT": 33,
       "READ_STALE": 34, "SERVED_BUSY": 39}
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
JOB_FIELDS = (("src_va", 48), ("dst_va", 48), ("len", 32), ("peer_node", 16), ("peer_vi", 8), ("vi", 8),
              ("pdid", 16), ("peer_inc", 16), ("read_tag", 32), ("path", 4))
OFFER_FIELDS = (("index", 8), ("gen", 24))
OPEN_FIELDS = (("index", 8), ("gen", 24), ("va", 48), ("len", 32), ("vi", 8), ("asid", 16), ("msg_slot", 8),
               ("msg_gen", 16))
DONE_FIELDS = (("slot", 8), ("gen", 16), ("status", 8))
ECC_FIELDS = (("corrected", 3), ("uncorrected", 3), ("ram", 8), ("index", 16), ("disable_vi", 1))
RB_FIELDS = (("valid", 1), ("write", 1), ("priv", 1), ("region", 4), ("vi", 8), ("chan", 2), ("line", 6),
             ("wdata", 512), ("wstrb", 64))
ABORT_FIELDS = (("index", 8), ("gen", 16), ("msg_slot", 8), ("msg_gen", 16), ("status", 8))
CHUNK_BYTES = 0x10000
BLOCK_BYTES = 0x400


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
    def __init__(self, bench, opcode, vi, va, payload, pdid, verdict_ok=True, arrival_age=0, extra=None):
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
        self.length = len(self.payload) if opcode in (Opcode.WRITE, Opcode.READ_RESP) else 64
        fields = {
            "opcode": opcode, "dst_node": 1, "src_node": self.src_node, "dst_vi": vi, "src_vi": self.src_vi,
            "pdid": pdid, "path": self.path, "tag": self.tag, "va": va, "len": self.length, "inc": self.inc,
        }
        fields.update(extra or {})
        if opcode == Opcode.READ_ERR:
            fields["len"] = 0
        self.fields = fields
        self.vc = 1 if opcode in (Opcode.READ_RESP, Opcode.READ_ERR) else 0
        self.flits = [int.from_bytes(head_to_bytes(fields), "little")]
        if opcode in (Opcode.WRITE, Opcode.READ_RESP):
            self.flits += [int.from_bytes(f, "little") for f in place_payload(fields, self.payload)]
        self.expect = None  # answer as (nack, code), "drop", or None for no answer
        self.answered = 0
        self.answer_cycle = None
        self.lost = False  # in flight at a reset
        self.fenced = False  # its VI was torn down before the answer
        self.fault_based = False  # the outcome depends on memory faults
        self.chunk = None  # read chunk a READ_RESP or READ_ERR names
        self.may_drop = False  # a READ_RESP that may find no answer slot
        self.job = None  # served job seen for a READ_REQ


class Chunk:
    """Reference state of one read-table entry, from the specification."""

    def __init__(self, index, gen, vi, asid, va, length, slot, msg_gen):
        self.index, self.gen, self.vi, self.asid = index, gen, vi, asid
        self.va, self.length, self.slot, self.msg_gen = va, length, slot, msg_gen
        self.state = "open"  # open, closing, closed
        self.status = None
        self.needed = set(range((va % CHUNK_BYTES) // BLOCK_BYTES, ((va + length - 1) % CHUNK_BYTES) // BLOCK_BYTES + 1))
        self.blocks = set()
        self.pending = 0  # READ_RESP accepted and not yet answered
        self.reported = 0

    @property
    def read_tag(self):
        return read_tag_pack(self.index, self.gen)

    def covers(self, va, length):
        return self.va <= va and va + length <= self.va + self.length

    def settle(self):
        if self.state == "open" and self.pending == 0 and self.needed <= self.blocks:
            self.state, self.status = "closing", Status.OK
        if self.state == "closing" and self.pending == 0:
            self.state = "closed"


class Bench:
    def __init__(self, dut, seed, num_vi, rx_hold=100000, **memory_args):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_vi = num_vi
        self.cycle = 0
        self.limit = 0
        self.serial = 0
        self.errors = []
        self.cfg = {"node_id": 1, "rx_hold": rx_hold, "path_enable": 0xFFFF, "incarnation": 0x5A17,
                    "read_timeout": 1 << 30}
        self.memory = MemoryModel(dut.i_clk, lambda name: getattr(dut, name), reset=dut.i_rst_n, seed=seed + 1,
                                  period_ps=PERIOD_PS, **memory_args)
        self.vis = {}
        self.queue = deque()
        self.current = None
        self.flit = 0
        self.rx_gap = 0.0
        self.verdicts = deque()  # (cycle, ok)
        self.taken = deque()  # packets fully taken, waiting for a verdict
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
        # VC1 and read path
        self.queue1 = deque()
        self.current1 = None
        self.flit1 = 0
        self.verdicts1 = deque()
        self.rx1_ready_low = 0
        self.job_ready_p = 1.0
        self.chunk_ready_p = 1.0
        self.done_ready_p = 1.0
        self.offers = deque()  # (index, gen) taken from o_chunk
        self.next_gen = {}  # index -> generation the next offer must carry
        self.open_queue = deque()
        self.chunks = {}  # index -> Chunk of the current opening
        self.all_chunks = []
        self.jobs = []
        self.chunk_dones = []
        self.aborts = []  # [cycle, fields, model]: kh_rel closing the chunk of a failed READ_REQ
        self.abort_cycles = []  # cycles an abort was driven
        # Context writes and teardowns due at a fixed cycle: cycle -> [(kind, args)]
        self.scheduled = {}
        self.actions = []  # callables run once at the start of the next cycle
        self.head_hook0 = None  # called with a VC0 packet when its head is taken
        self.head_hook1 = None
        self.ecc_corrected = 0
        self.ecc_uncorrected = 0
        self.ecc_reports = []  # (cycle, ram, index, disable_vi) of uncorrectable reads
        # Reference ECC outcome, set by tests that corrupt a RAM word
        self.ecc_want_corrected = 0
        self.ecc_want_reports = []  # (ram, index, disable_vi)

    # SETUP

    def start(self):
        # The first clock edge comes before scheduled writes, so reset is written at once
        self.dut.i_rst_n.value = Immediate(0)
        Clock(self.dut.i_clk, PERIOD_PS, unit="ps").start(start_high=True)
        self.dut.i_rst_n.value = 0
        self._idle()
        self.memory.start()

    def _idle(self):
        d = self.dut
        for name in ("i_rx0_valid", "i_rx0_flit", "i_rx0_arrival", "i_rx0_verdict_valid", "i_rx0_verdict_ok",
                     "i_rx1_valid", "i_rx1_flit", "i_rx1_arrival", "i_rx1_verdict_valid", "i_rx1_verdict_ok",
                     "i_rb_req", "i_teardown", "i_open_valid", "i_open", "i_chunk_abort_valid",
                     "i_chunk_abort"):
            getattr(d, name).value = 0
        d.i_job_ready.value = 0
        d.i_chunk_ready.value = 0
        d.i_chunk_done_ready.value = 0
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
        self.rb_queue.append(pack(RB_FIELDS, {"valid": 1, "write": 1, "priv": 1, "region": RB_CONTEXT, "vi": vi,
                                              "wdata": data, "wstrb": 0xFF}))
        ctx.enabled = enable

    def context_at(self, cycle, vi, strb, enable=False, pdid=0, asid=0):
        """CTX_CTRL write with byte strobes, driven in the given cycle and applied to the reference then."""
        data = int(enable) | (pdid << 16) | (asid << 32)
        self.scheduled.setdefault(cycle, []).append(("rb", (vi, data, strb)))

    def teardown_at(self, cycle, vi):
        """Teardown pulse in the given cycle. A decision in that cycle already sees it."""
        assert cycle > self.cycle
        self.scheduled.setdefault(cycle, []).append(("teardown", vi))
        if cycle == self.cycle + 1:
            self.vis[vi].enabled = False

    def _apply_context(self, vi, data, strb):
        ctx = self.vis[vi]
        if strb & 1:
            ctx.enabled = bool(data & 1)
        for byte in range(2):
            if strb >> (2 + byte) & 1:
                ctx.pdid = (ctx.pdid & ~(0xFF << 8 * byte)) | (data >> (16 + 8 * byte) & 0xFF) << 8 * byte
            if strb >> (4 + byte) & 1:
                ctx.asid = (ctx.asid & ~(0xFF << 8 * byte)) | (data >> (32 + 8 * byte) & 0xFF) << 8 * byte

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

    def read_request(self, vi, pdid=None, length=None):
        ctx = self.vis[vi]
        length = self.rng.randint(1, 0x10000) if length is None else length
        extra = {"aux_va": self.rng.getrandbits(48), "read_tag": self.rng.getrandbits(32), "len": length}
        packet = Packet(self, Opcode.READ_REQ, vi, self.rng.getrandbits(48), b"", ctx.pdid if pdid is None else pdid,
                        extra=extra)
        self.queue.append(packet)
        self.packets.append(packet)
        return packet

    # READ PATH

    def open_chunk(self, vi, va, length, slot=None, msg_gen=None):
        """Open the oldest offered entry for a chunk of the local VA range."""
        assert self.offers, "no read-table entry offered"
        assert va // CHUNK_BYTES == (va + length - 1) // CHUNK_BYTES, "chunk crosses 64 KiB"
        index, gen = self.offers.popleft()
        ctx = self.vis[vi]
        chunk = Chunk(index, gen, vi, ctx.asid, va, length, self.rng.randrange(256) if slot is None else slot,
                      self.rng.randrange(0x10000) if msg_gen is None else msg_gen)
        self.open_queue.append(chunk)
        return chunk

    def read_resp(self, chunk, offset, length, inc=None, read_tag=None, verdict_ok=True, payload=None, va=None):
        va = chunk.va + offset if va is None else va
        payload = bytes(self.rng.getrandbits(8) for _ in range(length)) if payload is None else payload
        extra = {"peer_inc": self.cfg["incarnation"] if inc is None else inc,
                 "read_tag": chunk.read_tag if read_tag is None else read_tag}
        packet = Packet(self, Opcode.READ_RESP, chunk.vi, va, payload, 0x77, verdict_ok, extra=extra)
        packet.chunk = chunk
        self.queue1.append(packet)
        self.packets.append(packet)
        return packet

    def resend(self, packet):
        """A second copy of a READ_RESP, same tag and bytes."""
        copy = Packet.__new__(Packet)
        copy.__dict__.update(packet.__dict__)
        copy.expect, copy.answered, copy.answer_cycle = None, 0, None
        self.queue1.append(copy)
        self.packets.append(copy)
        return copy

    def read_err(self, chunk, status, inc=None, read_tag=None):
        extra = {"peer_inc": self.cfg["incarnation"] if inc is None else inc, "nack": int(status),
                 "read_tag": chunk.read_tag if read_tag is None else read_tag}
        packet = Packet(self, Opcode.READ_ERR, chunk.vi, 0, b"", 0x77, extra=extra)
        packet.chunk = chunk
        self.queue1.append(packet)
        self.packets.append(packet)
        return packet

    def abort(self, chunk, status, delay=0, model=True, **override):
        """kh_rel reports the chunk's READ_REQ as failed; fields can be overridden to miss."""
        fields = {"index": chunk.index, "gen": chunk.gen & 0xFFFF, "msg_slot": chunk.slot, "msg_gen": chunk.msg_gen,
                  "status": int(status)}
        fields.update(override)
        self.aborts.append([self.cycle + delay, fields, model])
        self.aborts.sort(key=lambda item: item[0])

    def apply_abort(self, fields):
        """An abort closes the open chunk it names, exactly as a READ_ERR does."""
        chunk = self.chunks.get(fields["index"])
        if chunk is not None and chunk.state == "open" and chunk.slot == fields["msg_slot"] \
                and chunk.msg_gen == fields["msg_gen"] and chunk.gen & 0xFFFF == fields["gen"]:
            chunk.state, chunk.status = "closing", fields["status"]
            chunk.settle()

    def chunk_pieces(self, chunk):
        """READ_RESP pieces of a chunk, cut at local 1 KiB boundaries."""
        pieces = []
        va = chunk.va
        end = chunk.va + chunk.length
        while va < end:
            stop = min(end, (va // BLOCK_BYTES + 1) * BLOCK_BYTES)
            pieces.append((va - chunk.va, stop - va))
            va = stop
        return pieces

    # REFERENCE

    def outcome(self, packet):
        """Answer the specification gives, judged when the verdict arrives."""
        if not packet.verdict_ok:
            return None
        ctx = self.vis.get(packet.vi)
        if packet.opcode == Opcode.WRITE and packet.arrival_age > self.cfg["rx_hold"] + 64:
            return "drop"
        if packet.opcode == Opcode.READ_RESP:
            return self._read_resp_outcome(packet)
        if packet.opcode == Opcode.READ_ERR:
            chunk = packet.chunk
            if packet.fields["peer_inc"] == self.cfg["incarnation"] and chunk.state == "open" \
                    and packet.fields["read_tag"] == chunk.read_tag:
                chunk.state, chunk.status = "closing", packet.fields["nack"]
                chunk.settle()
            return None
        prot = ctx is None or not ctx.enabled or ctx.pdid != packet.pdid
        if packet.opcode == Opcode.READ_REQ:
            return (1, Nack.PROT) if prot else "serve"
        if prot:
            return (1, Nack.PROT)
        return self._write_outcome(packet, ctx.asid)

    def _read_resp_outcome(self, packet):
        chunk = packet.chunk
        packet.refused = False
        if packet.arrival_age > self.cfg["rx_hold"] + 64:
            return "drop"
        if packet.fields["peer_inc"] != self.cfg["incarnation"]:
            packet.stale = True
            return "drop"
        ctx = self.vis.get(packet.vi)
        if ctx is None or not ctx.enabled:
            packet.refused = True
            return (1, Nack.PROT)
        if chunk.state != "open" or packet.fields["read_tag"] != chunk.read_tag \
                or not chunk.covers(packet.va, packet.length):
            packet.stale = True
            return (1, Nack.STALE)
        chunk.pending += 1
        return self._write_outcome(packet, chunk.asid)

    def _write_outcome(self, packet, asid):
        packet.fault_based = True
        codes = set()
        first = packet.va & ~63
        last = (packet.va + packet.length - 1) & ~63
        for page in range(first >> 12, (last >> 12) + 1):
            entry = self.memory.smmu.entry(asid, page << 12)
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
        while self.actions:
            self.actions.pop(0)()
        d.i_cfg.value = pack(CFG_FIELDS, self.cfg)
        if self.in_reset:
            self._idle()
            await ReadOnly()
            if int(d.o_chunk_abort_ready.value):
                self.error("chunk abort ready during reset")
            return

        # Register bus and teardown
        d.i_rb_req.value = self.rb_queue.popleft() if self.rb_queue else 0
        d.i_teardown.value = 0
        if self.teardown is not None:
            d.i_teardown.value = (1 << 8) | self.teardown
            self.teardown = None
        for kind, args in self.scheduled.pop(self.cycle, []):
            if kind == "rb":
                vi, data, strb = args
                d.i_rb_req.value = pack(RB_FIELDS, {"valid": 1, "write": 1, "priv": 1, "region": RB_CONTEXT,
                                                    "vi": vi, "wdata": data, "wstrb": strb})
                self._apply_context(vi, data, strb)
            else:
                d.i_teardown.value = (1 << 8) | args
        # A decision made in the next cycle sees a teardown of that cycle
        for kind, args in self.scheduled.get(self.cycle + 1, []):
            if kind == "teardown":
                self.vis[args].enabled = False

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

        # VC1 flits and verdicts
        if self.current1 is None and self.queue1 and self.rng.random() >= self.rx_gap:
            self.current1 = self.queue1.popleft()
            self.flit1 = 0
            self.current1.arrival = (self.cycle - self.current1.arrival_age) & 0xFFFFFFFF
        packet1 = self.current1
        if packet1 is not None:
            head = self.flit1 == 0
            tail = self.flit1 == len(packet1.flits) - 1
            d.i_rx1_valid.value = 1
            d.i_rx1_flit.value = (int(head) << 513) | (int(tail) << 512) | packet1.flits[self.flit1]
            d.i_rx1_arrival.value = packet1.arrival
        else:
            d.i_rx1_valid.value = 0
        d.i_rx1_verdict_valid.value = 0
        if self.verdicts1 and self.verdicts1[0][0] <= self.cycle:
            _, verdict_packet = self.verdicts1.popleft()
            d.i_rx1_verdict_valid.value = 1
            d.i_rx1_verdict_ok.value = int(verdict_packet.verdict_ok)
            verdict_packet.expect = self.outcome(verdict_packet)
            verdict_packet.decided_cycle = self.cycle

        # Read table opens and the kh_tx and kh_rel sides
        d.i_open_valid.value = 0
        if self.open_queue:
            chunk = self.open_queue.popleft()
            d.i_open_valid.value = 1
            d.i_open.value = pack(OPEN_FIELDS, {"index": chunk.index, "gen": chunk.gen, "va": chunk.va,
                                                "len": chunk.length, "vi": chunk.vi, "asid": chunk.asid,
                                                "msg_slot": chunk.slot, "msg_gen": chunk.msg_gen})
            if not self.vis[chunk.vi].enabled:
                chunk.state, chunk.status = "closing", Status.FLUSHED
                chunk.settle()
            self.chunks[chunk.index] = chunk
            self.all_chunks.append(chunk)
        # Chunk aborts from kh_rel, taken in the cycle they are driven
        d.i_chunk_abort_valid.value = 0
        if self.aborts and self.aborts[0][0] <= self.cycle:
            _, fields, model = self.aborts.pop(0)
            d.i_chunk_abort_valid.value = 1
            d.i_chunk_abort.value = pack(ABORT_FIELDS, fields)
            self.abort_cycles.append(self.cycle)
            if model:
                self.apply_abort(fields)

        job_ready = int(self.rng.random() < self.job_ready_p)
        chunk_ready = int(self.rng.random() < self.chunk_ready_p)
        done_ready = int(self.rng.random() < self.done_ready_p)
        d.i_job_ready.value = job_ready
        d.i_chunk_ready.value = chunk_ready
        d.i_chunk_done_ready.value = done_ready

        ans_ready = int(self.rng.random() < self.ans_ready_p)
        log_ready = int(self.rng.random() < self.log_ready_p)
        d.i_ans_ready.value = ans_ready
        d.i_log_ready.value = log_ready

        await ReadOnly()
        self._sample(packet, ans_ready, log_ready)
        self._sample_read(packet1, job_ready, chunk_ready, done_ready)

    def _sample(self, packet, ans_ready, log_ready):
        d = self.dut
        rx_ready = int(d.o_rx0_ready.value)
        if self.since_reset == 1:
            self.head_ready_after_reset.append(rx_ready)
        if packet is not None:
            if not rx_ready:
                self.rx_ready_low += 1
                if self.flit:
                    self.error("ready dropped inside a packet")
            else:
                if self.flit == 0 and self.head_hook0 is not None:
                    self.head_hook0(packet)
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
        ecc = unpack(ECC_FIELDS, int(d.o_ecc.value))
        self.ecc_corrected += ecc["corrected"]
        self.ecc_uncorrected += ecc["uncorrected"]
        if ecc["uncorrected"]:
            self.ecc_reports.append((self.cycle, ecc["ram"], ecc["index"], ecc["disable_vi"]))

        if int(d.o_ans_valid.value) and ans_ready:
            self._check_answer(unpack(ANSWER_FIELDS, int(d.o_ans.value)))

    def _sample_read(self, packet1, job_ready, chunk_ready, done_ready):
        d = self.dut
        if int(d.i_chunk_abort_valid.value) and not int(d.o_chunk_abort_ready.value):
            self.error("chunk abort not taken")
        if packet1 is not None and int(d.o_rx1_ready.value) and self.flit1 == 0 \
                and self.head_hook1 is not None:
            self.head_hook1(packet1)
        if packet1 is not None:
            if not int(d.o_rx1_ready.value):
                self.rx1_ready_low += 1
                if self.flit1:
                    self.error("VC1 ready dropped inside a packet")
            elif self.flit1 == len(packet1.flits) - 1:
                self.current1 = None
                last = self.verdicts1[-1][0] if self.verdicts1 else 0
                when = max(self.cycle + VERDICT_DELAY + self.rng.choice((0, 0, 0, 1, 4)), last + 1)
                self.verdicts1.append((when, packet1))
                race = getattr(packet1, "abort_race", None)
                if race is not None:
                    # Abort due a fixed number of cycles from this packet's verdict
                    offset, status = race
                    self.abort(packet1.chunk, status, delay=when - self.cycle + offset, model=False)
            else:
                self.flit1 += 1
        if int(d.o_job_valid.value):
            if not job_ready:
                self.error("served job offered without a free job slot")
            self._check_job(unpack(JOB_FIELDS, int(d.o_job.value)))
        if int(d.o_chunk_valid.value) and chunk_ready:
            # An entry is offered again once its close is in the done register,
            # possibly before kh_rel takes that done, but always with a new generation.
            offer = unpack(OFFER_FIELDS, int(d.o_chunk.value))
            index, gen = offer["index"], offer["gen"]
            if gen != self.next_gen.get(index, 0):
                self.error(f"entry {index} offered with generation {gen}, expected {self.next_gen.get(index, 0)}")
            self.next_gen[index] = (gen + 1) & 0xFFFFFF
            self.offers.append((index, gen))
        if int(d.o_chunk_done_valid.value) and done_ready:
            done = unpack(DONE_FIELDS, int(d.o_chunk_done.value))
            self.chunk_dones.append(done)
            # Chunks of one READ share the message, so a done goes to the oldest one not yet reported
            chunk = next((c for c in self.all_chunks if c.slot == done["slot"] and c.msg_gen == done["gen"]
                          and c.state != "lost" and not c.reported), None)
            if chunk is None:
                self.error(f"chunk done for no open chunk: {done}")
            else:
                chunk.reported += 1
                chunk.reported_status = done["status"]
                chunk.done_cycle = self.cycle
                if chunk.reported > 1:
                    self.error(f"chunk {chunk.index}/{chunk.gen} reported twice")
                for packet in self.packets:
                    if getattr(packet, "race", False) and not packet.answered:
                        # Its answer decides whether it had to land, so keep what memory holds now
                        packet.at_done = self.memory.read(chunk.asid, packet.va, packet.length)
                        continue
                    if packet.chunk is chunk and packet.opcode == Opcode.READ_RESP and packet.expect == (0, 0) \
                            and not packet.fenced and not packet.lost \
                            and self.memory.read(chunk.asid, packet.va, packet.length) != packet.payload:
                        self.error(f"chunk {chunk.index}/{chunk.gen} closed before {packet.tag:#x} is in memory")

    def jobs_seen(self):
        return list(self.jobs)

    def _check_job(self, job):
        packet = next((p for p in self.packets if p.opcode == Opcode.READ_REQ and p.job is None
                       and p.fields["read_tag"] == job["read_tag"] and not p.lost), None)
        if packet is None:
            self.error(f"served job for no READ_REQ: {job}")
            return
        packet.job = job
        self.jobs.append(job)
        want = {"src_va": packet.va & ((1 << 48) - 1), "dst_va": packet.fields["aux_va"] & ((1 << 48) - 1),
                "len": packet.fields["len"], "peer_node": packet.src_node, "peer_vi": packet.src_vi,
                "vi": packet.vi, "pdid": packet.pdid, "peer_inc": packet.inc, "path": packet.path & 15}
        for name, value in want.items():
            if job[name] != value:
                self.error(f"job for tag {packet.tag:#x}: {name} {job[name]:#x}, expected {value:#x}")

    def _check_answer(self, ans):
        # Copies of a READ_RESP share a tag and are answered in decision order
        copies = [p for p in self.packets if p.tag == ans["tag"] and not p.lost]
        if not copies:
            self.error(f"answer for unknown tag {ans['tag']:#x}")
            return
        packet = next((p for p in copies if not p.answered and p.expect not in (None, "drop")), copies[0])
        if getattr(packet, "race", False) and (ans["nack"], ans["code"]) == (1, Nack.STALE) \
                and packet.expect == (0, Nack.NONE):
            # The abort beat this READ_RESP to the decision, so the chunk was no longer open
            packet.chunk.pending -= 1
            packet.expect = (1, Nack.STALE)
            packet.stale = True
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
        if packet.expect == "serve":
            want_answer = (0, 0) if packet.job is not None else (1, Nack.BUSY)
            if packet.answer != want_answer:
                self.error(f"READ_REQ {packet.tag:#x} answered {packet.answer}, job {packet.job}")
            return
        if packet.expect is None or packet.expect == "drop":
            self.error(f"tag {packet.tag:#x} answered {packet.answer}, expected {packet.expect}")
        elif packet.answer != tuple(int(x) for x in packet.expect) and not packet.fenced:
            self.error(f"tag {packet.tag:#x} answered {packet.answer}, expected {packet.expect}")
        asid = packet.chunk.asid if packet.chunk is not None else self.vis[packet.vi].asid
        if packet.answer == (0, 0):
            if self.memory.read(asid, packet.va, packet.length) != packet.payload:
                self.error(f"tag {packet.tag:#x} ACKed before its data is in memory")
        if packet.opcode == Opcode.READ_RESP and packet.expect not in (None, "drop") \
                and packet.expect[1] != Nack.STALE and not getattr(packet, "refused", False):
            chunk = packet.chunk
            chunk.pending -= 1
            if packet.answer == (0, 0):
                chunk.blocks.add((packet.va % CHUNK_BYTES) // BLOCK_BYTES)
                chunk.blocks.add(((packet.va + packet.length - 1) % CHUNK_BYTES) // BLOCK_BYTES)
            chunk.settle()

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
        for packet in (self.current, self.current1):
            if packet is not None:
                packet.lost = True
        self.current = None
        self.current1 = None
        self.verdicts.clear()
        self.verdicts1.clear()
        self.rb_queue.clear()
        for chunk in self.all_chunks:
            chunk.state = "lost" if chunk.state != "closed" or not chunk.reported else chunk.state
        self.offers.clear()
        self.open_queue.clear()
        self.next_gen.clear()
        self.chunks.clear()
        for ctx in self.vis.values():
            ctx.enabled = False
        self.in_reset = False
        self.since_reset = 0

    def teardown_vi(self, vi):
        """Teardown pulse next cycle, with its effect on the reference."""
        self.teardown = vi
        self.vis[vi].enabled = False
        for chunk in self.chunks.values():
            if chunk.vi == vi and chunk.state == "open":
                chunk.state, chunk.status = "closing", Status.FLUSHED
                chunk.settle()
        for packet in self.packets:
            if packet.vi == vi and not packet.answered and not packet.lost:
                packet.fenced = True

    async def drain(self, limit):
        for _ in range(limit):
            if not self.queue and self.current is None and not self.verdicts and not self.queue1 \
                    and self.current1 is None and not self.verdicts1 and all(
                    p.answered or p.lost or p.may_drop or p.expect in (None, "drop") for p in self.packets):
                await self.run(40)
                return
            await self.step()
        waiting = [(hex(p.tag), p.opcode, p.expect, hex(p.va), p.length) for p in self.packets
                   if not (p.answered or p.lost or p.may_drop or p.expect in (None, "drop"))]
        raise AssertionError(f"watchdog: {len(waiting)} packets unanswered after {limit} cycles: {waiting[:5]}")

    # FINAL CHECKS

    def check_memory(self):
        """Every byte of every touched page against the reference."""
        pages = {}
        strength = {"never": 0, "may": 1, "must": 2}
        for packet in self.packets:
            if packet.opcode not in (Opcode.WRITE, Opcode.READ_RESP):
                continue
            asid = packet.chunk.asid if packet.chunk is not None else self.vis[packet.vi].asid
            if packet.answered and packet.answer == (0, 0):
                rule = "must"
            elif packet.lost or packet.fenced or (packet.answered and packet.fault_based):
                rule = "may"
            else:
                rule = "never"
            for i, byte in enumerate(packet.payload):
                va = packet.va + i
                page = pages.setdefault((asid, va >> 12), {})
                old = page.get(va & 0xFFF)
                if old is None or strength[rule] > strength[old[1]]:
                    page[va & 0xFFF] = (byte, rule)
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

    def check_chunks(self):
        """Each closed chunk reported exactly once with its status, open ones not at all."""
        for packet in self.packets:
            if packet.may_drop and not packet.answered and not packet.lost and packet.expect not in (None, "drop"):
                if not getattr(packet, "undone", False) and packet.expect[1] != Nack.STALE \
                        and not getattr(packet, "refused", False):
                    packet.undone = True
                    packet.chunk.pending -= 1
        for chunk in self.all_chunks:
            chunk.settle()
            if chunk.state == "closed":
                if chunk.reported != 1:
                    self.error(f"chunk {chunk.index}/{chunk.gen} reported {chunk.reported} times")
                elif chunk.reported_status != chunk.status:
                    self.error(f"chunk {chunk.index}/{chunk.gen} closed {chunk.reported_status}, "
                               f"expected {chunk.status}")
            elif chunk.reported:
                self.error(f"chunk {chunk.index}/{chunk.gen} reported while {chunk.state}")

    def check_counters(self):
        answers = [p.answer for p in self.packets if p.answered]
        acks = sum(1 for p in self.packets if p.answered and p.answer == (0, 0) and p.opcode == Opcode.WRITE)
        prot = sum(1 for a in answers if a == (1, Nack.PROT))
        fault = sum(1 for a in answers if a == (1, Nack.FAULT))
        busy = sum(1 for a in answers if a == (1, Nack.BUSY))
        drops = sum(1 for p in self.packets if p.expect == "drop" and not p.lost and not getattr(p, "stale", False))
        stale = sum(1 for p in self.packets if getattr(p, "stale", False) and not p.lost)
        no_slot = sum(1 for p in self.packets if p.may_drop and not p.answered and not p.lost)
        want = {"WRITE_RX": acks, "NACK_PROT_TX": prot, "NACK_FAULT_TX": fault, "SERVED_BUSY": busy,
                "RX_HOLD_DROP": drops, "READ_STALE": stale, "RESP_NO_ACK_SLOT": no_slot}
        for name, value in want.items():
            if self.counters[name] != value:
                self.error(f"counter {name} {self.counters[name]}, expected {value}")
        nack_logs = sum(1 for r in self.logs if r["kind"] == LOG_NACK_SENT)
        if nack_logs + self.log_lost < prot + fault:
            self.error(f"{nack_logs} NACK log records and {self.log_lost} lost for {prot + fault} NACKs")

    def check_ecc(self):
        if self.ecc_corrected != self.ecc_want_corrected:
            self.error(f"{self.ecc_corrected} corrected ECC reads, expected {self.ecc_want_corrected}")
        got = [report[1:] for report in self.ecc_reports]
        if self.ecc_uncorrected != len(self.ecc_want_reports) or got != self.ecc_want_reports:
            self.error(f"uncorrectable ECC reports {got} ({self.ecc_uncorrected} counted), "
                       f"expected {self.ecc_want_reports}")

    def finish(self):
        for packet in self.packets:
            if packet.lost:
                continue
            if packet.expect in (None, "drop") and packet.answered:
                self.error(f"tag {packet.tag:#x} should have had no answer")
            if packet.expect not in (None, "drop") and not packet.answered and not packet.may_drop:
                self.error(f"tag {packet.tag:#x} never answered")
        self.check_chunks()
        self.check_memory()
        self.check_counters()
        self.check_ecc()
        assert not self.memory.violations, self.memory.violations[:5]
        assert not self.errors, "\n".join(self.errors[:10])
