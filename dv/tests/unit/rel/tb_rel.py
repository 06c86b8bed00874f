"""cocotb tests of kh_rel against the reference model in rel_model."""

import heapq
import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from rel_model import (ANSWER, CFG, CHAN_DONE, CHUNK_ABORT, CTR_ANSWER_DROPPED,
                       DEPART, FINAL,
                       LAUNCH, MSG_DONE,
                       MSG_REF, NACK_BUSY, NACK_FAULT, NACK_FULL, NACK_PROT, NACK_STALE,
                       NUM_COUNTERS, OFFER, OWN_CHUNK, OWN_MSG,
                       OWN_PKT, OWN_SERVED, OWNER, PATH_RPT, RESEND, ST_ECC, ST_FAULT, ST_OK, ST_PROT,
                       ST_TIMEOUT, TAG, TEARDOWN, CH_ACKED, CH_NACKED, CH_TIMEOUT, Entry, RelModel,
                       pack, tag_word, unpack, weighted)

NUM_TRACK = 128
NUM_VI = 32
NUM_MSG = 32
NUM_SERVED = 16
RESEND_BOUND = 64  # a resend leaves within this many cycles of its deadline at light load
BOOST_WAIT = 18  # longest wait of a pop at issue: 15 refused cycles and 3 behind its own entry
INC = 0x1234
WATCHDOG = 200_000
FMT_DELAY = 2  # kh_fmt RX stages between the VC1 buffer and kh_rel

BASE_CFG = {"node_id": 7, "incarnation": INC, "timeout": 600, "backoff_base": 300,
            "backoff_max": 2, "retry_limit": 4, "lifetime": 100000, "fabric_lat": 100,
            "rx_hold": 100, "read_timeout": 100000, "path_fail_cnt": 4, "path_holddown": 1000,
            "path_enable": 0xF, "drain": 700, "lifetime_written": 1}

CH_STATE = {ST_OK: CH_ACKED, ST_TIMEOUT: CH_TIMEOUT}

FATES = [("ack", 55), ("drop", 12), ("nack_retry", 12), ("nack_prot", 4), ("nack_stale", 2),
         ("dup", 8), ("late", 7)]


