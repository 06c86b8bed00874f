"""kh_pkt unit tests with a register bus model, a tag source, a packet sink and kh_rel events."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

NUM_VI = int(os.environ.get("KH_NUM_VI", "32"))
FULL = (1 << 64) - 1
MASK512 = (1 << 512) - 1

RB_PAYLOAD, RB_COMMAND, RB_STATUS, RB_CONTEXT = 1, 2, 3, 7
IDLE, ONGOING, ACKED, NACKED, TIMEOUT = 0, 1, 2, 3, 4
OK, BAD_DESC, ST_TIMEOUT, ST_FULL, ST_ECC = 0, 7, 4, 5, 9
OP_WRITE, OP_MBX = 1, 2
CTR_PKT_LAUNCH, CTR_PKT_BAD_CMD = 1, 2
ECC_RAM_PKT_CTX = 0x08
ECC_RAM_PKT_CMD = 0x0A
ECC_RAM_PKT_TIME = 0x0B
LONG_DEADLINE = 1 << 30  # OP_DEADLINE of the tests that do not look at it
REG_WAIT = 16  # cycles a packetizer resend can wait behind register accesses
DRAIN = 8192
TICK = 256  # deadlines are kept in units of 256 cycles
TIME_CODE_BITS = 30  # 24 data bits and 6 check bits
MARK_MASK = 0x3F  # launch count bits in the owner number, above the channel
RESEND_NUMBER = 68  # owner number of a resend word, above tag, path and first time
RESEND_SLOT = 92

DESC_FIELDS = (
    ("opcode", 8),
    ("dst_node", 16),
    ("dst_vi", 8),
    ("src_vi", 8),
    ("pdid", 16),
    ("tag", 32),
    ("va", 48),
    ("aux_va", 48),
    ("len", 32),
    ("read_tag", 32),
    ("peer_inc", 16),
    ("owner_kind", 2),
    ("owner_slot", 8),
    ("owner_number", 24),
    ("msg_gen", 16),
    ("retransmit", 1),
    ("avoid_valid", 1),
    ("avoid_path", 4),
    ("first_time", 32),
    ("req_time", 25),
)


def unpack(fields, word):
    out = {}
    for name, width in reversed(fields):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


def rb_word(region, vi, chan=0, write=False, priv=False, wdata=0, wstrb=0):
    word = 1
    word = (word << 1) | int(write)
    word = (word << 1) | int(priv)
    word = (word << 4) | region
    word = (word << 8) | vi
    word = (word << 2) | chan
    word = (word << 6) | 0
    word = (word << 512) | wdata
    word = (word << 64) | wstrb
    return word


def launch_word(node, dst_vi, size, mbx):
    return node | (dst_vi << 16) | ((size & 0x7F) << 24) | (int(mbx) << 31)


class Channel:
    def __init__(self):
        self.payload = bytearray(64)
        self.written = bytearray(64)  # 0xFF for each byte written since the model started
        self.care = None  # beat masks of the bytes that the launch in flight defines
        self.va = 0
        self.launch = 0
        self.state = IDLE
        self.code = 0
        self.count = 0
        self.expected = None  # packet fields and beats of the launch in flight


class Model:
    """Channel state as the specification describes it."""

    def __init__(self):
        self.enable = [False] * NUM_VI
        self.pdid = [0] * NUM_VI
        self.chan = {(vi, c): Channel() for vi in range(NUM_VI) for c in range(4)}
        self.fault = {}  # VI: "single" or "double" bit error injected in its PDID word
        self.cmd_fault = {}  # (VI, channel): the same for its command word
        self.finish = None  # channel whose launch ends with ECC after the next decision
        self.corrected = 0
        self.reports = []  # (RAM, index, disable_vi) of each uncorrectable error

    def read_pdid(self, vi, launch):
        """A read of the VI's PDID word that is used. Returns False when it is uncorrectable."""
        fault = self.fault.get(vi)
        if fault == "single":
            self.corrected += 1
        elif fault == "double":
            self.reports.append((ECC_RAM_PKT_CTX, vi, int(launch)))
            return False
        return True

    def read_cmd(self, vi, c, used=True):
        """A read of a channel's command word. Returns False when it is uncorrectable."""
        fault = self.cmd_fault.get((vi, c))
        if fault == "single":
            self.corrected += 1
        elif fault == "double":
            if used:
                self.reports.append((ECC_RAM_PKT_CMD, vi * 4 + c, 0))
            return False
        return True

    def clear_cmd(self, vi, c):
        """An uncorrectable command word is set to zero, launch count included."""
        ch = self.chan[(vi, c)]
        ch.va, ch.launch, ch.count = 0, 0, 0
        self.cmd_fault.pop((vi, c), None)

    def send_read(self, vi, c):
        """The command word read of a resend or of a launch sent from the backlog, which stays
        ONGOING until then. Returns False when nothing is sent."""
        if self.read_cmd(vi, c, used=self.enable[vi]):
            return True
        self.clear_cmd(vi, c)
        return False

    def backlog_send(self, vi, c):
        """A launch waiting for a tag is sent from the backlog."""
        if not self.send_read(vi, c):
            ch = self.chan[(vi, c)]
            ch.state, ch.code, ch.expected = NACKED, ST_ECC, None

    @staticmethod
    def merge(old, data, strobes, first, count):
        out = bytearray(old)
        for index in range(count):
            if (strobes >> (first + index)) & 1:
                out[index] = (data >> (8 * (first + index))) & 0xFF
        return out

    def expected_packet(self, vi, c):
        ch = self.chan[(vi, c)]
        node = ch.launch & 0xFFFF
        dst_vi = (ch.launch >> 16) & 0xFF
        size = (ch.launch >> 24) & 0x7F
        mbx = ch.launch >> 31
        va = 0 if mbx else ch.va
        offset = va & 63
        payload = int.from_bytes(bytes(ch.payload[:size]), "little")
        window = payload << (8 * offset)
        beats = [window & MASK512]
        if offset + size > 64:
            beats.append(window >> 512)

        # A byte never written since reset holds the RAM's power-up value, which
        # the specification leaves open
        care = int.from_bytes(bytes(ch.written[:size]), "little") << (8 * offset)
        ch.care = [care & MASK512] + ([care >> 512] if offset + size > 64 else [])
        desc = {
            "opcode": OP_MBX if mbx else OP_WRITE,
            "dst_node": node,
            "dst_vi": dst_vi,
            "src_vi": vi,
            "pdid": self.pdid[vi],
            "va": va,
            "aux_va": 0,
            "len": size,
            "read_tag": 0,
            "peer_inc": 0,
            "owner_kind": 0,
            "owner_slot": vi,
            "owner_number": c | (ch.count & MARK_MASK) << 2,
            "msg_gen": 0,
        }
        return desc, beats

    def apply(self, req, killed=None):
        """Apply one register bus request in its decision cycle, in which a teardown of VI killed
        takes effect. Return the expected (err, rdata) and the launch result."""
        kind, vi, c, write, priv, wdata, wstrb = req
        if kind == RB_CONTEXT:
            if wstrb & 1:
                was = self.enable[vi]
                self.enable[vi] = bool(wdata & 1)
                if self.enable[vi] and not was:
                    for chan in range(4):
                        ch = self.chan[(vi, chan)]
                        ch.state, ch.code, ch.count = IDLE, 0, 0
                        ch.va, ch.launch = 0, 0
                        self.cmd_fault.pop((vi, chan), None)
            strobes = (wstrb >> 2) & 3
            # A byte write merges into the old word, a whole-word write replaces it
            if strobes in (1, 2) and not self.read_pdid(vi, launch=False):
                return (0, 0), None
            if strobes:
                self.fault.pop(vi, None)
            pd = bytearray(self.pdid[vi].to_bytes(2, "little"))
            for index in range(2):
                if (strobes >> index) & 1:
                    pd[index] = (wdata >> (8 * (2 + index))) & 0xFF
            self.pdid[vi] = int.from_bytes(pd, "little")
            return (0, 0), None
        ch = self.chan[(vi, c)]
        if kind == RB_STATUS:
            # The launch count is read once the channel has left IDLE, and reads zero if bad
            count = ch.count
            if ch.state != IDLE and not self.read_cmd(vi, c):
                count = 0
            return (0, ch.state | (ch.code << 8) | (count << 16)), None
        if ch.state == ONGOING and not priv:
            return (1, 0), None
        if kind == RB_PAYLOAD:
            ch.payload = self.merge(ch.payload, wdata, wstrb, 0, 64)
            ch.written = self.merge(ch.written, MASK512, wstrb, 0, 64)
            return (0, 0), None
        # Command lines of a disabled VI are not kept, as ENABLE rising sets them to zero
        if not self.enable[vi] or vi == killed:
            return (0, 0), None
        launch_strobes = (wstrb >> 8) & 0xF == 0xF
        launching = launch_strobes and ch.state != ONGOING
        word_ok = self.read_cmd(vi, c)
        if word_ok:
            self.cmd_fault.pop((vi, c), None)
            va = self.merge(ch.va.to_bytes(6, "little"), wdata, wstrb, 0, 6)
            ch.va = int.from_bytes(va, "little")
            if launch_strobes:
                ch.launch = (wdata >> 64) & 0xFFFFFFFF
        elif launching:
            self.clear_cmd(vi, c)
        if not launching:
            return (0, 0), None
        if word_ok:
            ch.count += 1
        launch = (wdata >> 64) & 0xFFFFFFFF
        node = launch & 0xFFFF
        dst_vi = (launch >> 16) & 0xFF
        size = (launch >> 24) & 0x7F
        if size == 0 or size > 64 or dst_vi >= NUM_VI or node == 0xFFFF:
            ch.state, ch.code = NACKED, BAD_DESC
            return (0, 0), "bad"
        if not word_ok:
            # Nothing is sent and the VI keeps running. The verdict comes a cycle after the
            # decision, so the channel reads ONGOING to the next request.
            ch.state, ch.code = ONGOING, 0
            ch.expected = None
            self.finish = (vi, c)
            return (0, 0), "ecc"
        if not self.read_pdid(vi, launch=True):
            # Nothing is sent, and the VI stops until the teardown that the report asks for
            ch.state, ch.code = NACKED, ST_ECC
            ch.expected = None
            self.enable[vi] = False
            return (0, 0), "ecc"
        ch.state, ch.code = ONGOING, 0
        ch.expected = self.expected_packet(vi, c)
        return (0, 0), "launch"

    def resend(self, vi, c):
        """A resend request: True when it is sent, False when it is cancelled."""
        if not self.enable[vi] or self.chan[(vi, c)].state != ONGOING:
            return False
        pdid_ok = self.read_pdid(vi, launch=True)
        cmd_ok = self.send_read(vi, c)
        if not pdid_ok:
            self.enable[vi] = False
        return pdid_ok and cmd_ok

    def teardown(self, vi, ecc, ongoing):
        """Teardown pulse. With ecc set, every channel ongoing before the cycle ends with ECC."""
        self.enable[vi] = False
        if ecc:
            for c in ongoing:
                ch = self.chan[(vi, c)]
                ch.state, ch.code = NACKED, ST_ECC


