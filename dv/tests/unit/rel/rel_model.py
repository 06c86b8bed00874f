"""Field packing and a reference model of the reliability tracker, written from the rules."""

import random

# kh_pkg codes
NACK_PROT, NACK_FAULT, NACK_FULL, NACK_BUSY, NACK_STALE = 1, 2, 3, 4, 5
ST_OK, ST_PROT, ST_FAULT, ST_SRC_FAULT, ST_TIMEOUT, ST_FULL, ST_BUSY, ST_ECC = 0, 1, 2, 3, 4, 5, 6, 9
CH_ACKED, CH_NACKED, CH_TIMEOUT = 2, 3, 4
OWN_PKT, OWN_MSG, OWN_SERVED, OWN_CHUNK = 0, 1, 2, 3
CTR_ACK_RX, CTR_NACK_RX, CTR_STALE_ANSWER = 12, 13, 14
CTR_RETRANSMIT, CTR_TIMEOUT, CTR_RETRY_EXHAUSTED, CTR_STALE_INCARNATION = 15, 16, 17, 38
CTR_ANSWER_DROPPED = 40
NUM_COUNTERS = 41
NACK_STATUS = {NACK_FAULT: ST_FAULT, NACK_FULL: ST_FULL, NACK_BUSY: ST_BUSY}


def pack(fields, values):
    """Pack a struct given as [(name, width)] from the most significant field down."""
    out = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        out = (out << width) | value
    return out


def unpack(fields, word):
    out = {}
    for name, width in reversed(fields):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


TAG = [("attempt", 4), ("gen", 16), ("index", 12)]
OWNER = [("kind", 2), ("slot", 8), ("number", 24)]
LAUNCH = [("tag", 32), ("first", 1), ("path", 4), ("owner", 34), ("msg_gen", 16), ("mbx", 1),
          ("vi", 8), ("time_stamp", 32)]
OFFER = [("index", 12), ("gen", 16)]
ANSWER = [("nack", 1), ("code", 8), ("tag", 32), ("inc", 16), ("path", 4), ("src_node", 16)]
RESEND = [("owner", 34), ("tag", 32), ("avoid_path", 4), ("first_time", 32)]
CHAN_DONE = [("vi", 8), ("chan", 2), ("state", 3), ("code", 8)]
DEPART = [("tag", 32), ("expired", 1), ("time_stamp", 32)]
PATH_RPT = [("timeout", 1), ("path", 4)]
FINAL = [("slot", 8), ("gen", 16), ("count", 24)]
MSG_REF = [("slot", 8), ("gen", 16), ("dead", 1)]
MSG_DONE = [("slot", 8), ("gen", 16), ("status", 8)]
CHUNK_ABORT = [("index", 8), ("gen", 16), ("msg_slot", 8), ("msg_gen", 16), ("status", 8)]
TEARDOWN = [("ecc", 1), ("valid", 1), ("vi", 8)]
ECC_RPT = [("corrected", 3), ("uncorrected", 3), ("ram", 8), ("index", 16), ("disable_vi", 1)]
ECC_RAM_REL_TRACK, ECC_RAM_REL_DEPART, ECC_RAM_REL_MSG, ECC_RAM_REL_VI = 0x10, 0x11, 0x14, 0x15
ECC_RAM_REL_FREE, ECC_RAM_REL_NEXT, ECC_RAM_REL_PATH = 0x12, 0x13, 0x16
ECC_RAM_REL_PARK = 0x17
LOG = [("kind", 8), ("vi", 8), ("node", 16), ("tag", 32), ("code", 8)]
CFG = [("node_id", 16), ("incarnation", 16), ("timeout", 24), ("backoff_base", 24),
       ("backoff_max", 4), ("retry_limit", 4), ("lifetime", 32), ("fabric_lat", 24),
       ("rx_hold", 24), ("read_timeout", 32), ("path_fail_cnt", 8), ("path_holddown", 24),
       ("path_enable", 16), ("drain", 24), ("lifetime_written", 1)]


def tag_word(index, gen, attempt):
    return pack(TAG, {"index": index, "gen": gen, "attempt": attempt})