class Env:
    """Drives every input port once per cycle and feeds the model with what crosses the ports."""

    def __init__(self, dut, seed, cfg=None, time0=0, slack=1200, fates=None, inc=INC):
        self.dut = dut
        self.rng = random.Random(seed)
        self.inc = inc
        self.cfg = dict(BASE_CFG, incarnation=inc, **(cfg or {}))
        self.model = RelModel(self.cfg, NUM_TRACK, inc)
        self.cycle = 0
        self.time0 = time0
        self.slack = slack
        self.fates = fates or FATES
        self.seq = itertools.count()
        self.launch_q = []
        self.depart_q = []
        self.answer_q = []
        self.final_q = []
        self.chunk_q = []
        self.cancel_q = {"pkt": [], "tx": []}
        # Answers and later departures wait in the tracker's own queues, and answers can pass
        # departures there, so the model takes each one when the tracker issues it
        self.queued_answers = []
        self.queued_departs = []
        self.tag_want = {"pkt": [], "tx": []}  # callbacks waiting for a tag
        self.seen_offer = {"pkt": None, "tx": None}
        self.chan_owner = {}  # (vi, chan) -> index
        self.late = {}  # index -> attempt whose ACK is held back
        self.copy_path = {}
        self.ctr = {}
        self.path_rpt = [0, 0]
        self.msg_done = []
        self.msg_done_at = {}  # (slot, gen) -> time the done was taken
        self.msg_stop = []
        self.msg_stop_dead = []  # stops that carry the dead record bit
        self.depart_time = {}  # (index, gen, attempt) -> (time, expired)
        self.expire_share = 0.3
        self.chan_done = []
        self.logs = 0
        self.log_lost = 0
        self.td_busy = 0
        self.backpressure = 0.3
        self.in_reset = False
        self.offers_seen = set()
        self.on_stop = None
        self.on_free = None  # called with each entry freed without a channel completion
        self.hold_msg = False  # kh_tx holds both message outputs back
        self.hold_resend = False  # both launchers hold their resend ports back
        self.teardown_vi = None
        self.deferred = []
        self.cancel_share = 0.06
        self.fault_share = 0.08  # RDMA WRITE and READ_RESP resends whose source read faults
        # kh_net and kh_fmt as kh_rel sees them: an answer leaves the VC1 buffer while the hold
        # is low, or when kh_fmt left it waiting, and reaches kh_rel FMT_DELAY cycles later
        self.vc1_hold = 0
        self.fmt_pipe = []  # (arrival cycle, answer)
        self.fmt_stall = 0.0  # share of offers that kh_fmt does not take at once
        self.fmt_rng = random.Random(seed + 2000)
        self.offer_waiting = False
        self.hold_cycles = 0
        self.hold_run = 0
        self.longest_hold = 0
        self.answers_sent = 0
        self.answer_log = []  # cycle of each answer driven into kh_rel
        self.acks_driven = []  # (index, gen, attempt) of recent ACKs, for duplicates
        # Chunk aborts get their own ready stream, so the other ports see the same stimulus
        self.abort_rng = random.Random(seed + 1000)
        self.hold_abort = False
        self.aborts = []  # (cycle, index, chunk gen, msg slot, msg gen, status)
        self.on_abort = None

    def live_summary(self):
        return [(e.index, e.gen, e.state, e.attempt, e.expect, e.departed, e.fenced)
                for e in list(self.model.live.values())[:8]]

    def now(self):
        return (self.time0 + self.cycle) & 0xFFFFFFFF

    def at(self, delay):
        return self.cycle + delay

    def push(self, queue, delay, item):
        heapq.heappush(queue, (self.at(delay), next(self.seq), item))

    def zero_inputs(self):
        dut = self.dut
        for name in ("i_launch_valid", "i_depart_valid", "i_ans_valid", "i_pkt_cancel_valid",
                     "i_tx_cancel_valid", "i_final_valid", "i_chunk_done_valid",
                     "i_pkt_tag_ready", "i_tx_tag_ready", "i_pkt_resend_ready",
                     "i_tx_resend_ready", "i_msg_stop_ready", "i_msg_done_ready", "i_log_ready",
                     "i_chunk_abort_ready", "i_td_hold"):
            getattr(dut, name).value = 0
        dut.i_teardown.value = 0

    async def start(self):
        dut = self.dut
        dut.i_cfg.value = pack(CFG, self.cfg)
        dut.i_time.value = self.now()
        self.zero_inputs()
        for name in ("i_launch", "i_depart", "i_ans", "i_pkt_cancel", "i_tx_cancel", "i_final",
                     "i_chunk_done"):
            getattr(dut, name).value = 0
        # The first clock edge comes before scheduled writes, so reset is written at once
        dut.i_rst_n.value = Immediate(0)
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        # The clock may also start high, so the reset checks wait for an edge in reset
        await RisingEdge(dut.i_clk)
        await self.reset(5)

    async def reset(self, cycles):
        self.dut.i_rst_n.value = 0
        self.in_reset = True
        self.zero_inputs()
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            self.check_quiet()
            self.cycle += 1
            self.dut.i_time.value = self.now()
        self.queued_answers.clear()
        self.queued_departs.clear()
        self.dut.i_rst_n.value = 1
        self.in_reset = False

    def check_quiet(self):
        dut = self.dut
        for name in ("o_pkt_tag_valid", "o_tx_tag_valid", "o_pkt_resend_valid",
                     "o_tx_resend_valid", "o_chan_done_valid", "o_path_rpt_valid",
                     "o_msg_stop_valid", "o_msg_done_valid", "o_log_valid", "o_pkt_cancel_ready",
                     "o_tx_cancel_ready", "o_final_ready", "o_chunk_done_ready",
                     "o_chunk_abort_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high during reset"

    # CYCLE
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        assert self.cycle < WATCHDOG, f"watchdog: cycle limit reached, live {self.live_summary()}"
        self.sample_outputs()
        self.drive_inputs()
        await Timer(1, unit="ns")
        self.sample_readies()
        for action in self.deferred:
            action()
        self.deferred = []
        self.cycle += 1
        dut.i_time.value = self.now()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, cond, limit):
        start = self.cycle
        while not cond():
            assert self.cycle - start < limit, "watchdog: condition not reached"
            await self.step()

    def sample_outputs(self):
        dut, model, t = self.dut, self.model, self.now()
        if (int(dut.o_ctr.value) >> CTR_ANSWER_DROPPED) & 1:
            model.check(False, f"answer dropped at cycle {self.cycle - 1}")
        self.vc1_hold = int(dut.o_vc1_hold.value)
        self.hold_cycles += self.vc1_hold
        self.hold_run = self.hold_run + 1 if self.vc1_hold else 0
        self.longest_hold = max(self.longest_hold, self.hold_run)
        if int(dut.o_msg_stop_valid.value):
            self.observe_stop(unpack(MSG_REF, int(dut.o_msg_stop.value)))
        # An ownerless entry is freed without an offer, so its free is taken from the pipeline
        pipe = dut.u_pipe
        if int(pipe.o_free_valid.value) and not int(pipe.o_free_reuse.value):
            self.observe_lost(int(pipe.o_free.value) >> 16)
        # Tag offers: a new offer proves the index was freed
        for port in ("pkt", "tx"):
            valid = int(getattr(dut, f"o_{port}_tag_valid").value)
            ready = 0
            if valid:
                offer = unpack(OFFER, int(getattr(dut, f"o_{port}_tag").value))
                key = (offer["index"], offer["gen"])
                if self.seen_offer[port] != key:
                    self.seen_offer[port] = key
                    self.observe_offer(*key)
                if self.tag_want[port] and self.rng.random() > self.backpressure:
                    ready = 1
                    callback = self.tag_want[port].pop(0)
                    self.seen_offer[port] = None
                    callback(offer["index"], offer["gen"])
            getattr(dut, f"i_{port}_tag_ready").value = ready

        for port in ("pkt", "tx"):
            valid = int(getattr(dut, f"o_{port}_resend_valid").value)
            ready = int(self.rng.random() > self.backpressure and not self.hold_resend)
            getattr(dut, f"i_{port}_resend_ready").value = ready
            if valid and ready:
                self.on_resend(port, unpack(RESEND, int(getattr(dut, f"o_{port}_resend").value)))

        if int(dut.o_chan_done_valid.value):
            done = unpack(CHAN_DONE, int(dut.o_chan_done.value))
            key = (done["vi"], done["chan"])
            assert key in self.chan_owner, f"chan_done for idle channel {key}"
            index = self.chan_owner.pop(key)
            entry = model.complete(index, done["code"], t, self.slack)
            want_state = CH_STATE.get(done["code"], CH_NACKED)
            model.check(done["state"] == want_state, f"channel state {done['state']}")
            self.chan_done.append((key, done["code"], entry))

        if int(dut.o_path_rpt_valid.value):
            rpt = unpack(PATH_RPT, int(dut.o_path_rpt.value))
            self.path_rpt[rpt["timeout"]] += 1

        ready = int(self.rng.random() > self.backpressure and not self.hold_msg)
        dut.i_msg_stop_ready.value = ready
        if int(dut.o_msg_stop_valid.value) and ready:
            ref = unpack(MSG_REF, int(dut.o_msg_stop.value))
            self.msg_stop.append((ref["slot"], ref["gen"]))
            if ref["dead"]:
                self.msg_stop_dead.append((ref["slot"], ref["gen"]))
                self.model.check(any(rec.get("dead") for key, rec in self.model.messages.items()
                                     if key[0] == ref["slot"]),
                                 f"stop {ref} marked dead for a slot with no dead record")
            if self.on_stop:
                self.on_stop(ref["slot"], ref["gen"])
        ready = int(self.rng.random() > self.backpressure and not self.hold_msg)
        dut.i_msg_done_ready.value = ready
        if int(dut.o_msg_done_valid.value) and ready:
            done = unpack(MSG_DONE, int(dut.o_msg_done.value))
            self.msg_done.append((done["slot"], done["gen"], done["status"]))
            self.msg_done_at.setdefault((done["slot"], done["gen"]), t)

        ready = int(self.abort_rng.random() > self.backpressure and not self.hold_abort)
        dut.i_chunk_abort_ready.value = ready
        if int(dut.o_chunk_abort_valid.value) and ready:
            self.observe_abort(unpack(CHUNK_ABORT, int(dut.o_chunk_abort.value)))

        ready = int(self.rng.random() > 0.5)
        dut.i_log_ready.value = ready
        if int(dut.o_log_valid.value) and ready:
            self.logs += 1
        self.log_lost += int(dut.o_log_lost.value)

        ctr = int(dut.o_ctr.value)
        for bit in range(NUM_COUNTERS):
            if (ctr >> bit) & 1:
                self.ctr[bit] = self.ctr.get(bit, 0) + 1
        self.td_busy = int(dut.o_td_busy.value)

    def observe_offer(self, index, gen):
        model = self.model
        self.offers_seen.add(index)
        entry = model.live.get(index)
        if entry is not None and ((entry.gen + 1) & 0xFFFF) == gen:
            model.check(entry.kind != OWN_PKT or entry.fenced,
                        f"packetizer entry {index} freed with no chan_done")
            freed = model.complete(index, None, self.now(), None)
            if freed is not None and self.on_free:
                self.on_free(freed)
        model.offer(index, gen)

    def observe_lost(self, index):
        model = self.model
        entry = model.live.get(index)
        model.check(entry is not None and entry.ownerless,
                    f"index {index} kept out of the free list but not ownerless")
        if entry is None:
            return
        freed = model.complete(index, None, self.now(), None)
        if freed is not None and self.on_free:
            self.on_free(freed)

    def observe_abort(self, abort):
        """An abort names a READ_REQ entry of its message that has failed or is failing."""
        model = self.model
        key = (abort["index"], abort["gen"], abort["msg_slot"], abort["msg_gen"])
        candidates = [e for e in list(model.live.values()) + model.completions
                      if e.kind == OWN_CHUNK and (e.chan & 0xFF, e.chan >> 8, *e.msg) == key]
        model.check(candidates, f"chunk abort {abort} names no READ_REQ entry")
        model.check(abort["status"] != ST_OK, f"chunk abort with OK: {abort}")
        self.aborts.append((self.cycle, *key, abort["status"]))
        if self.on_abort:
            self.on_abort(abort)

    def drive_inputs(self):
        dut, model, t = self.dut, self.model, self.now()
        dut.i_launch_valid.value = 0
        if self.launch_q and self.launch_q[0][0] <= self.cycle:
            _, _, (fields, action) = heapq.heappop(self.launch_q)
            fields["time_stamp"] = t
            dut.i_launch.value = pack(LAUNCH, fields)
            dut.i_launch_valid.value = 1
            if action:
                action(t)
        dut.i_depart_valid.value = 0
        if self.depart_q and self.depart_q[0][0] <= self.cycle:
            _, _, (index, gen, attempt, expired) = heapq.heappop(self.depart_q)
            dut.i_depart.value = pack(DEPART, {"tag": tag_word(index, gen, attempt),
                                               "expired": expired, "time_stamp": t})
            dut.i_depart_valid.value = 1
            self.deferred.append(lambda args=(index, gen, attempt, t, expired):
                                 self.apply_depart(*args))
            if attempt > 0 or expired:
                self.queued_departs.append((index, gen, attempt, t, expired))
        self.net_answer()
        dut.i_ans_valid.value = 0
        if self.fmt_pipe and self.fmt_pipe[0][0] <= self.cycle:
            _, ans = self.fmt_pipe.pop(0)
            dut.i_ans.value = pack(ANSWER, {"nack": ans["nack"], "code": ans["code"],
                                            "tag": tag_word(ans["index"], ans["gen"], ans["attempt"]),
                                            "inc": ans["inc"], "path": ans["path"], "src_node": 9})
            dut.i_ans_valid.value = 1
            self.answers_sent += 1
            self.answer_log.append(self.cycle)
            if not ans["nack"] and ans["inc"] == self.inc:
                self.acks_driven = self.acks_driven[-63:] + [(ans["index"], ans["gen"],
                                                              ans["attempt"])]
            if ans["inc"] == self.inc:
                self.queued_answers.append(ans)
            else:
                # Dropped on entry, before the answer queue
                self.deferred.insert(0, lambda ans=ans, t=t: model.answer(
                    ans["index"], ans["gen"], ans["attempt"], ans["nack"], ans["code"], ans["inc"],
                    t))
        for port in ("pkt", "tx"):
            queue = self.cancel_q[port]
            valid = bool(queue) and queue[0][0] <= self.cycle
            getattr(dut, f"i_{port}_cancel_valid").value = int(valid)
            if valid:
                index, gen, attempt, fault = queue[0][2]
                getattr(dut, f"i_{port}_cancel").value = \
                    (fault << 32) | tag_word(index, gen, attempt)
        valid = bool(self.final_q) and self.final_q[0][0] <= self.cycle
        dut.i_final_valid.value = int(valid)
        if valid:
            dut.i_final.value = pack(FINAL, self.final_q[0][2])
        valid = bool(self.chunk_q) and self.chunk_q[0][0] <= self.cycle
        dut.i_chunk_done_valid.value = int(valid)
        if valid:
            dut.i_chunk_done.value = pack(MSG_DONE, self.chunk_q[0][2])
        dut.i_teardown.value = 0
        if self.teardown_vi is not None:
            dut.i_teardown.value = pack(TEARDOWN, {"valid": 1, "vi": self.teardown_vi})
            model.teardown(self.teardown_vi)
            self.teardown_vi = None

    def net_answer(self):
        """One answer a cycle leaves the VC1 buffer FMT_DELAY cycles before it is due, unless
        kh_rel holds VC1. An offer that kh_fmt did not take stays offered through the hold."""
        if not self.answer_q or self.answer_q[0][0] - FMT_DELAY > self.cycle:
            self.offer_waiting = False
            return
        if self.vc1_hold and not self.offer_waiting:
            return
        if self.fmt_rng.random() < self.fmt_stall:
            self.offer_waiting = True
            return
        self.offer_waiting = False
        _, _, ans = heapq.heappop(self.answer_q)
        self.fmt_pipe.append((self.cycle + FMT_DELAY, ans))

    def observe_stop(self, ref):
        """A stop the model cannot explain comes from a timer failure at the retry limit,
        decided at the pop and seen here when it reaches the head of the stop queue."""
        rec = self.model.messages.get((ref["slot"], ref["gen"]))
        if rec is not None and rec["first_err"] is None:
            rec["first_err"] = ST_ECC if rec.get("lost") else ST_TIMEOUT
            rec["stop_time"] = rec["stop_at"] = self.now()

    def apply_depart(self, index, gen, attempt, t, expired):
        self.depart_time[(index, gen, attempt)] = (t, expired)
        if attempt == 0 and not expired:
            self.model.depart(index, gen, attempt, t, expired)
        if not expired:
            self.on_depart(index, gen, attempt)

    def sample_readies(self):
        dut, model, t = self.dut, self.model, self.now()
        issue = dut.u_pipe.u_issue
        if int(issue.ans_take.value):
            model.check(self.queued_answers, "answer issued from an empty queue")
            if self.queued_answers:
                ans = self.queued_answers.pop(0)
                model.answer(ans["index"], ans["gen"], ans["attempt"], ans["nack"], ans["code"],
                             ans["inc"], t)
        if int(issue.dep_take.value):
            model.check(self.queued_departs, "departure issued from an empty queue")
            if self.queued_departs:
                model.depart(*self.queued_departs.pop(0))
        for port in ("pkt", "tx"):
            if int(getattr(dut, f"i_{port}_cancel_valid").value) and \
                    int(getattr(dut, f"o_{port}_cancel_ready").value):
                _, _, (index, gen, attempt, fault) = heapq.heappop(self.cancel_q[port])
                model.cancel(index, gen, attempt, t, page_fault=bool(fault))
        if int(dut.i_final_valid.value) and int(dut.o_final_ready.value):
            _, _, fields = heapq.heappop(self.final_q)
            self.apply_final(fields)
        if int(dut.i_chunk_done_valid.value) and int(dut.o_chunk_done_ready.value):
            _, _, fields = heapq.heappop(self.chunk_q)
            self.apply_chunk(fields)

    def apply_final(self, fields):
        rec = self.model.messages.setdefault((fields["slot"], fields["gen"]), self.model.new_msg())
        rec["final"] = fields["count"]

    def apply_chunk(self, fields):
        rec = self.model.messages.setdefault((fields["slot"], fields["gen"]), self.model.new_msg())
        rec["statuses"].append(fields["status"])
        rec["launched"] += 1
        if fields["status"] != ST_OK and rec["first_err"] is None:
            rec["first_err"] = fields["status"]
            rec["stop_at"] = self.now()

    # LAUNCHER, NETWORK AND RESPONDER
    def launch(self, index, gen, kind, vi, chan, mbx=0, msg=None, delay=1):
        path = self.rng.randrange(4)
        owner = pack(OWNER, {"kind": kind, "slot": vi if kind == OWN_PKT else msg[0],
                             "number": chan})
        fields = {"tag": tag_word(index, gen, 0), "first": 1, "path": path, "owner": owner,
                  "msg_gen": msg[1] if msg else 0, "mbx": mbx, "vi": vi}

        def action(t):
            self.model.launch_first(Entry(index, gen, kind, vi, chan, mbx, msg, t, path))
            if kind == OWN_PKT:
                self.chan_owner[(vi, chan)] = index
            self.push(self.depart_q, self.rng.randint(1, 6), (index, gen, 0, 0))

        self.push(self.launch_q, delay, (fields, action))
        self.copy_path[(index, gen, 0)] = path

    def answer(self, delay, index, gen, attempt, nack=0, code=0, inc=None):
        inc = self.inc if inc is None else inc
        path = self.copy_path.get((index, gen, attempt), 0)
        self.push(self.answer_q, delay, {"index": index, "gen": gen, "attempt": attempt,
                                         "nack": nack, "code": code, "inc": inc, "path": path})

    def on_depart(self, index, gen, attempt):
        rng = self.rng
        fate = weighted(rng, self.fates)
        delay = rng.randint(4, 80)
        if fate == "ack":
            self.answer(delay, index, gen, attempt)
        elif fate == "dup":
            self.answer(delay, index, gen, attempt)
            self.answer(delay + rng.randint(1, 5), index, gen, attempt)
        elif fate == "nack_retry":
            self.answer(delay, index, gen, attempt, 1, rng.choice([NACK_FAULT, NACK_FULL, NACK_BUSY]))
        elif fate == "nack_prot":
            self.answer(delay, index, gen, attempt, 1, NACK_PROT)
        elif fate == "nack_stale":
            self.answer(delay, index, gen, attempt, 1, NACK_STALE)
        elif fate == "late":
            self.late[index] = (gen, attempt)
        # Junk answers that must count as stale
        if rng.random() < 0.05:
            self.answer(delay + 1, index, (gen + 5) & 0xFFFF, attempt)
        if rng.random() < 0.05:
            self.answer(delay + 2, index, gen, attempt, inc=self.inc ^ 1)
        if attempt > 0 and rng.random() < 0.1:
            self.answer(delay + 3, index, gen, attempt - 1, 1, NACK_FAULT)

    def on_resend(self, port, resend):
        rng, t = self.rng, self.now()
        tag = unpack(TAG, resend["tag"])
        index, gen, attempt = tag["index"], tag["gen"], tag["attempt"]
        entry = self.model.resend(index, gen, attempt, resend["avoid_path"], t, self.slack)
        if entry is not None and entry.mbx:
            self.model.check(resend["first_time"] == entry.first_time, "resend first_time")
        delay = rng.randint(8, 30)
        late = self.late.pop(index, None)
        if late is not None and late[0] == gen:
            # Late ACK of the old copy, before or after the new copy leaves
            early = rng.random() < 0.5
            self.answer(rng.randint(1, 4) if early else delay + 10, index, gen, late[1])
        if entry is not None and port == "tx" and entry.kind in (OWN_MSG, OWN_SERVED) and \
                self.fault_share and rng.random() < self.fault_share:
            # The source re-read page-faults after up to a memory latency
            self.push(self.cancel_q[port], rng.randint(10, 220), (index, gen, attempt, 1))
            return
        if entry is not None and rng.random() < self.cancel_share:
            self.push(self.cancel_q[port], rng.randint(2, 10), (index, gen, attempt, 0))
            return
        path = rng.randrange(4)
        self.copy_path[(index, gen, attempt)] = path
        owner = resend["owner"]
        fields = {"tag": resend["tag"], "first": 0, "path": path, "owner": owner,
                  "msg_gen": entry.msg[1] if entry is not None and entry.msg else 0,
                  "mbx": entry.mbx if entry else 0, "vi": entry.vi if entry else 0}
        if entry is not None:
            entry.path = path
        expired = int(entry is not None and entry.mbx and rng.random() < self.expire_share)

        def action(t):
            self.push(self.depart_q, rng.randint(1, 4), (index, gen, attempt, expired))

        self.push(self.launch_q, delay, (fields, action))

    # CHECKS
    def check_counters(self):
        model = self.model
        self.dut._log.info("largest resend delay past its deadline: %d cycles", model.max_late)
        self.dut._log.info("source faults backed off %d, failed %d", *model.src_faults)
        for bit, want in model.ctr.items():
            got = self.ctr.get(bit, 0)
            model.check(got == want, f"counter {bit}: {got}, model {want}")
        model.check(self.path_rpt[0] == model.ctr[12], "ACK path reports")
        model.check(self.path_rpt[1] == model.ctr[16] - model.path_rpt_missing,
                    "timeout path reports")
        got = sorted(item[1:] for item in self.aborts)
        model.check(got == sorted(model.aborts), f"chunk aborts {got}, model {sorted(model.aborts)}")
        assert not model.errors, "\n".join(model.errors[:20])

    async def collect_all_tags(self):
        """Take every free tag: each index but the lost ones must come back exactly once."""
        got = set()
        taken = []

        def take(port):
            def cb(index, gen):
                self.model.check(index not in got, f"index {index} offered twice")
                got.add(index)
                taken.append(index)
            return cb

        want = set(range(NUM_TRACK)) - self.model.lost_indices
        for _ in range(len(want)):
            self.tag_want["pkt"].append(take("pkt"))
        await self.run_until(lambda: len(got) >= len(want) - 1, 4000)
        self.tag_want["pkt"].clear()
        self.tag_want["tx"].append(take("tx"))
        await self.run_until(lambda: len(got) >= len(want), 200)
        self.tag_want["tx"].clear()
        assert got == want, f"missing indices {want - got}, extra {got - want}"