class Tb:
    def __init__(self, dut):
        self.dut = dut
        self.model = Model()
        self.cycle = 0
        self.requests = deque()
        self.decide = None  # request in its decision cycle
        self.pipe = deque([None])  # expected responses, one cycle after the decision
        self.tag_prob = 1.0
        self.desc_prob = 1.0
        self.data_prob = 1.0
        self.next_tag = 1
        self.taken_tags = []
        self.packets = []  # (desc, beats, first cycle)
        self.cur_desc = deque()
        self.cur_beats = []
        self.beats_done = deque()
        self.resends = deque()
        self.cancels = []
        self.dones = deque()
        self.launch_cycles = {}
        self.desc_cycles = []
        self.beat_cycles = []
        self.ctr = {CTR_PKT_LAUNCH: 0, CTR_PKT_BAD_CMD: 0}
        self.expected_ctr = {CTR_PKT_LAUNCH: 0, CTR_PKT_BAD_CMD: 0}
        self.teardown = None  # (VI, ecc) pulse for the next cycle
        self.checked = 0
        self.ecc_corrected = 0
        self.ecc_reports = []
        for name in (
            "i_rb_req",
            "i_cfg",
            "i_time",
            "i_teardown",
            "i_tag_valid",
            "i_tag",
            "i_desc_ready",
            "i_data_ready",
            "i_resend_valid",
            "i_resend",
            "i_cancel_ready",
            "i_done_valid",
            "i_done",
        ):
            getattr(dut, name).value = 0
        dut.i_log_ready.value = 1
        self.deadline = LONG_DEADLINE
        self.drain = DRAIN
        self.set_deadline(LONG_DEADLINE)
        self.hooks = []  # called after each falling edge, before the inputs are driven
        self.gaps = set()  # cycles in which a hold of the host port leaves the register bus empty
        self.holds = 0
        self.dead_ends = []  # (cycle, VI, channel) of every channel ended by its deadline

    def set_deadline(self, value, drain=None):
        """OP_DEADLINE is the top field of the packed configuration, and DRAIN sits above its last bit."""
        self.deadline = value
        self.drain = self.drain if drain is None else drain
        self.dut.i_cfg.value = value << (len(self.dut.i_cfg) - 31) | self.drain << 1

    async def start(self):
        # The first clock edge comes before scheduled writes, so reset is written at once
        self.dut.i_rst_n.value = Immediate(0)
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        await self.reset()

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_rb_req.value = 0
        for index in range(3):
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            # The first falling edge can come before any rising edge, while the flops hold their start values
            if index == 0:
                continue
            for name in ("o_tag_ready", "o_desc_valid", "o_data_valid", "o_resend_ready", "o_cancel_valid"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        self.model = Model()
        self.decide = None
        self.pipe = deque([None])
        self.cur_beats = []
        self.requests.clear()
        self.gaps.clear()
        dut.i_rst_n.value = 1

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        dut.i_time.value = self.cycle
        for hook in self.hooks:
            hook()
        if self.resends:
            dut.i_resend_valid.value = 1
            dut.i_resend.value = self.marked(self.resends[0])
        else:
            dut.i_resend_valid.value = 0
        # Teardown pulse, which also stops a launch decided in the same cycle
        killed, ecc = None, False
        if self.teardown is not None:
            killed, ecc = self.teardown
            dut.i_teardown.value = (int(ecc) << 9) | (1 << 8) | killed
            self.teardown = None
        else:
            dut.i_teardown.value = 0
        ongoing = [c for c in range(4) if killed is not None and self.model.chan[(killed, c)].state == ONGOING]
        # The request driven last cycle is decided now, ahead of this cycle's completion
        finish, self.model.finish = self.model.finish, None
        if self.decide is not None:
            req, cycle = self.decide
            kind, vi, c = req[:3]
            expected, event = self.model.apply(req, killed)
            if event == "launch":
                self.expected_ctr[CTR_PKT_LAUNCH] += 1
                self.launch_cycles[(vi, c)] = cycle
            elif event == "ecc":
                self.expected_ctr[CTR_PKT_LAUNCH] += 1
            elif event == "bad":
                self.expected_ctr[CTR_PKT_BAD_CMD] += 1
            self.pipe.append(expected)
        else:
            self.pipe.append(None)
        if finish is not None:
            ch = self.model.chan[finish]
            ch.state, ch.code = NACKED, ST_ECC
        if self.dones:
            vi, c, state, code = self.dones.popleft()
            dut.i_done_valid.value = 1
            dut.i_done.value = (vi << 13) | (c << 11) | (state << 8) | code
            ch = self.model.chan[(vi, c)]
            if self.model.enable[vi] and ch.state == ONGOING:
                ch.state, ch.code = state, code
        else:
            dut.i_done_valid.value = 0
        if killed is not None:
            self.model.teardown(killed, ecc, ongoing)
        # Register bus: one request per cycle, decided in the next cycle. A hold keeps kh_host_if
        # from taking a beat, which leaves the bus empty two cycles later.
        if int(dut.o_rb_hold.value):
            self.holds += 1
            self.gaps.add(self.cycle + 2)
        if self.requests and self.cycle not in self.gaps:
            req = self.requests.popleft()
            dut.i_rb_req.value = rb_word(*req)
            self.decide = (req, self.cycle)
        else:
            dut.i_rb_req.value = 0
            self.decide = None
        # Tag offer
        tag_valid = random.random() < self.tag_prob
        dut.i_tag_valid.value = int(tag_valid)
        dut.i_tag.value = ((self.next_tag & 0xFFF) << 16) | ((self.next_tag * 7) & 0xFFFF)
        # Sink readiness
        desc_ready = random.random() < self.desc_prob
        data_ready = random.random() < self.data_prob
        dut.i_desc_ready.value = int(desc_ready)
        dut.i_data_ready.value = int(data_ready)
        dut.i_cancel_ready.value = int(random.random() < 0.7)
        await Timer(1, unit="ns")
        self.sample(tag_valid, desc_ready, data_ready)

    def marked(self, resend):
        """The owner number carries the low launch count bits of the packet, those of the channel's
        current launch unless the resend names another."""
        word = resend["word"]
        vi, c = (word >> RESEND_SLOT) & 0xFF, (word >> RESEND_NUMBER) & 3
        mark = resend.get("mark", self.model.chan[(vi, c)].count) & MARK_MASK
        return word & ~(MARK_MASK << (RESEND_NUMBER + 2)) | mark << (RESEND_NUMBER + 2)

    def sample(self, tag_valid, desc_ready, data_ready):
        dut = self.dut
        expected = self.pipe.popleft()
        if expected is not None:
            raw = int(dut.o_rb_rsp.value)
            got = (raw >> 512, raw & MASK512)
            assert got == expected, f"cycle {self.cycle}: response {got} expected {expected}"
        ctr = int(dut.o_ctr.value)
        for bit in self.ctr:
            self.ctr[bit] += (ctr >> bit) & 1
        if int(dut.o_tag_ready.value):
            assert tag_valid
            self.taken_tags.append(((self.next_tag * 7) & 0xFFFF) << 12 | (self.next_tag & 0xFFF))
            self.next_tag += 1
        if self.resends and int(dut.o_resend_ready.value):
            resend = self.resends.popleft()
            if "line" in resend:
                resend["sent"] = self.model.resend(*resend["line"])
        ecc = int(dut.o_ecc.value)
        self.ecc_corrected += ecc >> 28
        if (ecc >> 25) & 7:
            assert (ecc >> 25) & 7 == 1, "two uncorrectable errors in one cycle"
            self.ecc_reports.append(((ecc >> 17) & 0xFF, (ecc >> 1) & 0xFFFF, ecc & 1))
        else:
            assert ecc & 1 == 0, "disable_vi without an error"
        if int(dut.o_cancel_valid.value) and int(dut.i_cancel_ready.value):
            self.cancels.append(int(dut.o_cancel.value))
        if int(dut.dead_end.value):
            line = int(dut.dead_line.value)
            vi, c = line >> 2, line & 3
            ch = self.model.chan[(vi, c)]
            # The model has applied this cycle's completion already, which wins
            assert self.model.enable[vi] and ch.state == ONGOING, f"cycle {self.cycle}: deadline ended {vi}.{c} in state {ch.state}"
            store = self.launch_cycles[(vi, c)]
            assert self.cycle - store > self.deadline, f"{vi}.{c} ended at {self.cycle}, launched at {store}"
            ch.state, ch.code = NACKED, ST_ECC
            self.dead_ends.append((self.cycle, vi, c))
        if int(dut.o_desc_valid.value):
            self.desc_cycles.append(self.cycle)
            if desc_ready:
                self.cur_desc.append((unpack(DESC_FIELDS, int(dut.o_desc.value)), self.cycle))
        if int(dut.o_data_valid.value) and data_ready:
            beat = int(dut.o_data.value)
            self.beat_cycles.append(self.cycle)
            self.cur_beats.append(beat >> 1)
            if beat & 1:
                self.beats_done.append(self.cur_beats)
                self.cur_beats = []
        while self.cur_desc and self.beats_done:
            desc, cycle = self.cur_desc.popleft()
            self.packets.append((desc, self.beats_done.popleft(), cycle))

    async def run_until(self, done, limit, name):
        for _ in range(limit):
            await self.step()
            if done():
                return
        raise AssertionError(f"{name}: watchdog expired after {limit} cycles")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    # Request helpers
    def enable_vi(self, vi, pdid):
        self.requests.append((RB_CONTEXT, vi, 0, True, True, 1 | (pdid << 16), 0xF))

    def write_context(self, vi, enable, pdid, strobes):
        self.requests.append((RB_CONTEXT, vi, 0, True, True, int(enable) | (pdid << 16), strobes))

    def flip(self, vi, mask):
        """Flip bits of the VI's stored PDID code word in the RAM model."""
        word = self.dut.u_pdid.u_ram.u_ram.g_behav.mem_r[vi]
        word.value = int(word.value) ^ mask

    def flip_cmd(self, vi, c, mask):
        """Flip bits of a channel's stored command code word in the RAM model."""
        word = self.dut.u_cmd.g_chan[c].u_ram.u_ram.g_behav.mem_r[vi]
        word.value = int(word.value) ^ mask

    def write_payload(self, vi, c, data, strobes=FULL, priv=False):
        self.requests.append((RB_PAYLOAD, vi, c, True, priv, data, strobes))

    def write_command(self, vi, c, va, launch, strobes=0xFFF, priv=False):
        self.requests.append((RB_COMMAND, vi, c, True, priv, va | (launch << 64), strobes))

    def read_status(self, vi, c):
        self.requests.append((RB_STATUS, vi, c, False, False, 0, 0))

    def check_packet(self, desc, beats, expected_fields, expected_beats):
        for name, value in expected_fields.items():
            assert desc[name] == value, f"{name}: {desc[name]:#x} expected {value:#x}"
        care = self.model.chan[(desc["owner_slot"], desc["owner_number"] & 3)].care or [MASK512] * len(beats)
        assert len(beats) == len(expected_beats), "payload beat count differs"
        seen = [beat & mask for beat, mask in zip(beats, care)]
        assert seen == [beat & mask for beat, mask in zip(expected_beats, care)], "payload beats differ"

    def check_first_packets(self):
        """Every packet since the last check matches the launch of its channel."""
        new = self.packets[self.checked :]
        self.checked = len(self.packets)
        for desc, beats, _ in new:
            key = (desc["owner_slot"], desc["owner_number"] & 3)
            fields, expected_beats = self.model.chan[key].expected
            self.check_packet(desc, beats, fields, expected_beats)


def random_launch(tb, vi, c, mbx=None, size=None, va=None):
    mbx = random.random() < 0.3 if mbx is None else mbx
    size = random.randint(1, 64) if size is None else size
    va = random.getrandbits(48) if va is None else va
    node = random.randrange(0xFFFF)
    tb.write_command(vi, c, va, launch_word(node, random.randrange(NUM_VI), size, mbx))


@cocotb.test()
async def launch_and_status(dut):
    """Payload strobes, launches with backpressure, tags, rotation, status and completions."""
    random.seed(21)
    tb = Tb(dut)
    await tb.start()
    vis = random.sample(range(NUM_VI), 4)
    for vi in vis:
        tb.enable_vi(vi, random.getrandbits(16))
    tb.tag_prob, tb.desc_prob, tb.data_prob = 0.7, 0.6, 0.6
    launches = 0
    for round_index in range(6):
        for vi in vis:
            for c in range(4):
                # Partial strobes exercise the read-modify-write
                tb.write_payload(vi, c, random.getrandbits(512), random.getrandbits(64))
                tb.write_payload(vi, c, random.getrandbits(512), random.getrandbits(64))
                random_launch(tb, vi, c)
                tb.read_status(vi, c)
                launches += 1
        await tb.run_until(lambda: not tb.requests, 2000, "requests")
        # A user write to an ongoing channel is refused and changes nothing
        vi, c = vis[0], 1
        if tb.model.chan[(vi, c)].state == ONGOING:
            tb.write_payload(vi, c, random.getrandbits(512))
            random_launch(tb, vi, c)
        expected = sum(1 for ch in tb.model.chan.values() if ch.state == ONGOING)
        await tb.run_until(lambda: len(tb.packets) >= launches_sent(tb), 3000, "packets")
        for _ in range(10):
            await tb.step()
        tb.check_first_packets()
        assert expected >= 0
        # Complete every ongoing channel with a random result
        for (vi, c), ch in tb.model.chan.items():
            if ch.state == ONGOING:
                state, code = random.choice([(ACKED, OK), (NACKED, ST_FULL), (TIMEOUT, ST_TIMEOUT)])
                tb.dones.append((vi, c, state, code))
                tb.read_status(vi, c)
        await tb.run_until(lambda: not tb.dones and not tb.requests, 500, "done")
        await tb.idle(4)
    assert len(tb.packets) == launches_sent(tb)
    tags = sorted(desc["tag"] for desc, _, _ in tb.packets)
    assert tags == sorted(tb.taken_tags), "tags not taken exactly once"
    assert all(desc["retransmit"] == 0 and desc["first_time"] == 0 for desc, _, _ in tb.packets)
    assert tb.ctr == tb.expected_ctr


def launches_sent(tb):
    return tb.expected_ctr[CTR_PKT_LAUNCH]


@cocotb.test()
async def bad_commands_and_latency(dut):
    """Refused launches send nothing; an idle launch reaches the sink in three cycles."""
    random.seed(22)
    tb = Tb(dut)
    await tb.start()
    tb.enable_vi(3, 0x1234)
    tb.write_payload(3, 0, random.getrandbits(512))
    await tb.idle(4)
    bad = [(0, 1, 5), (65, 1, 5), (8, 1, 0xFFFF)]
    if NUM_VI < 256:
        bad.append((8, NUM_VI, 5))
    for size, dst_vi, node in bad:
        tb.write_command(3, 0, 0x1000, launch_word(node, dst_vi, size, False))
        tb.read_status(3, 0)
        await tb.idle(6)
        assert tb.model.chan[(3, 0)].state == NACKED
    assert not tb.packets and tb.ctr[CTR_PKT_BAD_CMD] == len(bad)
    # Latency from the launching request to the descriptor and first beat
    for c in range(4):
        tb.write_payload(3, c, random.getrandbits(512))
        await tb.idle(3)
        start = len(tb.desc_cycles)
        tb.write_command(3, c, 0x2000 + 13 * c, launch_word(9, 2, 60, c == 3))
        await tb.idle(8)
        launch = tb.launch_cycles[(3, c)]
        assert tb.desc_cycles[start] - launch <= 3, f"latency {tb.desc_cycles[start] - launch}"
    tb.check_first_packets()


async def stream_burst(dut, two_beats):
    random.seed(23)
    tb = Tb(dut)
    await tb.start()
    vis = random.sample(range(NUM_VI), 4)
    for vi in vis:
        tb.enable_vi(vi, vi)
        for c in range(4):
            tb.write_payload(vi, c, random.getrandbits(512))
    await tb.run_until(lambda: not tb.requests, 200, "setup")
    await tb.idle(3)
    for vi in vis:
        for c in range(4):
            va = 0x40 * c + (32 if two_beats else 0)
            tb.write_command(vi, c, va, launch_word(1, 1, 64, False))
    first_beat = len(tb.beat_cycles)
    await tb.run_until(lambda: len(tb.packets) >= 16, 300, "stream")
    cycles = tb.beat_cycles[first_beat:]
    assert len(cycles) == 16 * (2 if two_beats else 1)
    tb.check_first_packets()
    assert cycles == list(range(cycles[0], cycles[0] + len(cycles))), f"bubble on the data channel {cycles}"


@cocotb.test()
async def back_to_back_stream(dut):
    """Command-only launches on all channels of four VIs, one beat each, one per cycle."""
    await stream_burst(dut, two_beats=False)


@cocotb.test()
async def back_to_back_stream_two_beats(dut):
    """Command-only launches on all channels of four VIs, two beats each, one per cycle."""
    await stream_burst(dut, two_beats=True)


@cocotb.test()
async def interleaved_stream_two_beats(dut):
    """Payload and command writes alternate, two-beat packets keep the data channel busy."""
    random.seed(25)
    tb = Tb(dut)
    await tb.start()
    vis = random.sample(range(NUM_VI), 4)
    for vi in vis:
        tb.enable_vi(vi, vi)
    await tb.idle(3)
    for vi in vis:
        for c in range(4):
            tb.write_payload(vi, c, random.getrandbits(512))
            tb.write_command(vi, c, 0x40 * c + 32, launch_word(1, 1, 64, False))
    first_beat = len(tb.beat_cycles)
    await tb.run_until(lambda: len(tb.packets) >= 16, 300, "stream")
    cycles = tb.beat_cycles[first_beat:]
    tb.check_first_packets()
    assert cycles == list(range(cycles[0], cycles[0] + 32)), f"bubble on the data channel {cycles}"


def resend_word(vi, c, tag, avoid, first_time):
    return (((((0 << 8 | vi) << 24 | c) << 32 | tag) << 4 | avoid) << 32) | first_time


@cocotb.test()
async def resend_teardown_reset(dut):
    """Resends repeat the packet, teardown cancels them, reset in mid-traffic."""
    random.seed(24)
    tb = Tb(dut)
    await tb.start()
    vis = random.sample(range(NUM_VI), 3)
    for vi in vis:
        tb.enable_vi(vi, 0x100 + vi)
        for c in range(4):
            tb.write_payload(vi, c, random.getrandbits(512))
            random_launch(tb, vi, c)
    await tb.run_until(lambda: len(tb.packets) >= 12, 400, "first copies")
    tb.check_first_packets()
    tb.desc_prob = tb.data_prob = 0.5
    # Resends with fresh tags, checked against the first copy
    expected_resends = {}
    for index in range(30):
        vi, c = random.choice(vis), random.randrange(4)
        tag = (1 << 28) | (index + 500)
        avoid, first_time = random.randrange(16), random.getrandbits(32)
        tb.resends.append({"word": resend_word(vi, c, tag, avoid, first_time)})
        expected_resends[tag] = (vi, c, avoid, first_time)
    await tb.run_until(lambda: len(tb.packets) >= 42, 1000, "resends")
    await tb.idle(5)
    tb.checked = len(tb.packets)
    for desc, beats, _ in tb.packets[12:]:
        vi, c, avoid, first_time = expected_resends[desc["tag"]]
        fields, expected_beats = tb.model.chan[(vi, c)].expected
        tb.check_packet(desc, beats, fields, expected_beats)
        assert (desc["retransmit"], desc["avoid_valid"], desc["avoid_path"]) == (1, 1, avoid)
        assert desc["first_time"] == first_time

    # Teardown: resends for the VI become cancels and busy falls
    victim = vis[0]
    tb.teardown = (victim, False)
    await tb.step()
    for index in range(5):
        tb.resends.append({"word": resend_word(victim, index % 4, 900 + index, 0, 0)})
    await tb.run_until(lambda: not tb.resends and len(tb.cancels) == 5, 200, "cancels")
    assert sorted(tb.cancels) == [900 + index for index in range(5)]
    await tb.run_until(lambda: not int(dut.o_td_busy.value), 100, "teardown busy")
    count = len(tb.packets)
    random_launch(tb, victim, 0)
    await tb.idle(10)
    assert len(tb.packets) == count, "a torn down VI launched"

    # Reset with launches in flight, then launch in the first cycles after it
    for vi in vis[1:]:
        for c in range(4):
            tb.dones.append((vi, c, ACKED, OK))
            tb.write_payload(vi, c, random.getrandbits(512))
            random_launch(tb, vi, c)
    await tb.idle(12)
    await tb.reset()
    assert not int(dut.o_td_busy.value), "teardown busy after reset with nothing held"
    tb.packets.clear()
    tb.checked = 0
    tb.cur_desc.clear()
    tb.beats_done.clear()
    tb.dones.clear()
    tb.resends.clear()
    tb.desc_prob = tb.data_prob = 1.0
    tb.enable_vi(vis[1], 0x55)
    tb.write_payload(vis[1], 2, random.getrandbits(512))
    random_launch(tb, vis[1], 2, va=0x3F, size=64, mbx=False)
    await tb.run_until(lambda: len(tb.packets) == 1, 50, "after reset")
    tb.check_first_packets()
    assert len(tb.packets[0][1]) == 2


def sent_channels(tb, vi):
    return sorted(desc["owner_number"] & 3 for desc, _, _ in tb.packets if desc["owner_slot"] == vi)


async def settle(tb, limit=200):
    await tb.run_until(lambda: not tb.requests and not tb.resends, limit, "requests")
    await tb.idle(12)
    tb.check_first_packets()


@cocotb.test()
async def context_write_meets_launches(dut):
    """Context writes of a VI run straight into its launches, and other VIs' writes share the port."""
    random.seed(26)
    tb = Tb(dut)
    await tb.start()
    v, w, z = random.sample(range(NUM_VI), 3)
    for c in range(4):
        tb.write_payload(v, c, random.getrandbits(512), priv=True)
    # A byte into a word never written, the other byte with ENABLE, then four launches, beat by beat
    tb.write_context(v, 0, 0x5A, 0x4)
    tb.write_context(v, 1, 0xC300, 0x9)
    for c in range(4):
        random_launch(tb, v, c, size=random.choice([17, 64]))
    await settle(tb)
    assert sent_channels(tb, v) == [0, 1, 2, 3]
    assert all(desc["pdid"] == 0xC35A for desc, _, _ in tb.packets)

    # Launches of w wait in the backlog for tags while byte writes of a disabled VI take the port
    tb.write_context(w, 1, 0x1234, 0xF)
    for c in range(4):
        tb.write_payload(w, c, random.getrandbits(512))
    await settle(tb)
    tb.tag_prob = 0.3
    for c in range(4):
        tb.write_payload(w, c, random.getrandbits(512), random.getrandbits(64))
        random_launch(tb, w, c)
        tb.write_context(z, 0, random.getrandbits(16), random.choice([0x4, 0x8, 0xC]))
        tb.read_status(w, c)
    await tb.run_until(lambda: len(sent_channels(tb, w)) == 4, 400, "backlog")
    await settle(tb)
    assert sent_channels(tb, w) == [0, 1, 2, 3]

    # Teardown of v, then ENABLE again with a new PDID and launches in the next beats
    tb.tag_prob = 1.0
    tb.teardown = (v, False)
    await tb.step()
    await tb.run_until(lambda: not int(dut.o_td_busy.value), 100, "teardown busy")
    count = len(tb.packets)
    tb.write_context(v, 1, 0x0BEE, 0xD)
    for c in range(4):
        random_launch(tb, v, c)
        tb.read_status(v, c)
    await settle(tb)
    assert [desc["pdid"] for desc, _, _ in tb.packets[count:]] == [0x0BEE] * 4
    assert tb.ctr == tb.expected_ctr
    assert tb.ecc_corrected == 0 and not tb.ecc_reports


@cocotb.test()
async def teardown_meets_launches(dut):
    """A teardown lands between the launches that follow a VI's ENABLE, plain and for an ECC error."""
    random.seed(27)
    tb = Tb(dut)
    await tb.start()
    vis = random.sample(range(NUM_VI), 2)
    for vi, ecc in zip(vis, (False, True)):
        for c in range(4):
            tb.write_payload(vi, c, random.getrandbits(512), priv=True)
        await settle(tb)
        tb.write_context(vi, 1, 0x7700 + vi, 0xF)
        for c in range(4):
            random_launch(tb, vi, c, size=64, va=0x40 * c + 8)
        # The pulse meets the decision of the third launch and the send stage of the second
        for _ in range(4):
            await tb.step()
        tb.teardown = (vi, ecc)
        await settle(tb)
        await tb.run_until(lambda: not int(dut.o_td_busy.value), 100, "teardown busy")
        launched = [c for c in range(4) if tb.model.chan[(vi, c)].count]
        assert launched == [0, 1]
        assert sent_channels(tb, vi) == launched
        for c in range(4):
            tb.read_status(vi, c)
        await settle(tb)

        # ENABLE again: channels are idle and launches use the new PDID
        count = len(tb.packets)
        tb.write_context(vi, 1, 0x0100 + vi, 0xD)
        random_launch(tb, vi, 2)
        tb.read_status(vi, 2)
        tb.read_status(vi, 0)
        await settle(tb)
        assert [desc["pdid"] for desc, _, _ in tb.packets[count:]] == [0x0100 + vi]
    assert tb.ctr == tb.expected_ctr
    tags = sorted(desc["tag"] for desc, _, _ in tb.packets)
    assert tags == sorted(tb.taken_tags)


@cocotb.test()
async def ecc_single_bit(dut):
    """A single-bit error in a PDID word is corrected and counted on every read, packets unchanged."""
    random.seed(28)
    tb = Tb(dut)
    await tb.start()
    v = random.randrange(NUM_VI)
    tb.write_context(v, 1, 0xA5C3, 0xF)
    for c in range(4):
        tb.write_payload(v, c, random.getrandbits(512))
    await settle(tb)
    tb.flip(v, 1 << random.randrange(22))
    tb.model.fault[v] = "single"
    for c in range(4):
        random_launch(tb, v, c)
    await settle(tb)
    for index in range(2):
        tb.resends.append({"word": resend_word(v, index, (1 << 28) | (700 + index), 3, 99), "line": (v, index)})
    await settle(tb)
    assert len(tb.packets) == 6
    for desc, beats, _ in tb.packets[4:]:
        fields, expected_beats = tb.model.chan[(v, desc["owner_number"] & 3)].expected
        tb.check_packet(desc, beats, fields, expected_beats)
    assert tb.model.corrected == 6
    assert tb.ecc_corrected == tb.model.corrected
    assert not tb.ecc_reports and not tb.model.reports
    assert tb.ctr == tb.expected_ctr


@cocotb.test()
async def ecc_double_bit(dut):
    """A double-bit error in a PDID word ends the launch NACKED with ECC and asks for a teardown."""
    random.seed(29)
    tb = Tb(dut)
    await tb.start()
    v, w, z, u = random.sample(range(NUM_VI), 4)
    for vi in (v, w, u):
        tb.write_context(vi, 1, 0x3000 + vi, 0xF)
        for c in range(4):
            tb.write_payload(vi, c, random.getrandbits(512))
    tb.write_context(z, 0, 0x4000 + z, 0xC)
    random_launch(tb, v, 1)
    random_launch(tb, w, 0)
    await settle(tb)
    assert len(tb.packets) == 2

    # A launch finds the error: nothing is sent and its tag goes to the next launch
    tb.flip(v, 0b101 << random.randrange(19))
    tb.model.fault[v] = "double"
    random_launch(tb, v, 0)
    await settle(tb)
    assert sent_channels(tb, v) == [1]
    assert tb.ecc_reports == [(ECC_RAM_PKT_CTX, v, 1)]
    tb.read_status(v, 0)
    random_launch(tb, v, 2)
    tb.resends.append({"word": resend_word(v, 1, 800, 0, 0), "line": (v, 1)})
    random_launch(tb, u, 0)
    await settle(tb)
    assert 800 in tb.cancels and sent_channels(tb, v) == [1]
    assert len(tb.taken_tags) == len(tb.packets), "the tag of the failed launch was not reused"

    # The teardown that kh_err starts for the report ends the channel still ongoing
    tb.teardown = (v, True)
    await tb.step()
    await tb.run_until(lambda: not int(dut.o_td_busy.value), 100, "teardown busy")
    for c in range(4):
        tb.read_status(v, c)
    await settle(tb)

    # A resend finds the error in its read and is cancelled
    tb.flip(w, 0b11 << random.randrange(20))
    tb.model.fault[w] = "double"
    tb.resends.append({"word": resend_word(w, 0, 801, 0, 0), "line": (w, 0)})
    await settle(tb)
    assert 801 in tb.cancels

    # A byte write onto a bad word is dropped and reported, and the launch after it finds the error
    tb.flip(z, 0b1001 << random.randrange(18))
    tb.model.fault[z] = "double"
    tb.write_context(z, 1, 0x9900, 0x9)
    for c in range(4):
        tb.write_payload(z, c, random.getrandbits(512))
    random_launch(tb, z, 3)
    tb.read_status(u, 0)
    random_launch(tb, u, 1)
    tb.read_status(z, 3)
    await settle(tb)
    assert sent_channels(tb, z) == []
    assert tb.ecc_reports == tb.model.reports
    assert [report[1:] for report in tb.model.reports] == [(v, 1), (w, 1), (z, 0), (z, 1)]
    assert tb.ecc_corrected == tb.model.corrected == 0
    tags = sorted(desc["tag"] for desc, _, _ in tb.packets)
    assert tags == sorted(tb.taken_tags)
    assert tb.ctr == tb.expected_ctr


CMD_CODE_BITS = 104  # 96 data bits and 8 check bits


async def launch_all(tb, vi, done_state=(ACKED, OK)):
    """Launch every channel of the VI once and complete it, so its command words hold data."""
    for c in range(4):
        tb.write_payload(vi, c, random.getrandbits(512))
        random_launch(tb, vi, c, size=random.randint(8, 64))
    await settle(tb)
    for c in range(4):
        tb.dones.append((vi, c, *done_state))
    await settle(tb)


async def queue_launch(tb, vi, c, **fields):
    """A launch with no tag on offer waits in the backlog."""
    tb.tag_prob = 0.0
    random_launch(tb, vi, c, **fields)
    await settle(tb)
    assert tb.model.chan[(vi, c)].state == ONGOING


async def release_backlog(tb, vi, c):
    count = len(tb.packets)
    tb.model.backlog_send(vi, c)
    tb.tag_prob = 1.0
    await settle(tb)
    return tb.packets[count:]


@cocotb.test()
async def ecc_cmd_single_bit(dut):
    """A single-bit error in a command word is corrected and counted on every used read, packets unchanged."""
    random.seed(30)
    tb = Tb(dut)
    await tb.start()
    v, w, z = random.sample(range(NUM_VI), 3)

    # Words never written since reset hold garbage: status reads, writes to a disabled VI, partial
    # VA writes and launches that take the rest of the VA from the word set at ENABLE
    for c in range(4):
        for vi in range(NUM_VI):
            dut.u_cmd.g_chan[c].u_ram.u_ram.g_behav.mem_r[vi].value = random.getrandbits(CMD_CODE_BITS)
    for c in range(4):
        tb.read_status(z, c)
        tb.write_command(z, c, random.getrandbits(48), launch_word(1, 1, 8, False), priv=True)
    tb.enable_vi(v, 0x1111)
    tb.enable_vi(w, 0x2222)
    for c in range(4):
        tb.write_payload(w, c, random.getrandbits(512))
        tb.read_status(v, c)
        tb.write_command(w, c, random.getrandbits(48), 0, strobes=0x0C)
        tb.read_status(w, c)
    for c in range(4):
        tb.write_command(w, c, 0, launch_word(5, 6, 64, False), strobes=0xF00)
    await settle(tb)
    assert sent_channels(tb, w) == [0, 1, 2, 3]
    assert tb.ecc_corrected == 0 and not tb.ecc_reports
    await launch_all(tb, v)

    # Status read, then a launch that takes its VA from the stored word
    tb.flip_cmd(v, 0, 1 << random.randrange(CMD_CODE_BITS))
    tb.model.cmd_fault[(v, 0)] = "single"
    tb.read_status(v, 0)
    tb.write_command(v, 0, 0, launch_word(7, 3, 64, False), strobes=0xF00)
    tb.read_status(v, 0)
    await settle(tb)
    assert tb.model.corrected == 2

    # VA bytes written alone, then the launch
    tb.flip_cmd(v, 1, 1 << random.randrange(CMD_CODE_BITS))
    tb.model.cmd_fault[(v, 1)] = "single"
    tb.write_command(v, 1, 0x5A5A, 0, strobes=0x03)
    tb.write_command(v, 1, 0, launch_word(7, 3, 40, False), strobes=0xF00)
    await settle(tb)
    assert tb.model.corrected == 3

    # Two resends of one packet
    random_launch(tb, v, 2, size=64)
    await settle(tb)
    tb.flip_cmd(v, 2, 1 << random.randrange(CMD_CODE_BITS))
    tb.model.cmd_fault[(v, 2)] = "single"
    for index in range(2):
        tb.resends.append({"word": resend_word(v, 2, (1 << 28) | (600 + index), 5, 77), "line": (v, 2)})
    await settle(tb)
    assert tb.model.corrected == 5

    # A launch sent from the backlog
    await queue_launch(tb, v, 3, va=0x1234_5678_9AFF)
    tb.flip_cmd(v, 3, 1 << random.randrange(CMD_CODE_BITS))
    tb.model.cmd_fault[(v, 3)] = "single"
    sent = await release_backlog(tb, v, 3)
    assert len(sent) == 1
    assert tb.model.corrected == 6

    assert tb.checked == len(tb.packets)
    assert tb.ecc_corrected == tb.model.corrected
    assert not tb.ecc_reports and not tb.model.reports
    assert tb.ctr == tb.expected_ctr


@cocotb.test()
async def ecc_cmd_double_bit(dut):
    """A double-bit error in a command word is reported, a launch on it ends NACKED with ECC and
    sends nothing, and the VI keeps running."""
    random.seed(31)
    tb = Tb(dut)
    await tb.start()
    v, u = random.sample(range(NUM_VI), 2)
    tb.enable_vi(v, 0x0ABC)
    tb.enable_vi(u, 0x0DEF)
    await launch_all(tb, v)
    await launch_all(tb, u)

    def double(c):
        tb.flip_cmd(v, c, 0b11 << random.randrange(CMD_CODE_BITS - 1))
        tb.model.cmd_fault[(v, c)] = "double"

    # A direct launch that takes its VA from the bad word, then a full relaunch
    double(0)
    count = len(tb.packets)
    tb.write_command(v, 0, 0, launch_word(9, 4, 32, False), strobes=0xF00)
    tb.read_status(v, 0)
    random_launch(tb, u, 0)
    await settle(tb)
    assert all(desc["owner_slot"] != v for desc, _, _ in tb.packets[count:]), "a launch on a bad word was sent"
    assert tb.ecc_reports == [(ECC_RAM_PKT_CMD, v * 4, 0)]
    random_launch(tb, v, 0)
    tb.read_status(v, 0)
    await settle(tb)
    assert tb.model.chan[(v, 0)].state == ONGOING

    # A VA write is dropped and reported, and the launch after it fails
    double(1)
    count = len(tb.packets)
    tb.write_command(v, 1, 0x7777, 0, strobes=0x03)
    tb.write_command(v, 1, 0, launch_word(9, 4, 32, False), strobes=0xF00)
    tb.read_status(v, 1)
    await settle(tb)
    assert all(desc["owner_slot"] != v for desc, _, _ in tb.packets[count:])
    assert tb.model.chan[(v, 1)].code == ST_ECC

    # A status read reports the count as zero, and a bad command still ends BAD_DESC
    double(2)
    tb.read_status(v, 2)
    tb.write_command(v, 2, 0, launch_word(0xFFFF, 4, 32, False), strobes=0xF00)
    tb.read_status(v, 2)
    await settle(tb)
    assert tb.model.chan[(v, 2)].code == BAD_DESC

    # A resend is cancelled and the channel waits for its completion
    random_launch(tb, v, 3)
    await settle(tb)
    double(3)
    tb.resends.append({"word": resend_word(v, 3, 0x900, 0, 0), "line": (v, 3)})
    await settle(tb)
    assert 0x900 in tb.cancels
    tb.dones.append((v, 3, TIMEOUT, ST_TIMEOUT))
    tb.read_status(v, 3)
    await settle(tb)

    # A launch sent from the backlog fails, and its tag goes to the next launch
    tb.dones.append((v, 0, ACKED, OK))
    await settle(tb)
    await queue_launch(tb, v, 0)
    double(0)
    sent = await release_backlog(tb, v, 0)
    assert sent == []
    tb.read_status(v, 0)
    random_launch(tb, v, 0)
    random_launch(tb, u, 1)
    await settle(tb)
    assert tb.model.chan[(v, 0)].state == ONGOING and tb.model.enable[v]

    for c in range(4):
        tb.read_status(v, c)
    await settle(tb)
    assert tb.ecc_reports == tb.model.reports
    assert [report[1] for report in tb.model.reports] == [
        v * 4,
        v * 4 + 1,
        v * 4 + 1,
        v * 4 + 2,
        v * 4 + 2,
        v * 4 + 3,
        v * 4,
    ]
    assert tb.ecc_corrected == tb.model.corrected == 0
    tags = sorted(desc["tag"] for desc, _, _ in tb.packets)
    assert tags == sorted(tb.taken_tags), "the tag of the failed launch was not reused"
    assert tb.ctr == tb.expected_ctr


def dead_bound(tb):
    """Latest cycle after the launching store at which the deadline ends a direct launch: the stamp
    is taken one cycle after the store, two rounded stamps add two ticks and a sweep pass
    visits 4 * NUM_VI lines."""
    return 1 + tb.deadline + 2 * TICK + 4 * NUM_VI + 3


async def wait_dead(tb, vi, c, limit):
    await tb.run_until(lambda: any(end[1:] == (vi, c) for end in tb.dead_ends), limit, f"deadline of {vi}.{c}")
    return next(end[0] for end in tb.dead_ends if end[1:] == (vi, c))


@cocotb.test()
async def deadline_ends_channel(dut):
    """A channel whose completion never comes ends NACKED with ECC after OP_DEADLINE and within one
    sweep pass of it. A completion after that is dropped, and the next launch runs normally."""
    random.seed(40)
    tb = Tb(dut)
    await tb.start()
    tb.set_deadline(1500)
    v, w = random.sample(range(NUM_VI), 2)
    tb.enable_vi(v, 0x1357)
    tb.enable_vi(w, 0x2468)
    for c in range(4):
        tb.write_payload(v, c, random.getrandbits(512))
        random_launch(tb, v, c)
    tb.write_payload(w, 2, random.getrandbits(512))
    random_launch(tb, w, 2)
    await settle(tb)
    assert sent_channels(tb, v) == [0, 1, 2, 3]

    # Channels 1 and 3 complete in time and keep their results
    tb.dones.append((v, 1, ACKED, OK))
    tb.dones.append((v, 3, NACKED, ST_FULL))
    await tb.idle(200)
    for c in (0, 2):
        end = await wait_dead(tb, v, c, dead_bound(tb) + 100)
        store = tb.launch_cycles[(v, c)]
        assert tb.deadline < end - store <= dead_bound(tb), f"{v}.{c} ended {end - store} cycles after its store"
    end = await wait_dead(tb, w, 2, dead_bound(tb) + 100)
    await tb.idle(4 * NUM_VI + 8)
    assert sorted(end[1:] for end in tb.dead_ends) == sorted([(v, 0), (v, 2), (w, 2)])
    for c in range(4):
        tb.read_status(v, c)
    await settle(tb)
    assert (tb.model.chan[(v, 1)].state, tb.model.chan[(v, 3)].code) == (ACKED, ST_FULL)

    # Late completions of ended channels are dropped
    tb.dones.append((v, 0, ACKED, OK))
    tb.dones.append((w, 2, TIMEOUT, ST_TIMEOUT))
    await settle(tb)
    tb.read_status(v, 0)
    tb.read_status(w, 2)
    await settle(tb)
    assert tb.model.chan[(v, 0)].code == ST_ECC

    # A relaunch gets a new deadline and completes normally, and a resend of the ended launch is cancelled
    random_launch(tb, v, 0)
    await settle(tb)
    count = len(tb.packets)
    old = tb.model.chan[(v, 0)].count - 1
    tb.resends.append({"word": resend_word(v, 0, 0x777, 0, 0), "mark": old})
    tb.resends.append({"word": resend_word(v, 0, 0x778, 0, 0)})
    await settle(tb)
    assert tb.cancels[-1:] == [0x777] and [desc["tag"] for desc, _, _ in tb.packets[count:]] == [0x778]
    await tb.idle(tb.deadline // 2)
    tb.dones.append((v, 0, ACKED, OK))
    tb.read_status(v, 0)
    await tb.idle(dead_bound(tb))
    assert len(tb.dead_ends) == 3
    assert tb.model.chan[(v, 0)].state == ACKED
    assert not tb.ecc_reports and tb.ecc_corrected == 0
    assert tb.ctr == tb.expected_ctr


@cocotb.test()
async def deadline_meets_completion(dut):
    """A completion in the cycle of the deadline wins. The channel shows the completion's state and
    the deadline is dropped, also for a second channel whose completion comes a cycle later."""
    random.seed(41)
    tb = Tb(dut)
    await tb.start()
    tb.set_deadline(700)
    v = random.randrange(NUM_VI)
    tb.enable_vi(v, 0x0F0F)
    for c in range(3):
        tb.write_payload(v, c, random.getrandbits(512))
        random_launch(tb, v, c)
    await settle(tb)
    met = []
    late = []

    def meet():
        # The verdict register is stable in the cycle, so the completion is driven into it
        if late:
            # One cycle after the verdict: the deadline has ended the channel and this is dropped
            tb.dones.append(late.pop())
            met.append(tb.cycle)
        if not int(tb.dut.dead_check.value) or not int(tb.dut.dead_expired.value):
            return
        line = int(tb.dut.dead_line.value)
        if line == v * 4 and not met:
            tb.dones.appendleft((v, 0, ACKED, OK))
            met.append(tb.cycle)
        elif line == v * 4 + 1 and len(met) == 1:
            late.append((v, 1, TIMEOUT, ST_TIMEOUT))

    tb.hooks.append(meet)
    await tb.run_until(lambda: len(met) == 2, dead_bound(tb) + 100, "deadline verdicts")
    await tb.idle(4 * NUM_VI + 8)
    assert met[1] == met[0] + 2
    assert [end[1:] for end in tb.dead_ends] == [(v, 1), (v, 2)], f"deadline ends {tb.dead_ends}"
    for c in range(3):
        tb.read_status(v, c)
    await settle(tb)
    states = [(tb.model.chan[(v, c)].state, tb.model.chan[(v, c)].code) for c in range(3)]
    assert states == [(ACKED, OK), (NACKED, ST_ECC), (NACKED, ST_ECC)], states
    assert tb.ctr == tb.expected_ctr


@cocotb.test()
async def deadline_time_word_ecc(dut):
    """A launch time with one bad bit is corrected and counted at each visit. One with two bad bits
    is reported with RAM 0x0B and written again, which restarts that deadline."""
    random.seed(42)
    tb = Tb(dut)
    await tb.start()
    tb.set_deadline(2000)
    v = random.randrange(NUM_VI)
    tb.enable_vi(v, 0x7531)
    for c in range(2):
        tb.write_payload(v, c, random.getrandbits(512))
        random_launch(tb, v, c)
    await settle(tb)
    lines = [v * 4, v * 4 + 1]
    words = [dut.u_dead.u_time.u_ram.g_behav.mem_r[line] for line in lines]
    words[0].value = int(words[0].value) ^ (1 << random.randrange(TIME_CODE_BITS))
    flipped = tb.cycle
    words[1].value = int(words[1].value) ^ (0b11 << random.randrange(TIME_CODE_BITS - 1))
    await tb.run_until(lambda: tb.ecc_reports, 4 * NUM_VI + 8, "report")
    found = tb.cycle
    assert tb.ecc_reports == [(ECC_RAM_PKT_TIME, lines[1], 0)]
    end0 = await wait_dead(tb, v, 0, dead_bound(tb) + 100)
    assert end0 - tb.launch_cycles[(v, 0)] <= dead_bound(tb)
    end1 = await wait_dead(tb, v, 1, dead_bound(tb) + 4 * NUM_VI + 100)
    assert end1 - found > tb.deadline - 4, f"restarted deadline ended {end1 - found} cycles after the repair"
    assert end1 - flipped <= dead_bound(tb) + 4 * NUM_VI
    # One corrected read per visit of the ONGOING channel, and the repaired word is clean
    visits = (end0 - flipped) // (4 * NUM_VI)
    assert visits - 1 <= tb.ecc_corrected <= visits + 1, f"{tb.ecc_corrected} corrected in {visits} passes"
    assert len(tb.ecc_reports) == 1


@cocotb.test()
async def resend_behind_register_traffic(dut):
    """Resends that register beats keep from the read ports are sent while the beats go on. The
    packetizer holds the host port for free cycles, and no resend is cancelled for its age."""
    random.seed(43)
    tb = Tb(dut)
    await tb.start()
    tb.set_deadline(LONG_DEADLINE, drain=600)
    v, w = random.sample(range(NUM_VI), 2)
    tb.enable_vi(v, 0x4321)
    tb.enable_vi(w, 0x8765)
    for c in range(4):
        tb.write_payload(v, c, random.getrandbits(512))
        random_launch(tb, v, c)
    await settle(tb)
    count = len(tb.packets)
    # A status read or a payload write of another VI in every cycle
    for index in range(1400):
        if index % 2:
            tb.read_status(w, index % 4)
        else:
            tb.write_payload(w, index % 4, random.getrandbits(512))
    await tb.idle(20)
    offered = tb.cycle + 1
    for c in range(4):
        tb.resends.append({"word": resend_word(v, c, 0x550 + c, 0, 0)})
    await tb.run_until(lambda: len(tb.packets) >= count + 4, tb.drain, "resends behind register traffic")
    waited = tb.cycle - offered
    assert tb.requests, "the register traffic ended before the resends left"
    assert not tb.cancels, f"resends cancelled: {[hex(t) for t in tb.cancels]}"
    # Each resend also waits for its read, its send stage and the output queue
    assert waited <= 4 * (REG_WAIT + 4), f"four resends took {waited} cycles"
    assert all(desc["retransmit"] == 1 for desc, _, _ in tb.packets[count:])
    assert tb.holds, "no hold of the host port"
    await settle(tb, limit=3000)
    for c in range(4):
        assert tb.model.chan[(v, c)].state == ONGOING
        tb.read_status(v, c)
    await settle(tb)