class Entry:
    """One tracked packet as the rules describe it."""

    def __init__(self, index, gen, kind, vi, chan, mbx, msg, launch_time, path):
        self.index, self.gen = index, gen
        self.kind, self.vi, self.chan, self.mbx, self.msg = kind, vi, chan, mbx, msg
        self.state = "WAIT"
        self.attempt = 0
        self.nacks = 0
        self.departed = False
        self.first_time = None
        self.last_depart = None
        self.resent = False
        self.ack_seen = False
        self.answered = False  # the newest copy that left has an answer with its attempt
        self.older = None  # newest departure among older copies unanswered when superseded
        self.older_seen = False  # some copy was unanswered when the next one left
        self.held_nack = None  # NACK code of the resend that came before its departure
        self.unsent = 0  # attempts since the newest copy left that never left
        self.draining = False
        self.finish_answer = False  # an answer decided the outcome
        self.backoff_deadline = None
        self.backoff_status = None
        self.expect = None  # (status, earliest completion time)
        self.path = path
        self.launch_time = launch_time
        self.fenced = False
        self.ecc_end = None  # fenced and failed with ECC: freed no earlier than this
        self.ownerless = False  # static word and owner copy both lost: fenced, any generation
        self.lost = None  # "static" or "dynamic": a tracking word of the entry cannot be read
        self.ecc_wait = False  # failed with ECC, waits for its resend to leave
        self.quiet = False  # a cancelled READ_REQ: its failure is not its message's error
        self.path_lost = False  # the path word cannot be read, so the resend avoids any path
        self.done = False
        self.done_time = None
        self.status = None