# PACKETIZER TRAFFIC
def start_packets(env, count, mbx_share=0.3, vis=range(NUM_VI)):
    """Keep every idle channel busy until count packets have been launched."""
    state = {"launched": 0}
    idle = [(vi, chan) for vi in vis for chan in range(4)]
    env.rng.shuffle(idle)

    def pump():
        while idle and state["launched"] < count and len(env.tag_want["pkt"]) < 4:
            vi, chan = idle.pop()
            state["launched"] += 1
            mbx = int(env.rng.random() < mbx_share)

            def cb(index, gen, vi=vi, chan=chan, mbx=mbx):
                env.launch(index, gen, OWN_PKT, vi, chan, mbx, delay=env.rng.randint(1, 3))
            env.tag_want["pkt"].append(cb)

    return state, idle, pump


async def pkt_traffic(env, count, mbx_share=0.3, vis=range(NUM_VI)):
    state, idle, pump = start_packets(env, count, mbx_share, vis)
    seen = 0
    while True:
        while seen < len(env.chan_done):
            key = env.chan_done[seen][0]
            seen += 1
            idle.append(key)
        pump()
        if state["launched"] >= count and not env.model.live and not env.launch_q and \
                not env.depart_q and not env.answer_q and not env.fmt_pipe:
            break
        await env.step()
    # Counters are registered a cycle after the completion that pulses them
    await env.run(4)


