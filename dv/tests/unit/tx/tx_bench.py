"""Cycle-driven bench around kh_tx with models of kh_rel, kh_cq, kh_rx, kh_fmt and memory."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import tx_models as m

CANCEL = m.Struct(("page_fault", 1), ("tag", 32))


class Bench:
    def __init__(self, dut, seed, latency=40, num_vi=32):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem = m.Memory(latency)
        self.num_vi = num_vi
        self.cycle = 0
        self.limit = 200000
        # knobs
        self.desc_ready_p = 1.0
        self.data_ready_p = 1.0
        self.rsv_full = set()  # VIs whose CQ is full
        self.rsv_p = 1.0
        self.tag_p = 1.0
        self.chunk_p = 1.0
        self.open_p = 0.8
        self.tag_gate = None  # cycle -> whether a tag may be offered
        self.auto_done = True
        self.sr_limit = None  # source reads the memory port takes at once
        # state
        self.rb_queue = deque()
        self.rb_rsp = deque()
        self.rb_sent = deque()
        self.tag_index = 0
        self.tag_gen = 1
        self.chunk_index = 0
        self.chunk_gen = 1
        self.job_queue = deque()
        self.resend_queue = deque()
        self.stop_queue = deque()
        self.stop_at = {}  # cycle -> stop driven in exactly that cycle
        self.done_queue = deque()
        self.td_pending = None
        self.td_ecc = 0
        self.td_cycles = []
        self.rb_now = 0
        self.ecc = []  # (cycle, report) for every report with a count
        self.rsv_cycles = {}  # VI -> cycles o_rsv_valid named it
        self.dr_cycles = []  # (cycle, address) of descriptor reads
        self.sr_asids = []  # (cycle, ASID) of source reads
        self.packets = []
        self.cur = None
        self.opens = []
        self.recs = []
        self.finals = []
        self.cancels = []
        self.cancel_words = []  # (cycle, kh_cancel_t) of every cancel taken
        self.logs = []
        self.rsv = []
        self.tagged = {}  # (slot, gen) -> tags launched
        self.jobs_taken = []
        self.data_cycles = []
        self.waiting_finals = []
        self.done_status = {}
        self.tag_cycles = {}  # (index, gen) -> cycle the tag was taken
        self.departed = {}  # (index, gen) -> cycle the first copy left
        self.final_seen = {}  # (slot, gen) -> first cycle o_final_valid showed it
        self.hooks = []  # called once per cycle after sampling
        self.reset_left = 0
        self.reset_probe = False
        self.reset_checks = 0

    async def start(self):
        # The first clock edge comes before scheduled writes, so reset is written at once
        self.dut.i_rst_n.value = Immediate(0)
        cocotb.start_soon(Clock(self.dut.i_clk, 2, unit="ns").start())
        self.idle_inputs()
        self.dut.i_rst_n.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.i_clk)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        cocotb.start_soon(self.run())

    def cfg(self, **kw):
        values = dict(node_id=5, incarnation=3, backoff_base=64, backoff_max=2, retry_limit=3, op_deadline=1 << 30)
        values.update(kw)
        self.dut.i_cfg.value = m.CFG.pack(**values)

    def idle_inputs(self):
        d = self.dut
        self.cfg()
        for name in ("i_rb_req", "i_teardown", "i_tag_valid", "i_desc_ready", "i_data_ready",
                     "i_resend_valid", "i_cancel_ready", "i_final_ready", "i_msg_stop_valid",
                     "i_msg_done_valid", "i_rsv_ready", "i_rec_ready", "i_job_valid", "i_chunk_valid",
                     "i_open_ready", "i_dr_ready", "i_dr_r_valid", "i_sr_ready", "i_sr_r_valid", "i_r",
                     "i_log_ready", "i_time", "i_tag", "i_resend", "i_msg_stop", "i_msg_done", "i_job",
                     "i_chunk"):
            getattr(d, name).value = 0
        # The kh_fmt rings of this bench always have room
        d.i_vc_room.value = 0b11

    async def reset(self, cycles=3):
        """Reset from the cycle loop, which drives the first cycle after it like any other."""
        self.reset_left = cycles
        while self.reset_left:
            await RisingEdge(self.dut.i_clk)
        await FallingEdge(self.dut.i_clk)

    def probe_reset(self, first):
        """Offer every input handshake in reset, then check that nothing is valid or ready."""
        d = self.dut
        for name in ("i_tag_valid", "i_resend_valid", "i_msg_stop_valid", "i_msg_done_valid", "i_job_valid",
                     "i_chunk_valid", "i_desc_ready", "i_data_ready", "i_cancel_ready", "i_final_ready",
                     "i_rsv_ready", "i_rec_ready", "i_open_ready", "i_dr_ready", "i_sr_ready", "i_log_ready"):
            getattr(d, name).value = 1
        d.i_job.value = self.rng.getrandbits(m.JOB.width)
        d.i_resend.value = self.rng.getrandbits(m.RESEND.width)
        return not first

    RESET_LOW = ("o_tag_ready", "o_desc_valid", "o_data_valid", "o_resend_ready", "o_cancel_valid",
                 "o_final_valid", "o_msg_stop_ready", "o_msg_done_ready", "o_rsv_valid", "o_rec_valid",
                 "o_job_ready", "o_chunk_ready", "o_open_valid", "o_dr_valid", "o_sr_valid", "o_log_valid",
                 "o_log_lost", "o_td_busy", "o_ctr")

    # REGISTER BUS
    def context(self, vi, pdid, asid, base, log2):
        data = (pdid << 16) | (asid << 32) | (base << 64) | (log2 << 128)
        self.rb_queue.append(m.RB_REQ.pack(valid=1, write=1, priv=1, region=m.RB_CONTEXT, vi=vi, wdata=data,
                                           wstrb=(1 << 24) - 1 - 1))
        self.rb_queue.append(m.RB_REQ.pack(valid=1, write=1, priv=1, region=m.RB_CONTEXT, vi=vi,
                                           wdata=data | 1, wstrb=1))

    def tail(self, vi, value, strb=0xF):
        self.rb_queue.append(m.RB_REQ.pack(valid=1, write=1, region=m.RB_DOORBELL, vi=vi, wdata=value,
                                           wstrb=strb))

    def read_doorbell(self, vi):
        self.rb_queue.append(m.RB_REQ.pack(valid=1, write=0, region=m.RB_DOORBELL, vi=vi))

    def context_line(self, vi, pdid, asid, base, log2, enable=1):
        """The whole context line in one beat."""
        data = enable | (pdid << 16) | (asid << 32) | (base << 64) | (log2 << 128)
        self.rb_queue.append(m.RB_REQ.pack(valid=1, write=1, priv=1, region=m.RB_CONTEXT, vi=vi, wdata=data,
                                           wstrb=(1 << 24) - 1))

    def put_desc(self, base, log2, index, opcode, length, local, remote, node, rvi, cookie):
        line = bytearray(64)
        line[0] = opcode
        line[4:8] = length.to_bytes(4, "little")
        line[8:16] = local.to_bytes(8, "little")
        line[16:24] = remote.to_bytes(8, "little")
        line[24:26] = node.to_bytes(2, "little")
        line[26] = rvi
        line[32:40] = cookie.to_bytes(8, "little")
        self.mem.write(base + (index % (1 << log2)) * 64, bytes(line))

    # CYCLE LOOP
    async def run(self):
        d = self.dut
        while True:
            await FallingEdge(d.i_clk)
            self.cycle += 1
            self.mem.cycle = self.cycle
            assert self.cycle < self.limit, "cycle watchdog"
            d.i_time.value = self.cycle & 0xFFFFFFFF
            if self.reset_left:
                first = int(d.i_rst_n.value) == 1
                d.i_rst_n.value = 0
                self.idle_inputs()
                self.reset_left -= 1
                # Flopped outputs fall at the first edge in reset, so the check starts one cycle later
                check = self.probe_reset(first) if self.reset_probe else False
                await ReadOnly()
                if check:
                    for name in self.RESET_LOW:
                        assert int(getattr(d, name).value) == 0, f"{name} high in reset"
                    self.reset_checks += 1
                if not self.reset_left:
                    self.mem.pending.clear()
                    self.mem.busy = None
                    self.mem.open.clear()
                    self.cur = None
                    self.rb_sent.clear()
                continue
            d.i_rst_n.value = 1
            rng = self.rng
            # drive
            rb = self.rb_queue.popleft() if self.rb_queue else 0
            d.i_rb_req.value = rb
            self.rb_sent.append(rb)
            self.rb_now = rb
            tag_valid = rng.random() < self.tag_p
            if self.tag_gate is not None:
                tag_valid = tag_valid and self.tag_gate(self.cycle)
            d.i_tag_valid.value = int(tag_valid)
            d.i_tag.value = m.TAG_OFFER.pack(index=self.tag_index, gen=self.tag_gen)
            chunk_valid = rng.random() < self.chunk_p
            d.i_chunk_valid.value = int(chunk_valid)
            d.i_chunk.value = m.CHUNK_OFFER.pack(index=self.chunk_index, gen=self.chunk_gen)
            d.i_open_ready.value = int(rng.random() < self.open_p)
            # kh_fmt takes a descriptor only once the previous payload is in
            free = self.cur is None or len(self.cur.beats) == self.cur.need
            d.i_desc_ready.value = int(free and rng.random() < self.desc_ready_p)
            d.i_data_ready.value = int(not free and rng.random() < self.data_ready_p)
            d.i_cancel_ready.value = int(rng.random() < 0.7)
            d.i_final_ready.value = int(rng.random() < 0.7)
            d.i_rec_ready.value = int(rng.random() < 0.8)
            d.i_log_ready.value = 1
            d.i_dr_ready.value = int(rng.random() < 0.8)
            sr_room = self.sr_limit is None or self.mem.open.get("sr", 0) < self.sr_limit
            d.i_sr_ready.value = int(sr_room and rng.random() < 0.95)
            rsv_vi = int(d.o_rsv_vi.value)
            d.i_rsv_ready.value = int(rsv_vi not in self.rsv_full and rng.random() < self.rsv_p)
            d.i_job_valid.value = int(bool(self.job_queue))
            d.i_job.value = self.job_queue[0] if self.job_queue else 0
            d.i_resend_valid.value = int(bool(self.resend_queue))
            d.i_resend.value = self.first_time(self.resend_queue[0]) if self.resend_queue else 0
            stop = self.stop_at.pop(self.cycle, None)
            stop_from_queue = stop is None and bool(self.stop_queue)
            if stop_from_queue:
                stop = self.stop_queue[0]
            d.i_msg_stop_valid.value = int(stop is not None)
            d.i_msg_stop.value = stop or 0
            done_valid = bool(self.done_queue) and self.done_queue[0][0] <= self.cycle
            d.i_msg_done_valid.value = int(done_valid)
            d.i_msg_done.value = self.done_queue[0][1] if done_valid else 0
            if self.td_pending is not None:
                d.i_teardown.value = m.TEARDOWN.pack(ecc=self.td_ecc, valid=1, vi=self.td_pending)
                self.td_cycles.append(self.cycle)
            else:
                d.i_teardown.value = 0
            self.td_pending = None
            beat = self.mem.beat()
            d.i_dr_r_valid.value = int(beat is not None and beat[0] == "dr")
            d.i_sr_r_valid.value = int(beat is not None and beat[0] == "sr")
            d.i_r.value = beat[1] if beat else 0
            await ReadOnly()
            self.sample(tag_valid, chunk_valid, done_valid, stop_from_queue)
            for hook in self.hooks:
                hook()

    def sample(self, tag_valid, chunk_valid, done_valid, stop_from_queue):
        d = self.dut
        v = lambda name: int(getattr(d, name).value)
        if len(self.rb_sent) == 3:
            req = m.RB_REQ.unpack(self.rb_sent.popleft())
            rsp = m.RB_RSP.unpack(v("o_rb_rsp"))
            if req["valid"] and req["region"] == m.RB_DOORBELL:
                self.rb_rsp.append((req, rsp))
            else:
                assert rsp["err"] == 0 and rsp["rdata"] == 0, "answer outside the doorbell region"
        ecc = m.ECC_RPT.unpack(v("o_ecc"))
        if ecc["corrected"] or ecc["uncorrected"]:
            self.ecc.append((self.cycle, ecc))
        if v("o_rsv_valid") and v("i_rsv_ready"):
            self.rsv.append(v("o_rsv_vi"))
        if v("o_rsv_valid"):
            self.rsv_cycles.setdefault(v("o_rsv_vi"), set()).add(self.cycle)
        if v("o_dr_valid") and v("i_dr_ready"):
            req = m.MEM_REQ.unpack(v("o_dr"))
            self.dr_cycles.append((self.cycle, req["addr"]))
            self.mem.request("dr", req)
        if v("o_sr_valid") and v("i_sr_ready"):
            req = m.MEM_REQ.unpack(v("o_sr"))
            self.sr_asids.append((self.cycle, req["asid"]))
            self.mem.request("sr", req)
        if tag_valid and v("o_tag_ready"):
            self.tag_cycles[(self.tag_index, self.tag_gen)] = self.cycle
            self.tag_index = (self.tag_index + 1) % 128
            self.tag_gen = (self.tag_gen + 1) & 0xFFFF
        if chunk_valid and v("o_chunk_ready"):
            self.chunk_index = (self.chunk_index + 1) % 16
            self.chunk_gen += 1
        if v("o_open_valid") and v("i_open_ready"):
            self.opens.append(m.CHUNK_OPEN.unpack(v("o_open")))
        if v("o_desc_valid") and v("i_desc_ready"):
            assert self.cur is None or len(self.cur.beats) == self.cur.need, "descriptor before payload ended"
            pkt = m.Packet(m.DESC.unpack(v("o_desc")), self.cycle)
            self.packets.append(pkt)
            if not pkt.desc["retransmit"]:
                self.departed.setdefault((pkt.tag["index"], pkt.tag["gen"]), self.cycle)
            self.cur = pkt
            if pkt.need == 0:
                self.count_sent(pkt)
        if v("o_data_valid") and v("i_data_ready"):
            beat = m.BEAT.unpack(v("o_data"))
            assert self.cur is not None and len(self.cur.beats) < self.cur.need, "beat without packet"
            self.cur.beats.append(beat["data"])
            assert beat["last"] == int(len(self.cur.beats) == self.cur.need), "last flag"
            if beat["last"]:
                self.count_sent(self.cur)
            self.data_cycles.append(self.cycle)
        if v("o_cancel_valid") and v("i_cancel_ready"):
            self.cancels.append(m.TAG.unpack(v("o_cancel")))
            self.cancel_words.append((self.cycle, v("o_cancel")))
        if v("o_final_valid"):
            fin = m.FINAL.unpack(v("o_final"))
            self.final_seen.setdefault((fin["slot"], fin["gen"]), self.cycle)
        if v("o_final_valid") and v("i_final_ready"):
            fin = m.FINAL.unpack(v("o_final"))
            self.finals.append(fin)
            if self.auto_done:
                self.waiting_finals.append(fin)
        # kh_rel completes a message once every launched packet has left and finished
        for fin in list(self.waiting_finals):
            key = (fin["slot"], fin["gen"])
            assert self.tagged.get(key, 0) <= fin["count"], f"final count {fin} below packets sent"
            if self.tagged.get(key, 0) == fin["count"]:
                self.waiting_finals.remove(fin)
                status = self.done_status.get(key, 0)
                self.done_queue.append((self.cycle + self.rng.randint(2, 30),
                                        m.MSG_DONE.pack(slot=fin["slot"], gen=fin["gen"], status=status)))
        if v("o_rec_valid") and v("i_rec_ready"):
            rec = m.CQ_REC.unpack(v("o_rec"))
            rec["cycle"] = self.cycle
            self.recs.append(rec)
        if v("o_log_valid") and v("i_log_ready"):
            self.logs.append(v("o_log"))
        if self.job_queue and v("o_job_ready"):
            self.jobs_taken.append(m.JOB.unpack(self.job_queue.popleft()))
        if self.resend_queue and v("o_resend_ready"):
            self.resend_queue.popleft()
        if stop_from_queue and v("o_msg_stop_ready"):
            self.stop_queue.popleft()
        if done_valid and v("o_msg_done_ready"):
            self.done_queue.popleft()

    def first_time(self, word):
        """A resend as kh_rel sends it: a case that names no first departure gets its packet's."""
        resend = m.RESEND.unpack(word)
        if resend["first_time"] == 0:
            tag = m.TAG.unpack(resend["tag"])
            resend["first_time"] = self.departed.get((tag["index"], tag["gen"]), 0)
        return m.RESEND.pack(**resend)

    def count_sent(self, pkt):
        pkt.done = True
        if not pkt.desc["retransmit"] and pkt.desc["opcode"] != m.OP_READ_ERR:
            key = (pkt.owner["slot"], pkt.desc["msg_gen"])
            self.tagged[key] = self.tagged.get(key, 0) + 1

    async def wait(self, cond, cycles=20000, what="condition"):
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
            if cond():
                return
        raise AssertionError(f"cycle watchdog: {what} not reached in {cycles} cycles")