class RelModel:
    """Reference model fed with every input and output of the unit at the cycle it happens."""

    def __init__(self, cfg, num_track, inc):
        self.cfg = cfg
        self.num_track = num_track
        self.inc = inc
        self.live = {}  # index -> Entry
        self.gen_next = {}  # index -> generation expected at the next offer
        self.lost_indices = set()  # freed ownerless, never offered again until reset
        self.ctr = {k: 0 for k in (CTR_ACK_RX, CTR_NACK_RX, CTR_STALE_ANSWER, CTR_RETRANSMIT,
                                   CTR_TIMEOUT, CTR_RETRY_EXHAUSTED, CTR_STALE_INCARNATION,
                                   CTR_ANSWER_DROPPED)}
        self.completions = []
        self.errors = []
        self.messages = {}  # (slot, gen) -> dict
        self.max_late = 0
        self.aborts = []  # (index, chunk gen, msg slot, msg gen, status) owed by failed READ_REQs
        self.path_rpt_missing = 0  # timeouts whose path could not be read
        self.src_faults = [0, 0]  # source fault cancels backed off, and failed with SRC_FAULT

    def check(self, cond, text):
        if not cond:
            self.errors.append(text)

    @staticmethod
    def newest_attempt(entry):
        """Attempt of the newest copy that has left."""
        return entry.attempt - int(entry.state == "RESEND") - entry.unsent

    def last_try(self, entry):
        limit = self.cfg["retry_limit"] or 1
        return entry.attempt + 1 >= limit

    def stopped(self, entry, at=None):
        """The entry's message has its first error, or had it by time at."""
        if entry.msg is None:
            return False
        rec = self.messages.get(entry.msg)
        if rec is None or rec["first_err"] is None:
            return False
        return at is None or rec.get("stop_at", at) <= at

    # Inputs
    def offer(self, index, gen):
        self.check(index not in self.live, f"offered live index {index}")
        self.check(index not in self.lost_indices, f"offered ownerless index {index}")
        want = self.gen_next.get(index, 0)
        self.check(gen == want, f"index {index} offered with gen {gen}, expected {want}")

    def launch_first(self, entry):
        self.check(entry.index not in self.live, f"allocation of live index {entry.index}")
        self.live[entry.index] = entry
        if entry.msg is not None:
            rec = self.messages.setdefault(entry.msg, self.new_msg())
            # A READ_REQ only records an error, its chunk counts through the chunk completion
            if entry.kind in (OWN_MSG, OWN_SERVED):
                rec["launched"] += 1

    @staticmethod
    def new_msg():
        return {"launched": 0, "statuses": [], "first_err": None, "final": None, "done": [],
                "stops": 0}

    def track_lost(self, index, word="static"):
        """A tracking word of a live entry is uncorrectable from now on."""
        self.live[index].lost = word

    def msg_lost(self, key, dead=False):
        """The record of an open message is uncorrectable from now on, and with dead set its
        generation copy too, so that nothing more of the message is counted or posted."""
        self.messages[key]["lost"] = True
        self.messages[key]["dead"] = dead

    def ownerless(self, index):
        """The static word and the owner copy of a live entry are both uncorrectable."""
        entry = self.live[index]
        entry.lost = "static"
        entry.ownerless = True
        entry.fenced = True

    def lost_read(self, entry, time, answer=False):
        """An event reads an entry whose tracking word is lost: the packet fails with ECC and
        drains from now, because the time its last copy left is unknown, also when it was
        already waiting out a drain. An answer that finds a
        known resend not yet left makes the entry wait for that copy instead."""
        draining = entry.expect is not None and entry.draining and \
            entry.expect[0] not in ("fenced", ST_ECC)
        if entry.fenced:
            # A fenced entry drains as an ECC failure too, with nothing for its message
            if not entry.lost or entry.ecc_end is not None or entry.ecc_wait:
                return False
            if answer and entry.lost == "static" and entry.state == "RESEND":
                entry.ecc_wait = True
            else:
                entry.ecc_end = time + self.cfg["drain"]
                entry.expect = ("fenced", entry.ecc_end)
                entry.draining = True
                entry.state = "FIN"
            return True
        if not entry.lost or (entry.expect is not None and not draining) or entry.ecc_wait:
            return False
        if answer and entry.lost == "static" and entry.state == "RESEND":
            entry.ecc_wait = True
        else:
            entry.expect = (ST_ECC, time + self.cfg["drain"])
            entry.draining = True
            entry.state = "FIN"
        if entry.msg is not None:
            rec = self.messages[entry.msg]
            if rec["first_err"] is None and not self.msg_complete(rec):
                rec["first_err"] = ST_ECC
                rec["stop_time"] = rec["stop_at"] = time
        return True

    def msg_status(self, key):
        """Status of a message's done: ECC once its record was lost."""
        rec = self.messages[key]
        if rec.get("lost"):
            return ST_ECC
        return rec["first_err"] if rec["first_err"] is not None else ST_OK

    def depart(self, index, gen, attempt, time, expired):
        entry = self.live.get(index)
        if attempt > 0 and entry is not None and self.lost_read(entry, time):
            return
        if entry is None or entry.gen != gen:
            return
        if attempt > 0 and not expired and entry.ecc_end is not None:
            entry.ecc_end = max(entry.ecc_end, time + self.cfg["drain"])
            entry.expect = ("fenced", entry.ecc_end)
            return
        if (attempt > 0 and not expired and entry.expect is not None and
                entry.expect[0] == ST_ECC and entry.draining):
            # A copy that leaves during an ECC drain moves its end
            entry.expect = (ST_ECC, max(entry.expect[1], time + self.cfg["drain"]))
            return
        if entry.ecc_wait and entry.state == "RESEND" and attempt == entry.attempt:
            if expired:
                entry.unsent += 1
            else:
                self.newer_copy(entry, time)
            self.finish(entry, ST_ECC, time, fenced=entry.fenced)
            return
        if attempt == 0:
            entry.departed = True
            entry.first_time = time
            entry.last_depart = time
            return
        if entry.state != "RESEND" or attempt != entry.attempt:
            return
        if entry.fenced:
            if expired:
                entry.unsent += 1
            else:
                self.newer_copy(entry, time)
                if entry.held_nack is not None:
                    entry.answered = True
            entry.held_nack = None
            self.finish(entry, None, time, fenced=True)
            return
        if expired:
            # An ACK remembered in RESEND stands, as for a cancel
            entry.unsent += 1
            self.finish(entry, ST_OK if entry.ack_seen else ST_TIMEOUT, time)
            return
        self.newer_copy(entry, time)
        held, entry.held_nack = entry.held_nack, None
        if entry.ack_seen:
            self.finish(entry, ST_OK, time)
        elif held is not None:
            entry.state = "WAIT"
            self.apply_nack(entry, held, time)
        else:
            entry.state = "WAIT"

    @staticmethod
    def newer_copy(entry, time):
        """A later copy leaves: the copy before becomes an older one, unanswered unless its
        own attempt was answered."""
        if not entry.answered:
            entry.older = entry.last_depart
            entry.older_seen = True
        entry.answered = False
        entry.unsent = 0
        entry.resent = True
        entry.last_depart = time

    def cancel(self, index, gen, attempt, time, page_fault=False):
        entry = self.live.get(index)
        if entry is not None and self.lost_read(entry, time):
            return
        if entry is None or entry.gen != gen or entry.state != "RESEND" or attempt != entry.attempt:
            return
        entry.unsent += 1
        entry.held_nack = None
        if entry.ecc_wait or entry.fenced:
            self.finish(entry, ST_ECC, time, fenced=entry.fenced)
            return
        if page_fault and not entry.ack_seen:
            # An attempt without a copy, sent again after the backoff of a NACK FAULT
            failed = self.stopped(entry) or self.last_try(entry)
            self.src_faults[failed] += 1
            if failed:
                if not self.stopped(entry):
                    self.ctr[CTR_RETRY_EXHAUSTED] += 1
                self.finish(entry, ST_SRC_FAULT, time)
            else:
                self.back_off(entry, ST_SRC_FAULT, time)
            return
        # kh_tx cancels a READ_REQ only once its message has stopped or ended or its chunk has
        # closed, so its TIMEOUT gives the message no error
        entry.quiet = entry.kind == OWN_CHUNK and not entry.ack_seen
        self.finish(entry, ST_OK if entry.ack_seen else ST_TIMEOUT, time)

    def answer(self, index, gen, attempt, nack, code, inc, time):
        if inc != self.inc:
            self.ctr[CTR_STALE_INCARNATION] += 1
            return
        entry = self.live.get(index)
        if entry is not None and (self.lost_read(entry, time, answer=True) or entry.ecc_wait):
            self.ctr[CTR_STALE_ANSWER] += 1
            return
        if entry is None or entry.gen != gen:
            self.ctr[CTR_STALE_ANSWER] += 1
            return
        newest = attempt == self.newest_attempt(entry)
        if entry.fenced:
            self.fenced_answer(entry, attempt, nack, newest, time)
            return
        if entry.expect is not None:
            # An ACK while the completion waits out DRAIN turns a pending failure into OK
            if entry.draining and not nack and entry.expect[0] not in (ST_OK, ST_ECC):
                self.ctr[CTR_ACK_RX] += 1
                entry.expect = (ST_OK, entry.expect[1])
            else:
                self.ctr[CTR_STALE_ANSWER] += 1
            # An answer of the newest copy leaves only the older copies to wait for
            if entry.draining and newest and not entry.answered and entry.expect[0] != ST_ECC:
                entry.answered = True
                end = self.drain_end(entry)
                entry.expect = (entry.expect[0], min(time if end is None else end, entry.expect[1]))
            return
        if newest:
            entry.answered = True
        if not nack:
            self.ctr[CTR_ACK_RX] += 1
            if entry.state == "RESEND":
                entry.ack_seen = True
            else:
                self.finish(entry, ST_OK, time, answer=True)
            return
        if entry.state == "RESEND" and attempt == entry.attempt:
            # The resend's NACK came before its departure, which then applies it
            self.ctr[CTR_NACK_RX] += 1
            entry.held_nack = code
            return
        if attempt != entry.attempt or entry.state != "WAIT":
            self.ctr[CTR_STALE_ANSWER] += 1
            return
        self.ctr[CTR_NACK_RX] += 1
        self.apply_nack(entry, code, time, answer=True)

    def fenced_answer(self, entry, attempt, nack, newest, time):
        """Every answer to a fenced entry is stale, but an answer of its newest copy still
        counts for the drain, and one that ends the packet frees it quietly."""
        self.ctr[CTR_STALE_ANSWER] += 1
        if entry.expect is not None:
            if entry.draining and newest and not entry.answered and entry.ecc_end is None:
                entry.answered = True
                end = self.drain_end(entry)
                entry.expect = ("fenced", min(time if end is None else end, entry.expect[1]))
            return
        if entry.state == "RESEND":
            if attempt == entry.attempt:
                if nack:
                    entry.held_nack = 1
            elif newest:
                entry.answered = True
            return
        if not nack:
            entry.answered = entry.answered or newest
            self.finish(entry, None, time, fenced=True)
        elif entry.state == "WAIT" and attempt == entry.attempt:
            entry.answered = True
            self.finish(entry, None, time, fenced=True)

    def apply_nack(self, entry, code, time, answer=False):
        """A NACK of the latest copy, in WAIT, applied by the answer or by the departure that
        held it."""
        entry.answered = True
        if code == NACK_STALE:
            self.finish(entry, ST_OK, time, answer=answer)
        elif code in NACK_STATUS:
            status = NACK_STATUS[code]
            if self.stopped(entry) or self.last_try(entry):
                if not self.stopped(entry):
                    self.ctr[CTR_RETRY_EXHAUSTED] += 1
                self.finish(entry, status, time, answer=answer)
            else:
                self.back_off(entry, status, time)
        else:
            self.finish(entry, ST_PROT, time, answer=answer)

    def back_off(self, entry, status, time):
        shift = min(entry.nacks, self.cfg["backoff_max"])
        entry.backoff_deadline = time + (self.cfg["backoff_base"] << shift)
        entry.backoff_status = status
        entry.nacks += 1
        entry.state = "BACKOFF"

    def teardown(self, vi):
        for entry in self.live.values():
            if entry.vi == vi:
                entry.fenced = True

    def open_entries(self, vi=None):
        """Live entries whose outcome is not yet decided, of one VI or of all."""
        return [e for e in self.live.values() if e.expect is None and (vi is None or e.vi == vi)]

    def final_status(self, entry, status):
        """A resent mailbox packet that fails reports TIMEOUT, whatever ended it, once one of
        its copies was unanswered when the next one left."""
        if entry.mbx and entry.resent and entry.older_seen and status not in (ST_OK, ST_ECC):
            return ST_TIMEOUT
        return status

    def drain_end(self, entry):
        """Earliest completion: DRAIN after the newest copy unless it was answered, and after
        the newest older copy that was unanswered when the next one left."""
        ends = []
        if not entry.answered and entry.last_depart is not None:
            ends.append(entry.last_depart + self.cfg["drain"])
        if entry.older is not None:
            ends.append(entry.older + self.cfg["drain"])
        return max(ends) if ends else None

    def finish(self, entry, status, time, fenced=False, answer=False):
        if fenced:
            # No completion and no message effect, but the drain rule holds as for any entry
            end = self.drain_end(entry)
            entry.draining = end is not None and end > time
            entry.expect = ("fenced", end if entry.draining else time)
            entry.state = "FIN"
            return
        status = self.final_status(entry, status)
        entry.finish_answer = answer
        earliest = time
        end = self.drain_end(entry)
        if end is not None and end > time:
            earliest = end
            entry.draining = True
        entry.expect = (status, earliest)
        entry.state = "FIN"
        # A failure stops the message when it is decided, even if it waits out DRAIN. A READ_REQ
        # can fail after its chunk closed and its message completed. Its record then ignores it,
        # and only an answer counts as stale.
        if entry.msg is not None and status != ST_OK and not entry.quiet:
            rec = self.messages[entry.msg]
            if self.msg_complete(rec):
                if answer:
                    self.ctr[CTR_STALE_ANSWER] += 1
            elif rec["first_err"] is None:
                rec["first_err"] = status
                rec["stop_time"] = rec["stop_at"] = time

    @staticmethod
    def msg_complete(rec):
        return rec["final"] is not None and len(rec["statuses"]) >= rec["final"]

    # Outputs
    def resend(self, index, gen, attempt, avoid_path, time, slack):
        entry = self.live.get(index)
        self.check(entry is not None and entry.gen == gen, f"resend of dead tag {index}/{gen}")
        if entry is None:
            return None
        self.check(not entry.fenced, f"resend of fenced entry {index}")
        if self.stopped(entry):
            stop_time = self.messages[entry.msg].get("stop_time", time)
            self.check(time < stop_time + 10, f"resend of stopped message entry {index}")
        self.check(attempt == entry.attempt + 1, f"resend attempt {attempt} for {index}")
        self.check(entry.path_lost or avoid_path == entry.path,
                   f"resend avoid path {avoid_path} != {entry.path}")
        # After a NACK the copy has its answer. After a source fault the newest copy that left
        # keeps its own answered bit.
        entry.answered = entry.state == "BACKOFF" and entry.answered
        if entry.state == "WAIT":
            self.check(entry.departed, f"resend of {index} before its copy left")
            deadline = entry.last_depart + self.cfg["timeout"]
            self.ctr[CTR_TIMEOUT] += 1
            self.path_rpt_missing += int(entry.path_lost)
        elif entry.state == "BACKOFF":
            deadline = entry.backoff_deadline
        else:
            self.check(False, f"resend of {index} in state {entry.state}")
            return entry
        self.check(time >= deadline, f"resend of {index} at {time}, before deadline {deadline}")
        self.max_late = max(self.max_late, time - deadline)
        if slack is not None:
            self.check(time <= deadline + slack, f"resend of {index} at {time}, late for {deadline}")
        self.ctr[CTR_RETRANSMIT] += 1
        entry.attempt = attempt
        entry.state = "RESEND"
        entry.ack_seen = False
        entry.path_lost = False
        return entry

    def complete(self, index, status, time, slack):
        """A completion seen at the ports: chan_done, or the entry freed for a message packet."""
        entry = self.live.get(index)
        self.check(entry is not None, f"completion for free index {index}")
        if entry is None:
            return None
        decided = time  # when the tracker settled the outcome, as near as the rules tell
        if entry.fenced:
            # A fenced entry is freed with no completion, and no earlier than its drain
            self.check(status is None, f"completion output for fenced entry {index}")
            self.check(entry.state != "RESEND", f"fenced entry {index} freed with a resend out")
            self.check(entry.departed or entry.resent,
                       f"fenced entry {index} freed before its first copy left")
            end = self.drain_end(entry)
            if entry.expect is not None:
                end = max(end or 0, entry.expect[1])
            self.check(end is None or time >= end,
                       f"fenced entry {index} freed at {time} before its drain end {end}")
        elif entry.expect is not None:
            want, earliest = entry.expect
            if want == "fenced":
                self.check(status is None, f"completion output for fenced entry {index}")
            else:
                self.check(status is None or status == want,
                           f"index {index} finished {status}, expected {want}")
                self.check(time >= earliest, f"index {index} finished at {time} before {earliest}")
                status = want
                decided = earliest
        else:
            # Timer-driven failure
            if entry.state == "WAIT":
                deadline = entry.last_depart + self.cfg["timeout"] if entry.departed else None
                self.check(deadline is not None and time >= deadline,
                           f"timeout of {index} at {time} before {deadline}")
                self.check(self.last_try(entry) or self.stopped(entry),
                           f"index {index} failed with retries left")
                # The tracker judges the stop when the timer fires, and this completion is seen
                # later, after other events of the message may have stopped it
                if not self.stopped(entry, deadline):
                    self.ctr[CTR_RETRY_EXHAUSTED] += 1
                self.ctr[CTR_TIMEOUT] += 1
                want = ST_TIMEOUT
                if deadline is not None:
                    # The last copy is unanswered, so the failure waits out DRAIN after it
                    deadline = max(deadline, self.drain_end(entry))
                    self.check(time >= deadline, f"failure of {index} at {time} before DRAIN")
                    decided = min(time, deadline)
                if deadline is not None and slack is not None:
                    self.check(time <= deadline + slack, f"timeout of {index} late")
                self.check(status is None or status == want, f"index {index} status {status}")
                status = want
            elif entry.state == "BACKOFF":
                self.check(self.stopped(entry), f"index {index} failed in backoff")
                want = self.final_status(entry, entry.backoff_status)
                self.check(status is None or status == want, f"index {index} status {status}")
                end = self.drain_end(entry)
                self.check(end is None or time >= end, f"failure of {index} at {time} before DRAIN")
                status = want
                decided = min(time, max(entry.backoff_deadline, end or 0))
            else:
                self.check(False, f"unexpected completion of {index} in {entry.state}")
        del self.live[index]
        # An ownerless index has no generation left to offer, so it stays out of the free list
        if entry.ownerless:
            self.lost_indices.add(index)
        else:
            self.gen_next[index] = (entry.gen + 1) & 0xFFFF
        entry.done = True
        entry.done_time = time
        entry.status = status
        if not entry.fenced:
            self.completions.append(entry)
            if entry.kind == OWN_CHUNK and status != ST_OK:
                self.aborts.append((entry.chan & 0xFF, entry.chan >> 8, entry.msg[0], entry.msg[1], status))
            if entry.msg is not None and self.messages[entry.msg].get("dead"):
                # Only an answer that completes the packet at once finds the dead record as a
                # stale answer. The end of a drain is a timer pop.
                if entry.expect is not None and not entry.draining and entry.finish_answer:
                    self.ctr[CTR_STALE_ANSWER] += 1
            elif entry.msg is not None:
                rec = self.messages[entry.msg]
                if entry.kind in (OWN_MSG, OWN_SERVED):
                    rec["statuses"].append(status)
                if status != ST_OK and rec["first_err"] is None and not entry.quiet:
                    rec["first_err"] = status
                    rec["stop_time"] = time
                    rec["stop_at"] = decided
        return entry


def weighted(rng: random.Random, table):
    total = sum(w for _, w in table)
    pick = rng.uniform(0, total)
    for value, weight in table:
        pick -= weight
        if pick <= 0:
            return value
    return table[-1][0]