async def mix_run(dut, seed, retry_limit, fates=None):
    env = Env(dut, seed=seed, cfg={"retry_limit": retry_limit}, fates=fates)
    await env.start()
    await pkt_traffic(env, 900)
    await env.run(2000)
    await env.collect_all_tags()
    env.check_counters()
    statuses = {entry.status for _, _, entry in env.chan_done}
    assert {0, 1, 4}.issubset(statuses), statuses
    assert env.ctr.get(13, 0) > 20 and env.ctr.get(17, 0) > 0, "too few NACKs or failures"
    assert env.ctr.get(15, 0) > 50, "too few retransmissions to be a test"


@cocotb.test()
async def random_mix(dut):
    """Random answers, losses, NACKs, duplicates and late ACKs on packetizer traffic, with three
    tries per packet so that some packets fail at the retry limit."""
    # With the resend cap at 24 the default four tries no longer run out on this mix
    await mix_run(dut, 11, 3)


@cocotb.test()
async def random_mix_limit_two(dut):
    """The same mix with two tries per packet, where departures wait behind answers more often
    at the moment a packet fails."""
    await mix_run(dut, 12, 2)


@cocotb.test()
async def random_mix_lossy(dut):
    """Twice the losses and retry NACKs at four tries per packet."""
    lossy = [(fate, weight * 2 if fate in ("drop", "nack_retry") else weight)
             for fate, weight in FATES]
    await mix_run(dut, 13, 4, fates=lossy)


@cocotb.test()
async def time_wrap(dut):
    """The same traffic with the cycle counter crossing 2^32."""
    env = Env(dut, seed=12, time0=0xFFFFFFFF - 6000)
    await env.start()
    await pkt_traffic(env, 300)
    await env.run(1500)
    await env.collect_all_tags()
    env.check_counters()


@cocotb.test()
async def backoff_and_limit(dut):
    """Every copy NACKed: backoff doubles up to the cap, then the packet fails at the limit."""
    env = Env(dut, seed=13, cfg={"retry_limit": 5, "backoff_max": 2},
              fates=[("nack_retry", 1)], slack=100)
    resend_times = []
    real = env.on_resend

    def spy(port, resend):
        resend_times.append(env.now())
        real(port, resend)
    env.on_resend = spy
    await env.start()
    await pkt_traffic(env, 6, mbx_share=0)
    env.check_counters()
    nacked = [code for _, code, _ in env.chan_done if code in (2, 5, 6)]
    cancelled = [code for _, code, _ in env.chan_done if code == ST_TIMEOUT]
    assert len(nacked) + len(cancelled) == 6 and nacked, env.chan_done
    assert env.ctr.get(17, 0) == len(nacked), "retry limit count"
    assert env.model.max_late <= 100


@cocotb.test()
async def drain_and_resend_pending(dut):
    """Late ACKs around retransmissions: completion waits for the copy and for DRAIN."""
    env = Env(dut, seed=14, fates=[("late", 6), ("ack", 2), ("drop", 2)])
    await env.start()
    await pkt_traffic(env, 200, mbx_share=0.2)
    await env.run(1500)
    await env.collect_all_tags()
    env.check_counters()


@cocotb.test()
@cocotb.parametrize(seed=(15, 16, 17, 18, 19, 20, 21, 22))
async def line_rate(dut, seed):
    """One allocation and one ACK every cycle, with no stale answer and no lost completion."""
    env = Env(dut, seed=seed)
    env.backpressure = 0.0
    await env.start()
    cycles = 3000
    launched = []
    # A channel takes its next packet only after its completion, as in kh_pkt
    idle = [(vi, chan) for chan in range(4) for vi in range(NUM_VI)]
    seen = 0

    def take(index, gen):
        vi, chan = idle.pop(0)
        launched.append((index, gen))
        env.launch(index, gen, OWN_PKT, vi, chan, 0, delay=1)

    env.on_depart = lambda index, gen, attempt: env.answer(20, index, gen, attempt)
    start = env.cycle
    while env.cycle - start < cycles:
        while seen < len(env.chan_done):
            idle.append(env.chan_done[seen][0])
            seen += 1
        if not env.tag_want["pkt"] and idle:
            env.tag_want["pkt"].append(take)
        await env.step()
    assert len(launched) > cycles * 0.95, f"only {len(launched)} launches in {cycles} cycles"
    await env.run(200)
    acks = env.ctr.get(12, 0)
    assert env.ctr.get(14, 0) == 0, f"{env.ctr.get(14)} stale answers"
    assert acks == len(launched), f"{acks} ACKs matched for {len(launched)} packets"
    assert len(env.chan_done) == len(launched), "lost completions"
    env.check_counters()


@cocotb.test()
async def teardown_fence(dut):
    """Teardown under traffic: no resend and no completion for the VI, busy until all freed."""
    env = Env(dut, seed=16, fates=[("ack", 5), ("drop", 5)])
    await env.start()
    state, idle, pump = start_packets(env, 40, 0.3, vis=[3, 4, 5])
    for _ in range(12):
        pump()
        for _ in range(12):
            await env.step()
    env.teardown_vi = 3
    idle[:] = [key for key in idle if key[0] != 3]
    await env.step()
    torn = [i for i, e in env.model.live.items() if e.vi == 3]
    assert torn, "no live entry of the torn down VI"
    busy_seen = False

    def settled():
        return not env.td_busy and not env.launch_q and not env.depart_q and \
            not env.answer_q and not env.fmt_pipe and all(e.fenced for e in env.model.live.values())

    while not settled():
        assert env.cycle < 20_000, "watchdog: teardown did not finish"
        pump()
        await env.step()
        busy_seen |= bool(env.td_busy)
    assert busy_seen
    assert not any(key[0] == 3 for key, _, entry in env.chan_done if entry and entry.fenced)
    await env.collect_all_tags()
    env.check_counters()


@cocotb.test()
async def messages(dut):
    """RDMA messages: same-message events back to back, PROT mid-message, stop and final."""
    env = Env(dut, seed=17, fates=[("ack", 20), ("nack_retry", 2), ("drop", 1), ("nack_prot", 1)])
    await env.start()
    rng = env.rng
    msgs = {}

    def stop(slot, gen):
        msg = msgs.get((slot, gen))
        assert msg is not None and not msg["stopped"], "stop for unknown or stopped message"
        msg["stopped"] = True

    env.on_stop = stop

    def new_msg(slot, gen, packets):
        msg = {"slot": slot, "gen": gen, "packets": packets, "issued": 0, "stopped": False,
               "final": False}
        msgs[(slot, gen)] = msg
        return msg

    def pump(msg):
        if msg["final"]:
            return
        if msg["stopped"] or msg["issued"] == msg["packets"]:
            if len(env.tag_want["tx"]) == 0 and msg.get("pending", 0) == 0:
                msg["final"] = True
                env.push(env.final_q, rng.randint(0, 3),
                         {"slot": msg["slot"], "gen": msg["gen"], "count": msg["launched"]})
            return
        if msg.get("pending", 0) == 0:
            msg["pending"] = 1

            def cb(index, gen, msg=msg):
                msg["pending"] = 0
                msg["issued"] += 1
                msg["launched"] = msg.get("launched", 0) + 1
                env.launch(index, gen, OWN_MSG, 1, msg["issued"], 0, (msg["slot"], msg["gen"]))
            env.tag_want["tx"].append(cb)

    # Finding 1: eight ACKs of one message on consecutive cycles with its final count among them
    burst = new_msg(0, 1, 8)
    burst_tags = []

    def burst_cb(index, gen):
        burst_tags.append((index, gen))
        env.launch(index, gen, OWN_MSG, 1, len(burst_tags), 0, (0, 1), delay=1)

    saved_fates = env.fates
    env.on_depart_real = env.on_depart
    env.on_depart = lambda *args: None
    for _ in range(8):
        env.tag_want["tx"].append(burst_cb)
    await env.run_until(lambda: len(burst_tags) == 8 and not env.launch_q and not env.depart_q, 500)
    for k, (index, gen) in enumerate(burst_tags):
        env.answer(5 + k, index, gen, 0)
    burst.update(issued=8, launched=8, final=True)
    env.push(env.final_q, 9, {"slot": 0, "gen": 1, "count": 8})
    # Chunk completions of a read message back to back, with its final between them
    for k in range(4):
        env.push(env.chunk_q, 6 + k, {"slot": 1, "gen": 3, "status": 0})
    env.push(env.final_q, 8, {"slot": 1, "gen": 3, "count": 4})
    await env.run(60)
    assert (0, 1, ST_OK) in env.msg_done, env.msg_done
    assert (1, 3, ST_OK) in env.msg_done, env.msg_done
    # A chunk of the finished read is ignored, and it is not an answer
    env.push(env.chunk_q, 0, {"slot": 1, "gen": 3, "status": 0})
    await env.run(20)

    # Random messages over slots 2..9, each slot reused with a new generation
    env.on_depart = env.on_depart_real
    env.fates = saved_fates
    active = []
    gens = {slot: 1 for slot in range(2, 10)}
    total = 0
    while total < 40 or active:
        for slot in range(2, 10):
            if total < 40 and not any(m["slot"] == slot for m in active):
                gens[slot] += 1
                active.append(new_msg(slot, gens[slot], rng.randint(1, 12)))
                total += 1
        for msg in active:
            pump(msg)
        for slot, gen, status in env.msg_done:
            active[:] = [m for m in active if not (m["slot"] == slot and m["gen"] == gen)]
        await env.step()
    await env.run(2000)
    await env.collect_all_tags()
    env.check_counters()
    model = env.model
    for (slot, gen), msg in msgs.items():
        rec = model.messages.get((slot, gen))
        dones = [d for d in env.msg_done if d[0] == slot and d[1] == gen]
        assert len(dones) == 1, f"message {slot}/{gen}: {len(dones)} completions"
        want = rec["first_err"] if rec["first_err"] is not None else ST_OK
        assert dones[0][2] == want, f"message {slot}/{gen} status {dones[0][2]}, model {want}"
        assert len(rec["statuses"]) == rec["launched"], f"message {slot}/{gen} packet count"
        stops = env.msg_stop.count((slot, gen))
        assert stops <= 1
        if rec["first_err"] is None:
            assert stops == 0, f"stop for clean message {slot}/{gen}"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset under traffic: outputs quiet in reset, a tag is taken in the first cycle after."""
    env = Env(dut, seed=18)
    await env.start()
    state, idle, pump = start_packets(env, 60)
    for _ in range(400):
        pump()
        await env.step()
    await env.reset(4)
    env.__init__(dut, seed=19)
    env.cycle = 10_000
    dut.i_time.value = env.now()
    # First cycle after reset: both offers are valid and one is taken with its launch next
    await FallingEdge(dut.i_clk)
    assert int(dut.o_pkt_tag_valid.value) == 1 and int(dut.o_tx_tag_valid.value) == 1
    await pkt_traffic(env, 100)
    await env.run(1500)
    await env.collect_all_tags()
    env.check_counters()


# MESSAGES, SERVED JOBS AND READS
class Messages:
    """Stands in for kh_tx and kh_rx: RDMA writes, served jobs and reads with their chunks."""

    def __init__(self, env):
        self.env = env
        self.msgs = {}
        self.active = []
        self.gens = {}
        env.on_stop = self.stop
        real_depart = env.on_depart

        def depart(index, gen, attempt):
            entry = env.model.live.get(index)
            if entry is not None and entry.gen == gen and entry.kind == OWN_CHUNK:
                self.chunk_answer(entry, attempt)
            else:
                real_depart(index, gen, attempt)
        env.on_depart = depart

    def stop(self, slot, gen):
        msg = self.msgs.get((slot, gen))
        assert msg is not None and not msg["stopped"], f"stop for unknown or stopped {slot}/{gen}"
        msg["stopped"] = True

    def chunk_answer(self, entry, attempt):
        """The owner takes or refuses the READ_REQ, and kh_rx closes the chunk some time later."""
        env, rng = self.env, self.env.rng
        delay = rng.randint(4, 60)
        if rng.random() < 0.1:
            env.answer(delay, entry.index, entry.gen, attempt, 1, NACK_PROT)
            status = ST_PROT
        else:
            env.answer(delay, entry.index, entry.gen, attempt)
            status = ST_FAULT if rng.random() < 0.08 else ST_OK
        env.push(env.chunk_q, delay + rng.randint(12, 60),
                 {"slot": entry.msg[0], "gen": entry.msg[1], "status": status})

    def start(self, slot, kind, units):
        self.gens[slot] = (self.gens.get(slot, 0) + 1) & 0xFFFF
        msg = {"slot": slot, "gen": self.gens[slot], "kind": kind, "units": units, "issued": 0,
               "launched": 0, "pending": False, "stopped": False, "final": False}
        self.msgs[(slot, msg["gen"])] = msg
        self.active.append(msg)

    def pump(self):
        env = self.env
        for msg in self.active:
            if msg["final"] or msg["pending"]:
                continue
            if msg["stopped"] or msg["issued"] == msg["units"]:
                msg["final"] = True
                env.push(env.final_q, env.rng.randint(0, 3),
                         {"slot": msg["slot"], "gen": msg["gen"], "count": msg["launched"]})
                continue
            msg["pending"] = True

            def take(index, gen, msg=msg):
                msg["pending"] = False
                msg["issued"] += 1
                msg["launched"] += 1
                kind = OWN_CHUNK if msg["kind"] == "read" else msg["kind"]
                # A READ_REQ's owner number carries the low bits of its chunk's generation
                number = msg["issued"]
                if kind == OWN_CHUNK:
                    number |= ((msg["gen"] << 4 | msg["issued"]) & 0xFFFF) << 8
                env.launch(index, gen, kind, 1, number, 0, (msg["slot"], msg["gen"]))
            env.tag_want["tx"].append(take)
        done = {(slot, gen) for slot, gen, _ in env.msg_done}
        self.active[:] = [m for m in self.active if (m["slot"], m["gen"]) not in done]

    def idle_slots(self):
        busy = {m["slot"] for m in self.active}
        writes = [slot for slot in range(2, 10) if slot not in busy]
        reads = [slot for slot in range(10, 16) if slot not in busy]
        served = [NUM_MSG + job for job in range(NUM_SERVED) if NUM_MSG + job not in busy]
        return writes, reads, served

    def start_some(self, limit, rate=0.03, most_active=8):
        """Now and then start a message on an idle slot, so that answers of one message interleave
        with others the way a fabric spreads them."""
        rng = self.env.rng
        if len(self.msgs) >= limit or len(self.active) >= most_active or rng.random() > rate:
            return
        writes, reads, served = self.idle_slots()
        kind, slots, most = rng.choice([(OWN_MSG, writes, 10), ("read", reads, 4),
                                        (OWN_SERVED, served, 6)])
        if slots:
            self.start(rng.choice(slots), kind, rng.randint(1, most))

    def check(self):
        env, model = self.env, self.env.model
        for (slot, gen), msg in self.msgs.items():
            rec = model.messages.get((slot, gen))
            assert rec is not None, f"message {slot}/{gen} never seen"
            dones = [d for d in env.msg_done if d[0] == slot and d[1] == gen]
            assert len(dones) == 1, f"message {slot}/{gen}: {len(dones)} completions"
            want = rec["first_err"] if rec["first_err"] is not None else ST_OK
            assert dones[0][2] == want, f"message {slot}/{gen} status {dones[0][2]}, model {want}"
            assert len(rec["statuses"]) == rec["launched"] == msg["launched"], \
                f"message {slot}/{gen} unit count"
            stops = env.msg_stop.count((slot, gen))
            assert stops <= 1, f"message {slot}/{gen}: {stops} stops"
            if rec["first_err"] is None:
                assert stops == 0, f"stop for clean message {slot}/{gen}"


async def drain_all(env):
    """Let queued stimulus and timers finish; freed entries are seen when their tags come back."""
    await env.run_until(lambda: not env.launch_q and not env.depart_q and not env.answer_q and
                        not env.fmt_pipe and
                        not env.final_q and not env.chunk_q, 20_000)
    await env.run(2000)


# FULL LOAD
FILL_CHUNK_SLOT = 30  # records that only the fill events use
FILL_FINAL_SLOT = 31


class FullLoad:
    """Keeps every issue source that the testbench drives busy on every cycle: an answer leaves
    the VC1 buffer each cycle the hold allows (stale ones on indices past NUM_TRACK fill the
    gaps), and a chunk completion and a final count are always offered. Their records never
    complete. Departures, cancels and pops come from the traffic of the test."""

    def __init__(self, env):
        self.env = env
        self.fill = itertools.count()
        self.on = False
        self.cycles = 0
        self.issued = 0
        self.boosted = 0

    def tick(self):
        env = self.env
        if not self.on:
            return
        if not env.answer_q or env.answer_q[0][0] - FMT_DELAY > env.cycle:
            env.answer(FMT_DELAY, NUM_TRACK + next(self.fill) % NUM_TRACK, 0, 0)
        if not env.chunk_q:
            env.push(env.chunk_q, 0, {"slot": FILL_CHUNK_SLOT, "gen": 1, "status": ST_OK})
        if not env.final_q:
            env.push(env.final_q, 0, {"slot": FILL_FINAL_SLOT, "gen": 1, "count": 0xFFFFFF})
        issue = env.dut.u_pipe.u_issue
        self.cycles += 1
        self.issued += int(issue.issue.value)
        self.boosted += int(issue.boost.value) & int(issue.pop_issue.value)

    async def step(self):
        self.tick()
        await self.env.step()

    def report(self):
        self.env.dut._log.info("full load: %d cycles, %d issued, %d pops boosted", self.cycles,
                               self.issued, self.boosted)
        assert self.issued >= 0.98 * self.cycles, "the issue stage was not kept busy"


async def drain_load(env, load):
    """Stop the fill events and wait until the last of them has been taken."""
    load.on = False
    await env.run_until(lambda: not env.chunk_q and not env.final_q, 100)


@cocotb.test()
async def timer_full_load(dut):
    """Eight packets, one launched every 12 cycles, whose copies are all lost, time out while
    every issue source is busy on every cycle. The wheel gets one issue slot in 16, which keeps
    up with eight live entries at this timeout, and a pop can wait BOOST_WAIT behind each of
    them. Every resend and timer failure comes within RESEND_BOUND plus that."""
    count = 8
    env = Env(dut, seed=30, fates=[("drop", 1)], slack=RESEND_BOUND + count * BOOST_WAIT)
    env.backpressure = 0.0
    load = FullLoad(env)
    await env.start()
    chans = [(vi, chan) for vi in range(8) for chan in range(4)]
    env.rng.shuffle(chans)
    launched = 0
    load.on = True
    while launched < count or env.model.live or env.launch_q or env.depart_q:
        if launched < count and env.cycle % 12 == 0:
            vi, chan = chans[launched]
            mbx = int(launched % 4 == 0)
            env.tag_want["pkt"].append(lambda index, gen, vi=vi, chan=chan, mbx=mbx: env.launch(
                index, gen, OWN_PKT, vi, chan, mbx, delay=1))
            launched += 1
        await load.step()
    await drain_load(env, load)
    load.report()
    await drain_all(env)
    await env.collect_all_tags()
    env.check_counters()
    dut._log.info("largest resend delay under full load: %d cycles", env.model.max_late)
    assert env.ctr.get(15, 0) >= count, "too few retransmissions to be a test"
    assert load.boosted > count, "no pop needed a boost"
    assert len(env.chan_done) == count


@cocotb.test()
async def served_and_reads(dut):
    """Served jobs at records NUM_MSG + job, reads whose READ_REQs count no unit, and writes."""
    env = Env(dut, seed=21, fates=[("ack", 20), ("nack_retry", 2), ("drop", 1), ("nack_prot", 1)])
    await env.start()
    runner = Messages(env)
    while len(runner.msgs) < 70 or runner.active:
        runner.start_some(70)
        runner.pump()
        assert env.cycle < 60_000, "watchdog: messages did not finish"
        await env.step()
    await drain_all(env)
    await env.collect_all_tags()
    env.check_counters()
    runner.check()
    kinds = {m["kind"] for m in runner.msgs.values()}
    assert kinds == {OWN_MSG, OWN_SERVED, "read"}, kinds
    served = [d for d in env.msg_done if d[0] >= NUM_MSG]
    assert len(served) >= 5, "too few served jobs completed"
    assert any(d[2] != ST_OK for d in env.msg_done), "no failed message"
    assert env.model.src_faults[0] > 0, "no resend met a source fault"


class AbortReads(Messages):
    """Reads whose READ_REQs fail in every way, with kh_rx closing each chunk on its abort.
    A read that fails on FAULT or on its timer has one chunk, because the model judges a stop
    that races a sibling's retry limit only to within the pop delay."""

    PLANS = [("mixed", 6), ("fault", 2), ("drop", 2)]
    ABORT_BOUND = 40  # cycles from a NACK PROT to its abort, with the abort port free

    def __init__(self, env):
        super().__init__(env)
        self.plans = self.PLANS
        self.prot_share = 0.5
        self.fate = {}  # (index, gen) -> fate of every copy of that READ_REQ
        self.prot_sent = {}  # (number, slot, gen) -> cycle of the NACK PROT
        self.closed = set()
        self.late = []
        env.on_abort = self.abort

    def chunk_answer(self, entry, attempt):
        env, rng = self.env, self.env.rng
        plan = self.msgs[entry.msg]["plan"]
        if plan == "mixed":
            plan = "prot" if rng.random() < self.prot_share else "ack"
        fate = self.fate.setdefault((entry.index, entry.gen), plan)
        delay = rng.randint(4, 40)
        key = (entry.chan & 0xFF, *entry.msg)
        if fate == "ack":
            env.answer(delay, entry.index, entry.gen, attempt)
            self.close(key, ST_OK, delay + rng.randint(12, 60))
        elif fate == "prot":
            env.answer(delay, entry.index, entry.gen, attempt, 1, NACK_PROT)
            self.prot_sent[key] = env.cycle + delay
        elif fate == "fault":
            env.answer(delay, entry.index, entry.gen, attempt, 1, NACK_FAULT)

    def start_read(self, slot):
        plan = weighted(self.env.rng, self.plans)
        self.start(slot, "read", 1 if plan in ("fault", "drop") else self.env.rng.randint(1, 4))
        self.active[-1]["plan"] = plan

    def close(self, key, status, delay):
        assert key not in self.closed, f"chunk {key} closed twice"
        self.closed.add(key)
        self.env.push(self.env.chunk_q, delay, {"slot": key[1], "gen": key[2], "status": status})

    def abort(self, abort):
        env = self.env
        key = (abort["index"], abort["msg_slot"], abort["msg_gen"])
        sent = self.prot_sent.pop(key, None)
        if sent is not None and not env.hold_abort:
            self.late.append(env.cycle - sent)
        self.close(key, abort["status"], env.rng.randint(1, 8))


async def abort_run(env, runner, count):
    while len(runner.msgs) < count or runner.active:
        start_reads(runner, count, 0.05)
        runner.pump()
        assert env.cycle < 80_000, "watchdog: reads did not finish"
        await env.step()


@cocotb.test()
async def chunk_abort(dut):
    """Each failed READ_REQ posts one abort with its chunk index, message and status, a NACK PROT
    within ABORT_BOUND cycles, and a held abort port stops neither answers nor the message stop."""
    env = Env(dut, seed=26, cfg={"drain": 400})
    await env.start()
    runner = AbortReads(env)
    await abort_run(env, runner, 40)
    await drain_all(env)
    statuses = {item[-1] for item in env.aborts}
    assert {ST_PROT, ST_FAULT, ST_TIMEOUT} <= statuses, f"abort statuses {statuses}"
    assert runner.late and max(runner.late) <= AbortReads.ABORT_BOUND, runner.late
    dut._log.info("aborts %d, NACK PROT to abort at most %d cycles", len(env.aborts),
                  max(runner.late))

    # Twenty PROT failures with the abort port held for 1,500 cycles, packetizer traffic beside
    runner.plans = [("mixed", 1)]
    runner.prot_share = 1.0
    state, idle, pump_pkts = start_packets(env, 10_000, 0.3, vis=range(16, 20))
    seen = 0
    env.hold_abort = True
    held_from = env.cycle
    aborts_before = len(env.aborts)
    chan_before = len(env.chan_done)
    stops_before = len(env.msg_stop)
    target = len(runner.msgs) + 20
    while env.cycle < held_from + 1500:
        start_reads(runner, target, 0.1)
        runner.pump()
        while seen < len(env.chan_done):
            idle.append(env.chan_done[seen][0])
            seen += 1
        pump_pkts()
        await env.step()
    assert len(env.aborts) == aborts_before, "an abort left while held"
    assert len(env.chan_done) > chan_before + 50, "answers stalled behind the held aborts"
    owed = [key for key, sent in runner.prot_sent.items() if sent < env.cycle - 100]
    assert len(owed) > 12, f"only {len(owed)} aborts owed at the end of the hold"
    # The message takes the error when the READ_REQ fails, not when its abort leaves
    missing = [key for key in owed if (key[1], key[2]) not in env.msg_stop[stops_before:]]
    assert not missing, f"no stop for {missing}"
    state["launched"] = 10_000
    env.hold_abort = False
    while runner.active:
        runner.pump()
        assert env.cycle < 80_000, "watchdog: held reads did not finish"
        await env.step()
    await drain_all(env)
    await env.collect_all_tags()
    env.check_counters()
    runner.check()
    assert len(env.aborts) - aborts_before >= 20


def start_reads(runner, limit, rate):
    """Now and then start a read of one to four chunks on any idle message slot."""
    rng = runner.env.rng
    if len(runner.msgs) >= limit or rng.random() > rate:
        return
    busy = {m["slot"] for m in runner.active}
    slots = [slot for slot in range(NUM_MSG) if slot not in busy]
    if slots:
        runner.start_read(rng.choice(slots))


@cocotb.test()
async def message_hold(dut):
    """kh_tx holds stop and done back for long stretches: answers keep flowing, nothing is lost."""
    env = Env(dut, seed=22, fates=[("ack", 20), ("nack_retry", 2), ("drop", 1), ("nack_prot", 2)])
    await env.start()
    runner = Messages(env)
    state, idle, pump_pkts = start_packets(env, 10_000, 0.3, vis=range(16, 20))
    seen = 0
    holds = [(300, 2800), (3500, 5500)]
    owed_peak = 0
    for begin, end in holds:
        while env.cycle < end:
            env.hold_msg = begin <= env.cycle
            if env.cycle == begin:
                chan_at_hold = len(env.chan_done)
                done_at_hold = len(env.msg_done)
            runner.start_some(80, rate=0.05, most_active=14)
            runner.pump()
            while seen < len(env.chan_done):
                idle.append(env.chan_done[seen][0])
                seen += 1
            pump_pkts()
            await env.step()
        owed_peak = max(owed_peak, sum(1 for m in runner.active if m["final"]))
        assert len(env.msg_done) == done_at_hold, "a done left while held"
        assert len(env.chan_done) > chan_at_hold + 20, "packetizer answers stalled by the hold"
    env.hold_msg = False
    while runner.active:
        runner.pump()
        assert env.cycle < 40_000, "watchdog: messages did not finish"
        await env.step()
    await drain_all(env)
    await env.collect_all_tags()
    env.check_counters()
    runner.check()
    dut._log.info("messages waiting on a held notice at the end of a hold: %d", owed_peak)
    assert owed_peak > 8, "the hold did not owe more notices than the output queue holds"


@cocotb.test()
async def resend_timing_light(dut):
    """Light load: every resend leaves within RESEND_BOUND cycles of its deadline."""
    env = Env(dut, seed=23, cfg={"timeout": 300, "backoff_base": 260, "backoff_max": 1},
              fates=[("drop", 3), ("nack_retry", 2), ("ack", 1)], slack=RESEND_BOUND)
    env.backpressure = 0.0
    await env.start()
    # The four channels of one VI keep at most four packets in flight
    await pkt_traffic(env, 32, mbx_share=0.25, vis=[0])
    env.check_counters()
    dut._log.info("largest resend delay at light load: %d cycles", env.model.max_late)
    assert env.ctr.get(15, 0) > 40, "too few retransmissions to be a test"
    assert env.model.max_late <= RESEND_BOUND


async def ack_burst(env, count, slot):
    """Launch count packets of one message, then ACK every first copy on consecutive cycles."""
    tags = []

    def take(index, gen):
        tags.append((index, gen))
        env.launch(index, gen, OWN_MSG, 1, len(tags), 0, (slot, 1), delay=1)

    for _ in range(count):
        env.tag_want["tx"].append(take)
    await env.run_until(lambda: len(tags) == count and not env.launch_q and not env.depart_q,
                        4 * count + 100)
    for k, (index, gen) in enumerate(tags):
        env.answer(5 + k, index, gen, 0)
    env.push(env.final_q, 2, {"slot": slot, "gen": 1, "count": count})
    return tags


def check_message(env, slot, count):
    rec = env.model.messages[(slot, 1)]
    dones = [d for d in env.msg_done if d[:2] == (slot, 1)]
    assert dones == [(slot, 1, ST_OK)], dones
    assert rec["statuses"] == [ST_OK] * count, rec["statuses"]


@cocotb.test()
async def same_message_ack_burst(dut):
    """Twenty ACKs of one message on consecutive cycles, as a receiver's bunched B responses give."""
    env = Env(dut, seed=24, fates=[("ack", 1)])
    env.backpressure = 0.0
    await env.start()
    env.on_depart = lambda *args: None
    await ack_burst(env, 20, 2)
    await env.run(200)
    assert env.ctr.get(12, 0) == 20, f"{env.ctr.get(12, 0)} of 20 ACKs matched"
    await env.collect_all_tags()
    env.check_counters()
    check_message(env, 2, 20)


@cocotb.test()
async def same_message_ack_flood(dut):
    """A hundred ACKs of one message on consecutive cycles: every one is taken in turn, none
    waits for a timeout and the hold is never needed."""
    env = Env(dut, seed=25, fates=[("ack", 1)])
    env.backpressure = 0.2
    env.cancel_share = 0.0
    await env.start()
    count = 100
    env.on_depart = lambda *args: None
    await ack_burst(env, count, 3)
    await env.run_until(lambda: (3, 1) in {d[:2] for d in env.msg_done}, 6000)
    await drain_all(env)
    await env.collect_all_tags()
    env.check_counters()
    check_message(env, 3, count)
    assert env.ctr.get(12, 0) == count and env.ctr.get(14, 0) == 0, env.ctr
    assert env.ctr.get(15, 0) == 0 and env.ctr.get(16, 0) == 0, env.ctr
    assert env.hold_cycles == 0, f"VC1 held for {env.hold_cycles} cycles"


async def one_message_stream(env, count, slot, round_trip):
    """kh_tx launches count packets of one message on consecutive cycles and every first copy
    is ACKed round_trip cycles after its launch, so the answers arrive back to back."""
    tags = []

    def take(index, gen):
        tags.append((index, gen))
        env.launch(index, gen, OWN_MSG, 1, len(tags), 0, (slot, 1), delay=1)
        env.answer(round_trip, index, gen, 0)

    env.on_depart = lambda *args: None
    while len(tags) < count:
        if not env.tag_want["tx"]:
            env.tag_want["tx"].append(take)
        await env.step()
    env.push(env.final_q, 2, {"slot": slot, "gen": 1, "count": count})
    return tags


@cocotb.test()
async def same_message_answers_200(dut):
    """Two hundred ACKs of one message on consecutive cycles while its packets keep launching:
    all matched in turn, no hold, no timeout and no retransmission."""
    env = Env(dut, seed=27, fates=[("ack", 1)])
    env.backpressure = 0.0
    env.cancel_share = 0.0
    await env.start()
    count = 200
    await one_message_stream(env, count, 4, 30)
    await env.run_until(lambda: (4, 1) in {d[:2] for d in env.msg_done}, 1000)
    await drain_all(env)
    await env.collect_all_tags()
    env.check_counters()
    check_message(env, 4, count)
    log = env.answer_log
    gaps = [b - a for a, b in zip(log, log[1:])]
    dut._log.info("200 ACKs of one message over %d cycles", log[-1] - log[0] + 1)
    assert len(log) == count and max(gaps) == 1, f"answers not back to back: {max(gaps)}"
    assert env.ctr.get(12, 0) == count and env.ctr.get(14, 0) == 0, env.ctr
    assert env.ctr.get(15, 0) == 0 and env.ctr.get(16, 0) == 0, env.ctr
    assert env.hold_cycles == 0, f"VC1 held for {env.hold_cycles} cycles"


@cocotb.test()
async def answer_mix_full_rate(dut):
    """Answers at one per cycle mixing packetizer entries and eight messages, with ACKs, NACK
    STALE, NACK PROT and a few duplicates, and the tag offers taken on both ports every cycle.
    No answer is dropped and nothing is retransmitted."""
    env = Env(dut, seed=28)
    env.backpressure = 0.0
    env.cancel_share = 0.0
    env.fmt_stall = 0.05
    await env.start()
    rng = env.rng
    msgs = {slot: {"count": 0, "closed": False} for slot in range(2, 10)}
    chan_next = itertools.count()
    answer_at = [env.cycle + 40]

    def answer(index, gen, nack, code):
        # One answer per cycle in launch order, so answers of all sources interleave
        answer_at[0] = max(answer_at[0] + 1, env.cycle + 30)
        env.answer(answer_at[0] - env.cycle, index, gen, 0, nack, code)
        if rng.random() < 0.03:
            env.answer(answer_at[0] - env.cycle + rng.randint(1, 3), index, gen, 0)

    def fate():
        return weighted(rng, [((0, 0), 90), ((1, NACK_STALE), 5), ((1, NACK_PROT), 5)])

    def take_pkt(index, gen):
        key = next(chan_next)
        vi, chan = 16 + key % 16, (key // 16) % 4
        env.chan_owner.pop((vi, chan), None)
        env.launch(index, gen, OWN_PKT, vi, chan, 0, delay=1)
        answer(index, gen, *fate())

    def take_tx(index, gen):
        open_slots = [slot for slot, m in msgs.items() if not m["closed"]]
        slot = rng.choice(open_slots)
        msgs[slot]["count"] += 1
        env.launch(index, gen, OWN_MSG, 1, msgs[slot]["count"], 0, (slot, 1), delay=1)
        answer(index, gen, *fate())

    env.on_depart = lambda *args: None
    env.model.check = lambda cond, text: None if cond else env.errors_seen.append(text)
    env.errors_seen = []
    start = env.cycle
    while env.cycle - start < 1500:
        if not env.tag_want["pkt"]:
            env.tag_want["pkt"].append(take_pkt)
        if not env.tag_want["tx"]:
            env.tag_want["tx"].append(take_tx)
        await env.step()
    # A tag request still pending would launch into a closed message
    env.tag_want["pkt"].clear()
    env.tag_want["tx"].clear()
    for slot, msg in msgs.items():
        msg["closed"] = True
        env.push(env.final_q, 2, {"slot": slot, "gen": 1, "count": msg["count"]})
    await drain_all(env)
    await env.collect_all_tags()
    errors = [e for e in env.errors_seen if "channel" not in e and "idle" not in e]
    assert not errors, "\n".join(errors[:20])
    env.model.errors = []
    env.check_counters()
    gaps = [b - a for a, b in zip(env.answer_log, env.answer_log[1:])]
    busy = sum(1 for gap in gaps if gap == 1) / len(gaps)
    dut._log.info("%d answers, %.2f of them on consecutive cycles, VC1 held %d cycles",
                  len(env.answer_log), busy, env.hold_cycles)
    assert busy > 0.9, f"answers arrived on consecutive cycles only {busy:.2f} of the time"
    assert env.ctr.get(15, 0) == 0 and env.ctr.get(16, 0) == 0, env.ctr
    for slot in msgs:
        dones = [d for d in env.msg_done if d[:2] == (slot, 1)]
        rec = env.model.messages[(slot, 1)]
        want = rec["first_err"] if rec["first_err"] is not None else ST_OK
        assert dones == [(slot, 1, want)], (slot, dones, want)


@cocotb.test()
async def vc1_hold_no_wait(dut):
    """Try to make answer processing wait on an output: resend, stop, done and abort readies
    held low, resends pending at the cap, chunk completions arriving, and duplicate ACK
    bursts of one entry that fill the answer queue. The hold comes and goes in a bounded time,
    no answer is dropped and every answer is processed while the outputs stay blocked."""
    env = Env(dut, seed=29, fates=[("ack", 6), ("drop", 4)], cfg={"timeout": 500}, slack=5000)
    env.cancel_share = 0.0
    env.fmt_stall = 0.3
    await env.start()
    rng = env.rng
    runner = Messages(env)
    state, idle, pump_pkts = start_packets(env, 10_000, 0.0, vis=range(16, 24))
    seen = 0
    blocked_from = 600
    blocked_to = 2600
    answers_at_block = None

    def flood():
        # Copies of a delivered ACK on consecutive cycles, so the queue backs up on one entry.
        # The average stays below one copy in four cycles, so no real answer waits long enough
        # for its entry to time out.
        if env.acks_driven and rng.random() < 0.004:
            index, gen, attempt = rng.choice(env.acks_driven)
            for k in range(40):
                env.answer(5 + k, index, gen, attempt)

    while env.cycle < blocked_to + 200:
        blocked = blocked_from <= env.cycle < blocked_to
        env.hold_msg = blocked
        env.hold_abort = blocked
        env.hold_resend = blocked
        if env.cycle == blocked_from:
            answers_at_block = env.answers_sent
            matched_at_block = env.ctr.get(12, 0) + env.ctr.get(13, 0) + env.ctr.get(14, 0)
        if env.cycle < blocked_to:
            runner.start_some(60, rate=0.05, most_active=8)
            flood()
        runner.pump()
        while seen < len(env.chan_done):
            idle.append(env.chan_done[seen][0])
            seen += 1
        if env.cycle < blocked_to:
            pump_pkts()
        if blocked and env.cycle == blocked_to - 1:
            sent = env.answers_sent - answers_at_block
            matched = env.ctr.get(12, 0) + env.ctr.get(13, 0) + env.ctr.get(14, 0) - \
                matched_at_block
            dut._log.info("outputs blocked: %d answers driven, %d processed, VC1 held %d "
                          "cycles, longest hold %d", sent, matched, env.hold_cycles,
                          env.longest_hold)
            assert sent > 200 and matched >= sent - 40, (sent, matched)
        await env.step()
    state["launched"] = 10_000
    while runner.active:
        runner.pump()
        assert env.cycle < 60_000, "watchdog: messages did not finish"
        await env.step()
    await drain_all(env)
    await env.collect_all_tags()
    env.check_counters()
    runner.check()
    assert env.hold_cycles > 20, f"the queue never needed the hold ({env.hold_cycles} cycles)"
    assert env.longest_hold <= 24, f"VC1 held for {env.longest_hold} cycles in a row"

