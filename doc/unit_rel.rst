kh_rel reliability tracker
==========================

``kh_rel`` holds one tracking entry per packet in flight, matches ACKs and
NACKs to entries, asks the launchers for retransmissions, and completes
packetizer channels and RDMA messages. It is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kh_rel``
     - incarnation check, output queues, counters, log and the ECC report
   * - ``kh_rel_free``
     - free list, the two tag offers and the freed-tag FIFO
   * - ``kh_rel_wheel``
     - lazy timer wheel
   * - ``kh_rel_rescue``
     - pops of timer entries cut off by a lost next pointer
   * - ``kh_rel_pipe``
     - per-entry flops, allocation write, stage 1 entry lookups and
       teardown, around the modules below
   * - ``kh_rel_issue``
     - answer and departure queues, VC1 hold, source priority, entry hazard
       key, resend caps and the entries of outstanding resends
   * - ``kh_rel_park``
     - parked resend lists of both VCs and the scans of listed entries
   * - ``kh_rel_stages``
     - the RAMs and stages 1 to 3, wired from the three modules below
   * - ``kh_rel_store``
     - tracking RAMs and message record RAMs
   * - ``kh_rel_read``
     - stage 1 (RAM data, ECC substitutes, message record forwarding, time
       arithmetic)
   * - ``kh_rel_decide``
     - stage 2 decision, passed on as one ``kh_rel_decision_t``
   * - ``kh_rel_write``
     - stage 3 write-back registers, result records and the ECC report of
       the pipeline reads
   * - ``kh_rel_notes``, ``kh_rel_poison``
     - owed stop and done notices, and the end of poisoned message records
   * - ``kh_rel_count``
     - per-VI live counts and the teardown busy flag

Allocation and the free list
----------------------------

A tag is {attempt, generation, index}. The free list hands out an index with
the generation it will carry, so allocation needs no read. Indices never used
since reset come from a counter (even and odd ones to the two offers at first),
so both offers are valid in the first cycle after reset and nothing depends on
RAM contents. Freed indices go into a RAM FIFO with their next generation
(generation + 1, 16 bits). Either offer can be taken once per cycle. When both
are taken in the same cycle, the FIFO refills them one per cycle in turn.

A launch with ``first`` set is a blind write: the static part of the entry
(generation, owner, message generation, mailbox flag, VI and the VI's
teardown epoch) goes to its own RAM, and the entry's live, fresh and linked
flops are set. Every launch writes its path into a path RAM. Allocation never
enters the pipeline, so one allocation and one answer are taken every cycle.

The launch comes straight from the descriptor handshake in ``kh_fmt``, so
only the entry flops and the live count act in the launch cycle. The static
word, its owner copy and the path word are written one cycle later from a
register, which keeps the ECC encoders and the epoch lookup off that path. A
teardown pulse in the launch cycle has flipped the epoch by then, and the
write stage undoes that flip, so the entry keeps the epoch it was launched
under. A late launch of a VI whose teardown is running gets the old epoch the
same way (see Teardown). In the write cycle an event of that entry waits at issue (see
Pipeline), because the RAM would still return the old word. Without the wait,
a late ACK of the entry's previous generation in that cycle would match the
old generation and finish the new packet.

Entry storage
-------------

Each RAM has exactly one writer, so no write port is shared.

.. list-table::
   :header-rows: 1

   * - Array
     - Writer
     - Contents
   * - static RAM
     - allocation
     - generation, owner, message generation, mailbox, VI, epoch
   * - owner copy RAM
     - allocation
     - generation, owner kind, slot and number, message generation,
       mailbox, VI, epoch
   * - dynamic RAM
     - pipeline write-back
     - state, attempt, ACK seen, resent, last copy answered, count of unsent
       attempts, NACK held, abort owed, departure lost, NACK count, status, last
       departure, older unanswered departure with its valid and seen bits,
       deadline
   * - departure RAM
     - first departure
     - departure time of attempt 0
   * - path RAM
     - every launch
     - path of the latest copy
   * - message RAM
     - pipeline write-back
     - generation, done, finished, final count and valid, first error,
       stop sent, poisoned (``NUM_MSG + NUM_SERVED`` records)
   * - message generation RAM
     - pipeline write-back, with every record write
     - generation, done, stop sent
   * - flops per entry
     - several
     - live, linked, fresh, first copy departed, message slot

``fresh`` marks a dynamic word not written since allocation. The pipeline
reads the defaults (state WAIT, attempt 0) in its place. The message slot sits
in flops so that the pipeline knows an event's message key in the cycle it
issues. Every array is a ``kh_ram_ecc_1r1w`` with ``OUT_REG`` 0, so the
corrected word arrives in stage 1 exactly as the plain RAM word did (see
SECDED below).

Entry states
------------

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves on
   * - WAIT
     - a copy is out, or about to leave
     - ACK, NACK of the latest attempt, timer expiry
   * - BACKOFF
     - the latest copy was NACKed FAULT, FULL or BUSY, or the source read of
       the latest resend page-faulted
     - timer expiry, ACK of any attempt
   * - RESEND
     - a resend was requested and its copy has not left
     - departure or cancel of that attempt
   * - DRAIN
     - finished, the completion waits for DRAIN with its status
     - timer expiry, answer to the newest copy with no older copy left to
       wait for

Rules applied by the pipeline:

- An ACK matches on index and generation (and the incarnation, checked on
  entry). A NACK must also carry the latest attempt and find the entry in
  WAIT or RESEND. Everything else is counted in ``STALE_ANSWER``.
- WAIT expires ``TIMEOUT`` cycles after the last copy left. The first copy's
  time comes from the departure RAM, later copies from the pipeline. An entry
  whose first copy has not left never expires.
- A NACK FAULT, FULL or BUSY sets the deadline ``BACKOFF_BASE << min(n,
  BACKOFF_MAX)`` cycles ahead, n being the earlier such NACKs. Waits are
  capped at 2^30 cycles so that deadlines compare correctly modulo 2^32.
- At expiry, attempt + 1 reaching ``RETRY_LIMIT`` fails the packet with
  TIMEOUT, or with the NACK code after a NACK. A NACK at the limit fails at
  once. NACK PROT fails at once, NACK STALE finishes with OK.
- An ACK in RESEND is remembered. The packet finishes when the copy leaves or
  is cancelled. A cancel without an ACK fails the packet with TIMEOUT.
- A cancel from ``kh_tx`` with ``page_fault`` set means that the resend's
  source read page-faulted and its copy never left. Without an ACK seen, it
  is decided in the same step as a NACK FAULT of the latest attempt, with
  status ``SRC_FAULT``, and only ``answered`` is left alone. The attempt
  counts as used and the entry goes to BACKOFF with the deadline and NACK
  count of a NACK FAULT. When attempt + 1 reaches ``RETRY_LIMIT``, or the
  message has stopped, the packet fails with ``SRC_FAULT`` at once
  (``RETRY_EXHAUSTED`` at the limit), and the drain rule applies as after a
  plain cancel. After an ACK seen it finishes with OK, and a fenced entry
  finishes as for any cancel. The packetizer sends ``page_fault`` clear, but
  the bit is taken from both ports.
- A cancel issues only once no answer of its entry waits in the answer queue
  (see Answer queue and VC1 hold), so an ACK that reached the tracker first
  is always seen before it.
- A NACK in RESEND that carries the resend's attempt is held. It counts in
  ``NACK_RX``, sets ``nack_held`` and puts its outcome in ``status`` (OK for
  NACK STALE). When the departure issues, the NACK acts as in WAIT, unless an
  ACK came meanwhile. Such a NACK overtakes its departure when the departure
  waits in its queue while answers take the issue slots.
- A departure report with ``expired`` set ends the packet as a cancel does,
  with OK after an ACK seen in RESEND and with TIMEOUT otherwise. The
  expired copy never left, so the copy before it counts as the last one.
- A mailbox packet that had a second copy leave and then fails reports
  TIMEOUT, whatever the NACK code, once one of its copies was unanswered when
  the next one left (``older_seen``), because that copy may have been
  enqueued. When every earlier copy had its NACK by then, none was enqueued
  and the NACK code stands.

DRAIN applies to every tracked packet, whatever its owner, and is counted
from the last copy that has had no answer. The dynamic word keeps two
departure times:

- ``last_depart``, the newest copy whose departure has issued, with
  ``answered`` set once an ACK or NACK carrying that copy's attempt arrives,
- ``older_depart`` and its valid bit, the newest departure among the older
  copies that were still unanswered when the next copy left.

When a later copy leaves, ``last_depart`` moves into ``older_depart`` unless
``answered`` is set, and ``answered`` is cleared. The newest copy's attempt is
the entry's attempt, less one in RESEND, less the count ``unsent`` of attempts
that never left since that copy. A cancel, a source fault or an expired
departure adds one to ``unsent``, and a departure clears it. Source faults
can follow each other, which is why ``unsent`` is a count. A resend decided
in BACKOFF keeps ``answered`` as it stands, which is set after a NACK and is
the newest departed copy's own bit after a source fault. A NACK
held in RESEND sets ``answered`` when its departure issues. An answer to an
older attempt changes no time, which can only make the wait longer.

Every pop, answer and departure of a later copy that finds ``older_depart``
``DRAIN`` or more cycles old clears ``older_valid``, because that copy no
longer holds the completion. This also keeps the time from aging past 2^31
cycles, where it would read as ahead modulo 2^32. An entry in WAIT, BACKOFF
or DRAIN is popped at least once per ``min(TIMEOUT, BACKOFF_BASE)``, and
both that and ``DRAIN`` are below 2^24, so the time is cleared long before,
however long the backoffs add up to. In RESEND the copy leaves, or is
dropped, within the copy age bound. Without the clearing, with
``BACKOFF_BASE`` and ``DRAIN`` at 2^24 - 1 and ``BACKOFF_MAX`` 6, a lost
first copy followed by eight copies NACKed FAULT would keep the first copy's
time through about 3.2e9 cycles of backoff, and the ACK of the tenth copy
would leave the packet waiting about 1.1e9 cycles (``drain_time_wrap``).
``older_seen`` is set with ``older_valid`` and never cleared, for the
mailbox rule above.

A packet that finishes, with OK or a failure, waits in DRAIN on the timer
until ``last_depart + DRAIN`` while ``answered`` is clear, or until
``older_depart + DRAIN`` when ``answered`` is set and ``older_depart`` is
valid. Copies leave in attempt order, so ``older_depart`` is the earlier of
the two (see Departure and path for the one exception). Otherwise, or when
that time has passed, it completes at once:

- a packet sent once completes at once on an ACK or NACK of that copy, and
  drains from it after a timer expiry,
- a packet sent twice whose first copy timed out and whose second is ACKed
  drains from the first copy, and one whose first copy was NACKed completes
  at once,
- after a cancel or an expired departure the copy before counts as the
  newest, with its ``answered`` bit.

An ACK or NACK of the newest copy during the wait sets ``answered`` and moves
the end to ``older_depart + DRAIN``. When that time has passed, or no older
copy is unanswered, the packet completes in that event. Otherwise the new
deadline is written and the existing timer link finds it within
``min(TIMEOUT, BACKOFF_BASE)``. An ACK of any attempt that arrives during the
wait turns a pending failure into OK, and is counted in ``ACK_RX`` and
reported to its path. Any other answer in DRAIN is stale, also one that moves
the end. A packet that failed with ``ECC`` drains from the failure and takes
no answer (see SECDED). A READ_REQ that fails posts its chunk abort at the end
of its drain, or at once when it needs none (see Messages).

Counters (``TIMEOUT``, ``RETRY_EXHAUSTED``) are pulsed when the failure is
decided, and the log record and the completion carry the status held at the
end of the wait.

The rule rests on two facts outside the tracker. A receiver answers a packet,
with an ACK or a NACK, only after every write of it that was issued has its B
response, and the fabric never duplicates a packet (see the Reliability and
Fabric port sections of the interface specification). An answered copy
therefore cannot land later. A NACK FAULT or PROT of the newest copy, with no
older copy unanswered, completes the packet at once, so ``kh_rx`` must not
send it while another write of the packet is outstanding. A fabric that
duplicated packets could land a copy of an answered one after the
completion, and the tracker would not see it.

Pipeline
--------

Every event that reads and changes an entry or a message record passes one
in-order pipeline: issue (RAM reads), stage 1 (RAM data, time arithmetic),
stage 2 (decision) and stage 3 (write-back and outputs). An event waits at
issue while its entry is in any of the three stages, and in the cycle in
which a launch writes the entry's words. Back-to-back events of one entry are
therefore four cycles apart. The message record is not a hazard
key, so events of one message issue on consecutive cycles.

Sources in priority order: answers, departures of later copies, packetizer
cancels, ``kh_tx`` cancels, chunk completions, final counts, owed notices,
timer pops. The highest source that is clear of the stages issues, so a
blocked answer lets a different entry's event through. Answers and departures
have no ready. First departures are blind writes to the departure RAM and
never use a slot, and later departures wait in a queue of 8.

The timer pop offered to issue comes from flops. It is a held rescue when
there is one, or else a parked head (see Parked resends) or the wheel
candidate. The rescue and the wheel candidate each keep their entry's live
bit in a flop beside them. The bit is
looked up one cycle ahead, in ``kh_rel_rescue``, for the index that the
register will hold, and a free or allocation of that entry in the same cycle
is forwarded into it, so it always equals the entry's ``live`` flop. A wheel
pop of a free entry is therefore still dropped in the cycle it is offered.
The ``rec_valid`` and poison flops of the issued event are read at issue, and
its ``live``, ``fresh`` and ``departed`` flops in stage 1 (see Synthesis).

Priority boost
~~~~~~~~~~~~~~

Answers can arrive on every cycle for as long as the fabric delivers them.
With the fixed order alone, no timer pop would then issue, so neither a
retransmission nor a rescue would ever happen. ``kh_rel_issue`` bounds the
wait with a counter of refused cycles. After ``BOOST_AFTER`` (15) refused
cycles a source is boosted:

- A timer pop of a live entry goes first once boosted, and the boost holds
  until the pop issues. While it holds, departures and cancels also go ahead
  of answers, because a parked resend may be waiting for room under its
  VC's cap and only they release it. The caps bound them to 48.
- With no pop waiting, a boost lets the highest other waiting source issue
  ahead of answers once.
- A rescue pop is boosted as soon as it is offered. A lost pointer cuts off
  at most ``NUM_TRACK`` entries, so this costs answers at most that many
  slots per uncorrectable read.

A boost only reorders the events that can issue in that cycle, so it never
leaves a slot empty, and an answer is passed only by an event that issues.
Answers therefore still depend on nothing outside the pipeline. A refused
source keeps its event in its queue (answers, departures) or holds it through
its ready (cancels, chunk completions, final counts). None of them must be
answered in its request cycle, since allocations and first departures never
use a slot.

Under any load, a timer pop issues at most 18 cycles after it is offered (15
refused cycles and up to three while an event of its own entry is in the
stages), once the resend queues allow it. Under a stream
of answers at one per cycle the pops get one slot in 16, which is two per
wheel slot. The wheel keeps up with time while no more than that falls due.
Beyond it the wheel falls behind until the stream eases, and the deadlines
that it passes meanwhile are late by the backlog. Answers keep 15 slots in 16
apart from those passed by departures and cancels while a pop waits, and by
rescues.

We chose 15 because a smaller value costs the answer rate. In ``line_rate``
(one allocation and one ACK every cycle) the lazy wheel finds a reallocated
entry live at about one cycle in eight. With 15 the test keeps its launch
rate on all eight seeds. With 7 the answers fall behind, the channels wait for
their completions, and only 2,824 to 2,848 packets launch in the 3,000 cycles,
below the 95% that the test asks.

Message record forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~

We forward the record rather than keep the finished count outside it, because
the first error, the stop and done flags and the final count change on the
same events and would need the same care. A record read at issue misses the
writes of the three events ahead of it (a RAM read in the cycle of a write
returns the old word). Stage 1 takes the record from the write stage when
the event two ahead writes it, and from a one-cycle delayed copy of the write
stage when the event three ahead writes it. Stage 2 takes it from the write
stage when the event just ahead writes it. The newest write wins. The
increment and the compares with the final count that follow a stage 2 forward
start from the write-back flops. A forwarded record is valid whatever the
``rec_valid`` flop read at issue said.

The forwarding covers these cases:

- Two answers of one message on consecutive cycles: the second takes the
  finished count, first error and stop flag from the write stage, so the
  count is not lost and a second stop is not posted.
- An answer and the final count of one message on cycles -3 to +3 of each
  other: whichever comes second sees the other's write and posts the done.
- A record started afresh by a newer generation in the event ahead: the
  forwarded record carries the new generation, so an older event behind it
  is stale.
- An owed notice (``EV_NOTE``) still waits while any event of its record is
  in the stages. It clears the owed flags at issue, and an event ahead of it
  could set them again at write-back, which would post the notice twice.
  Events behind a notice do not wait for it, since the notice writes no
  record.

Answer queue and VC1 hold
~~~~~~~~~~~~~~~~~~~~~~~~~

Answers wait in a queue of 32 (``kh_fifo_ram``). An answer issues in the
cycle after it reaches the head unless its own entry is in the stages, which
only duplicates of one answer within three cycles can cause, or a boosted
event goes first. Answers of one message, and any mix of entries, issue one
per cycle apart from the boosted slots.

A cancel can issue while the answer at the head waits for its own entry, or
pass the answers while a pop is boosted, and an answer of the cancelled entry
could then still wait behind the head. Issued in that order, a cancel
without an ACK seen would end with TIMEOUT a packet whose ACK had already
come. The indices of the queued answers are therefore kept in flops beside
the RAM (32 slots of an index and a valid bit, with their own pointers), and a
cancel whose entry matches one of them is not a candidate until that answer
has issued. The wait is bounded by the answers ahead of it, so the cancel
ports and the resend cap still drain. Departures are not held this way, since
an answer may pass a departure report as the interface specification allows.
``cancel_behind_answer`` shows the case: the ACK queued behind 12 stale
answers is seen first and the packet ends OK.

``o_vc1_hold`` is a flop, set when the queue holds more than 28 answers. While
it is high ``kh_net`` offers no new VC1 flit to ``kh_fmt``, so no VC1 credit
returns to the fabric. Four answers can still arrive after the cycle the hold
is computed from:

- two in the ``kh_fmt`` RX stages (an answer taken from the ingress buffer
  reaches ``kh_rel`` two cycles later, after its CRC verdict),
- one taken in the cycle the hold flop is loaded,
- one taken in the cycle after. A flit that ``kh_fmt`` left waiting is still
  taken under the hold, but it takes the place of one of these.

The queue therefore never overflows, and an assertion checks that no answer
is dropped.

Processing an answer never waits on VC1 output, directly or through another
unit:

- Answers have the highest priority and wait only for their own entry and
  for boosted events that issue in their place.
- An answer never posts a resend, so it does not wait for the resend queues.
- A stop, done or chunk abort without room is owed to the record or entry
  (see Messages), so answers do not wait for ``kh_tx`` or ``kh_rx``.
- Channel completions, path reports and counters have no ready, and a log
  record without room is dropped and counted.

The hold is released after at most four answers issue, and those depend only
on the pipeline, because a boost passes an answer only with an event that
issues. VC1 output of this node (answers from ``kh_rx`` and
``kh_mbx``, READ_RESP from ``kh_tx``) can wait on the fabric, which can wait
on another node's hold, but no hold waits on VC1 output, so no cycle of
waits forms.

Outputs
~~~~~~~

Outputs with a ready (resend, stop, done) leave through queues. A timer pop
issues only when both resend queues have room for everything already in the
pipeline, and message notices without room are owed (see Messages). The log
queue holds 4 records and drops with ``o_log_lost`` when full.

Resends requested and not yet departed or cancelled are limited to 24 per
VC, and the two caps size the departure queue (48). The cap is set by resends of 1 KiB WRITE and
READ_RESP packets at line rate, one 17-flit copy every 17 cycles. Such a
resend holds its place from the pop to the issue of its departure for about
305 cycles: some 15 in the pipeline, the output queue and the ``kh_tx``
scheduler, 206 for its source read (200 cycles at the longest) and launch, up
to 64 flits staged ahead of it in ``kh_net``, its own 17 flits and the
departure queue. That is 18 resends out, and the rest leaves room for mailbox
resends in the same window. ``kh_tx`` takes every resend in the cycle it is
offered into the queue of its VC, 24 deep, and the packetizer's queue of 24
takes VC0 resends only.

Parked resends
~~~~~~~~~~~~~~

A VC that is held without credits keeps its resends out. With one cap for
both VCs its resends would fill the cap and stop the wheel at the next pop,
so the other VC's resends would not be requested until the hold ended. Each
VC therefore has its own cap, and a due resend of a VC at its cap waits in a
parked list of that VC instead of holding the wheel.

- Stage 2 reads the VC from the owner kind of the static word (READ_RESP on
  VC1, every other packet on VC0). A pop that decides a resend while its VC
  has 24 resends out, counting the one leaving stage 3, is parked: it posts
  nothing, writes no timeout count or path report, is not relinked, and
  stage 3 pushes its index onto the VC's list.
- A pop of a VC whose list is not empty is parked too, also when the VC has
  room, so the list stays ahead of the later pops of its VC. The list counts
  as not empty while a parked head is in stage 1 or a push is in stage 3.
- A list head is offered to issue as a pop once its VC has at most 20
  resends out, which leaves room for the three events ahead of it. It then
  decides its resend in stage 2 ahead of the rest of its list
  (``a_park_head_has_room``). A live rescue goes before it, and it goes
  before the wheel candidate. When both lists can go, they take turns.

Each list is a ``kh_fifo_ram`` of ``NUM_TRACK`` indices with SECDED, in
``kh_rel_park``, so the
order is the order in which the wheel popped the entries, which is due order
within one wheel slot. A parked pop is not a wheel pop. Its entry is out of
the wheel while parked, and at its stage 3 the entry is linked only if it
needs a timer and is not linked already, and ``linked`` is left alone
otherwise.

While an entry waits in a list, other events still reach it. An answer that
finishes it or sets a deadline links it into the wheel, and the entry can be
freed and allocated again. Its list node then stays behind. When the node
comes up the pop reads the entry as it stands: a free entry does nothing, a
relinked one finds nothing due or resends if it is due, and a resend out
leaves it in RESEND. A flop per entry (``listed``) marks a node in a list,
and a due pop of an entry that still has one is relinked one wheel slot
later instead of parked, so an entry has one node at most, apart from the
lost word case below. A full list does the same, so no list overflows.

A lost list word is dropped by the FIFO and reported with
``ECC_RAM_REL_PARK`` (0x17) and ``VC * NUM_TRACK`` plus the list slot as
index. Its entry is left listed and in no list, so one scan of the
``listed`` flops offers every listed entry once more as a parked pop that is
not a head. A due one is parked again at the tail. An entry that also has a
node still in its list gets a second node, whose pop later finds nothing to
do.

A parked head waits for room on its VC, and that can take as long as the
link partner holds the VC's credits. A teardown or a message stop can end
entries that wait there, so each one starts a sweep: one scan of the
``listed`` flops offers every listed entry as a parked pop that is not a
head. In stage 2 a sweep pop acts only on a fenced entry or one whose
message has stopped, which then finishes as at any pop, and does nothing to
any other. A swept entry keeps its node and its ``listed`` flop. A sweep
asked for while a scan runs starts again after it, so every listed entry is
visited within two scans of ``NUM_TRACK`` cycles each, plus the issue slots
of the entries offered. ``park_teardown`` tears down a VI whose two packets
are parked while VC0 never has room. Its busy flag drops within 200 cycles
after ``DRAIN`` from their lost first copies, and without the sweep it stays
up until the copies go.

``park_ecc_double`` flips two bits in the RAM word of the last of six
parked VC0 resends. The word is reported once with its list slot, and every
packet is still resent once and ends OK. Without the scan that packet is
never resent.

``resend_cap_per_vc`` holds every VC0 copy while 30 VC0 packets and then
four served READ_RESPs time out. The VC1 resends are requested 19 to 23
cycles after their deadlines with 24 VC0 resends out, where the shared cap
requested none before the hold ended. Under a stream of answers
(``resend_cap_answer_stream``, 60 VC0 packets) they come 34 to 83 cycles
after their deadlines, within their windows.

``resend_cap_due_order`` launches 40 VC0 packets 16 cycles apart, holds their
resend copies until all are due, and then lets one leave every 30 cycles.
Every resend that fell due a wheel slot or more before another is requested
first. The earlier cap per VC, which relinked a capped pop one slot later,
fails it: the resend due at cycle 1,001 was requested at 1,928, after those
of five packets due 36 to 134 cycles later.

Timer wheel
-----------

The wheel has 128 slots of 32 cycles and two list sets, one linked by
allocation and one by the pipeline, each with its own next-pointer RAM, so
both can link in one cycle. Lists are singly linked and grow at the head.
The cursor moves to the next slot once time has passed the end of the current
one and both its lists are empty. It pops one entry per cycle, reading each
next pointer and taking the following entry straight from the read data.

A link goes into the slot of its deadline, counted from the cursor, or into
the cursor slot when the deadline is already due there. The insert is
registered, so a due entry computed against the old cursor follows the
cursor if it moved in between. An insert into the cursor slot holds the pop
and the cursor advance for that cycle. When the list's next pointer is in
flight, the new entry takes the read data as its next pointer, because the
head flop is stale until the read returns. A retransmission is therefore
requested at most one slot (32 cycles) plus the pop and pipeline latency
after its deadline when the wheel is not backed up.

The wheel is lazy:

- freeing an entry leaves it linked, and a popped entry that is free is
  dropped at issue without a pipeline slot;
- an entry is linked at most ``min(TIMEOUT, BACKOFF_BASE)`` ahead, so a
  deadline moved earlier is still found by a pop before it;
- a popped entry whose deadline has not come is linked again;
- an entry allocated while still linked from its previous use is not linked
  again, and the old link pops it in time;
- when the wheel drops a free entry in the same cycle as that entry is
  allocated, the allocation treats the linked bit as already cleared and
  links the entry, because the drop takes the old link away.

A list holds at most ``NUM_TRACK`` entries, which is why ``TIMEOUT`` and
``BACKOFF_BASE`` must be at least ``2 * NUM_TRACK`` cycles.

Messages
--------

There are ``NUM_MSG + NUM_SERVED`` message records, indexed by
``owner.slot``. ``kh_tx`` uses records 0 to ``NUM_MSG - 1`` for its messages
and ``NUM_MSG + job`` for served read jobs, and the final count, chunk
completion, stop and done ports carry the same index. Entries with owner
``OWN_MSG`` or ``OWN_SERVED`` count as one finished unit of their record when
they complete, with their status. A chunk
completion from ``kh_rx`` counts one unit. ``OWN_CHUNK`` entries (READ_REQ)
record an error in the message of ``owner.slot`` but count no unit, because
the chunk completes through ``kh_rx``. A READ_REQ that ends with TIMEOUT
because ``kh_tx`` cancelled its resend records no error. ``kh_tx`` cancels a
READ_REQ resend only when the message has stopped or ended, or when the chunk
has closed and its read-table index has been opened again. In the last case
the READ may still be running on later chunks and must not fail. The abort is
still posted. The final count event sets the final
count. ``o_msg_done`` is posted once, when the final count is known and
equals the finished count, with the first error or OK.

The first error also posts ``o_msg_stop`` once, unless the same event
completes the message. Entries of a stopped message are not retransmitted.
They finish at their next answer or expiry. A packet whose failure waits in
DRAIN gives its message the error and the stop when the failure is decided,
and counts as a finished unit when the drain ends. ``stop_at_failure`` shows
this: each stop comes within 64 cycles of the failure, and each completion
only after the drain. An ACK during the drain
turns the packet into OK but does not clear the message's error, because
``kh_tx`` has stopped launching its packets by then.

An ``OWN_CHUNK`` entry that finishes with an error also posts a chunk abort
(``o_chunk_abort``, ``kh_chunk_abort_t``) so that ``kh_rx`` closes the chunk
without waiting for its read timeout. The abort carries the read-table index
and the low 16 bits of the chunk generation from ``owner.number`` (bits 7:0
and 23:8), the entry's message slot and generation, and the failure status.
``kh_rx`` closes the chunk only while that open of it lasts, so the abort of
a READ_REQ whose chunk has closed does not touch a later chunk on the same
index. A READ_REQ whose failure waits out a drain posts its abort at
the end of the drain, not when the failure is decided. One that needs no
drain posts it at once. No abort is posted for OK, for
NACK STALE (which finishes OK) or for a fenced entry.

Aborts leave through a queue of 8, and every event carries a second room bit
for it, set when the queue can take four more. A failed READ_REQ that finds no
room keeps its entry instead: it is written back in DRAIN with the failure
status, the ``abort_owed`` bit and a deadline one wheel slot (32 cycles)
ahead, and the pop at that deadline tries again. The message takes the error
at the first attempt, so the stop is not held back, and the log record is
written once. Any answer to an entry that owes an abort is stale. This keeps
answers flowing however long ``kh_rx`` holds ``i_chunk_abort_ready`` low, at
the cost of one pipeline slot per owed abort each slot time.

An event whose message generation is older than the record's, or equal to a
record that is done, is stale and ignored. Only an answer among such events
counts in ``STALE_ANSWER``. A timer pop, departure, cancel, chunk completion or
final count that finds its record done or older posts nothing and counts
nowhere. A newer generation starts the record afresh, so ``kh_tx`` must advance a slot's
generation each time it reuses the slot, and must reuse it only after taking
its done.

Message events never wait for the stop and done queues. An event issues
with a room bit, set when both queues can take everything already in the
pipeline. A stop or done decided without room is owed instead: a flag per
record is set at write-back and the record already shows ``stop_sent`` or
``done``. A round-robin picker (``kh_prio_enc2``) offers one owing record to
the issue stage as an ``EV_NOTE`` event, which issues only with room, reads
the record and posts the notice. A done replaces an owed stop of the same
record, so a record owes at most one notice. However long ``kh_tx`` holds its
ready low, the flags cannot overflow and answers keep flowing.

Reset
-----

``kh_rel`` resets only with the whole NIC, and its owners (``kh_pkt``
channels, ``kh_tx`` messages and read jobs) reset with it, so a reset of an
owner is a reset of the unit. A reset drops every entry, also one in DRAIN,
and posts no completion for it. Tags start again from generation 0.
``kh_net`` sends no tracked copy within ``DRAIN`` cycles after reset, which
covers a copy that was still in the fabric, and an answer from before the
reset carries the old incarnation, which software replaces after a reset.

Teardown
--------

Each VI has an epoch bit, stored in every entry at allocation. A teardown
flips the bit, which fences every entry of the VI with no search. The
pipeline sees the fence in stage 2, where ``fenced`` makes every event of the
entry take the path of a packet whose message has stopped:

- no resend is decided. A pop in WAIT finishes the entry as soon as a copy
  has left, without waiting for ``TIMEOUT``, and a pop in BACKOFF finishes
  it before its deadline,
- an ACK or a NACK of the latest copy finishes it, a NACK held in RESEND
  acts at the departure, and a departure or cancel in RESEND finishes it,
- the finished entry goes through the drain rule unchanged, so it is held
  in DRAIN while ``last_depart + DRAIN`` (or ``older_depart + DRAIN``) is
  ahead, and an answer of the newest copy moves the end as for any entry,
- a lost tracking word drains it as an ``ECC`` failure, held while its
  resend is out.

What the fence removes is every effect outside the entry. Its answers count
in ``STALE_ANSWER`` and not in ``ACK_RX`` or ``NACK_RX``, and it posts no
path report, ``TIMEOUT`` or ``RETRY_EXHAUSTED`` count, channel completion,
message unit, error or stop, chunk abort or log record. An entry in RESEND
takes no action at a pop, because its copy may still leave, and the
departure or cancel relinks it.

``o_td_busy`` is high from the cycle after the teardown until the VI has no
live entry, so it stays high until the last fenced entry has waited out its
drain. One bit is enough because a teardown is refused while another is
busy, and the busy flag of ``kh_err`` follows ours.

A launch can reach us after the pulse. ``kh_pkt`` and ``kh_tx`` take a tag
as a packet enters their output queues, and the launch event comes from
``kh_fmt`` only when it takes the descriptor, which waits for ring room while
VC0 is full. Both launchers raise ``i_td_hold`` while packets from before the
pulse are still in their queues (their own drain counts). While ``o_td_busy``
is high and the hold is up, or was up in the cycle before, a launch of its VI
gets the old epoch at the allocation write, so it is fenced. It counts in the
launched count like any other, and joins the entries waited for when the
counts are lost. The context of the VI stays locked while the flag is up, so
no new launch of the VI can be among them. The flag does not drop while the
registered hold is high, nor in the cycle of such a launch or the one after,
before the count flops have taken it.

Per-VI live counts
~~~~~~~~~~~~~~~~~~

A launch and a free can hit different VIs in the same cycle, so the live
count is kept as two counts in separate RAMs, each with one writer:

.. list-table::
   :header-rows: 1

   * - RAM
     - Written by
     - Read by
   * - ``u_launched``
     - allocation, one cycle after the launch
     - the launch (read-modify-write)
   * - ``u_freed``
     - stage 3 when the event frees its entry
     - every entry event in stage 2 (read-modify-write)
   * - ``u_launched_td``, ``u_freed_td``
     - the same writes as the two above
     - the teardown pulse

The live count is launched minus freed, modulo ``2^11`` in the large build.
Both counts wrap. All four RAMs are ``kh_ram_ecc_1r1w`` with ``OUT_REG`` 0,
one word per VI, and each word carries a ``lost`` bit beside the count. Each
read-modify-write forwards the one write before it (a read in the cycle of a
write returns the old word), with its own VI compare, so launches of one VI
on consecutive cycles and frees of one VI on consecutive cycles are all
counted. The teardown reads its own copies, so the two read-modify-write
ports never wait and have no priority to settle.

At the teardown pulse the VI's two counts are read from the copies. In the
next cycle they are loaded into two flops, with the write of the pulse cycle
and the write of the current cycle forwarded, and from then on every write of
that VI updates the flops. Busy drops once the two flops are equal.

RAM words are not cleared at reset, and no read of an unwritten word is used
or reported:

- A flop per VI (``fresh``, set by reset) makes the launched count read as
  zero until the VI's first launch writes it.
- That first launch holds the pipeline issue for one cycle. Three cycles
  later stage 3 is empty, and the VI's freed count is written with zero in
  that slot. No event of the new entry can issue before the cycle after the
  launch, so no free of the VI reaches stage 3 first. A teardown in between
  takes zero for the freed count.

This costs at most one issue cycle per VI after each reset, and nothing else
waits. Both tag offers are valid from the first cycle after reset.

An uncorrectable count read whose data is used (the launch read, the freed
read of an event that frees its entry, or a teardown read) is reported with
``ECC_RAM_REL_VI`` and the VI as index:

- A read-modify-write read writes the word back with ``lost`` set. The report
  has ``disable_vi`` set, so ``kh_err`` tears the VI down with ``ecc`` set.
  ``lost`` stays in the word (both copies) until reset, so the error is
  reported once.
- A teardown copy read is reported without ``disable_vi``, because the VI is
  already being torn down. The copy is rewritten by the VI's next update.

A teardown that finds ``lost`` in either count, or an uncorrectable copy,
cannot use the counts. Its busy flag instead stays up until every entry that
was live at the pulse, of any VI, has been freed, tracked with one flop per
entry. Every such entry ends within the retry bound plus ``DRAIN``, and a
fenced one sooner, so the wait is bounded. A late launch of the VI (see
above) joins that set.

SECDED
------

Every kh_rel RAM sits behind ``kh_ram_ecc_1r1w`` with ``OUT_REG`` 0, except
the freed-tag FIFO, whose ``kh_fifo_ram`` encodes and decodes its own code
words. A read is counted only when the event uses its data, and a single-bit
error changes nothing else.

No kh_rel RAM needs a reset sweep or a written-since-reset bit, because no
word is used before it was written:

- The tracking words are read at issue for every entry event, but used only
  for an entry that ``live_r`` shows allocated. The allocation writes the
  static word and its copy in the cycle after the launch, and no event of
  the entry issues before the cycle after that. The head flit passes the
  staging RAM of ``kh_fmt``, the stream FIFO of ``kh_net`` and its output
  register, so it leaves no earlier than the third cycle after the launch,
  and no answer can find the word unwritten. The dynamic word is used only once ``fresh`` is clear and the
  departure word only once ``departed`` is set.
- A message record is used only once its ``rec_valid`` flop is set.
- The free list FIFO pointers start together at reset, so it reads only words
  it wrote. After reset the offers come from the counter of never-used
  indices, so the list needs no fill.
- A next pointer is read only for an entry taken from a list, and the link
  wrote that word. The slot heads and their valid bits are flops.

Every RAM has one writer and one reader, so no port has a priority to
settle. Events with no ready (first departures, answers) write or read their
RAMs in the cycle they arrive, and allocations one cycle later. The tracking words need no
forward, since events of one entry are four cycles apart. The message record
forward holds the three writes ahead of an event, more than the one write
that ``OUT_REG`` 0 alone needs, because the record is read at issue.

.. list-table::
   :header-rows: 1

   * - RAM
     - Code
     - Index
     - Action on an uncorrectable read
   * - static, dynamic
     - ``ECC_RAM_REL_TRACK``
     - entry
     - the packet fails with ``ECC`` (below)
   * - owner copy
     - counted with the static word
     - entry
     - read only while the static word is lost. Lost as well, the entry is
       ownerless (below)
   * - departure
     - ``ECC_RAM_REL_DEPART``
     - entry
     - oldest age for the mailbox stop, current time for timeout and drain
   * - path
     - ``ECC_RAM_REL_PATH`` (0x16)
     - entry
     - the resend avoids the decoded path, no timeout report to ``kh_net``
   * - message record
     - ``ECC_RAM_REL_MSG``
     - record
     - the record is rebuilt as poisoned and ends with ``ECC`` (below)
   * - message generation
     - counted with the record
     - record
     - read only while the record is lost. Lost as well, the record is dead
       (below)
   * - free list
     - ``ECC_RAM_REL_FREE``
     - FIFO slot
     - the word is dropped and its entry leaks until reset
   * - next pointers
     - ``ECC_RAM_REL_NEXT``
     - entry
     - the list ends there, and the entries behind are rescued (below)
   * - parked resends
     - ``ECC_RAM_REL_PARK`` (0x17)
     - ``VC * NUM_TRACK`` plus list slot
     - the word is dropped, and every listed entry is offered again (see
       Parked resends)
   * - live counts
     - ``ECC_RAM_REL_VI``
     - VI
     - see Per-VI live counts

A second error in the copy of a lost word (static and owner copy of one
entry, or a record and its generation) leaves nothing that names the owner
or the message generation. Using the decoded copy as it stands could post a
failure to a wrong channel or message while the real owner waits, so such an
entry is ownerless and such a record is dead (below). The owner side ends
the operation by its own deadline.

Tracking words
~~~~~~~~~~~~~~

Stage 1 takes the owner fields, generation, VI and epoch from the owner copy
when the static word is lost, so the failure still reaches the right owner
and the freed tag still gets the next generation. An entry whose static or
dynamic word is lost fails with ``ECC`` at whatever event reads it. An answer
that meets it counts in ``STALE_ANSWER``, and a fenced entry is freed quietly
as usual. The time its last copy left is unknown, so the failure is written
back as DRAIN with status ``ECC`` and a deadline ``DRAIN`` cycles from now.
From there the usual failure path runs:

- the message takes ``ECC`` as its first error, with its stop, when the
  failure is decided,
- at the end of the drain an ``OWN_PKT`` channel ends NACKED with ``ECC``, a
  message or served packet counts as finished with ``ECC``, and a READ_REQ
  posts its chunk abort with ``ECC``.

Two cases keep the drain counted from the last copy that left:

- An answer that finds the entry in RESEND with a good dynamic word only sets
  the status to ``ECC``. The entry then ends at the departure or cancel of
  that copy, as after an ACK seen, and drains from the departure.
- A later copy that leaves during an ``ECC`` drain moves the end to ``DRAIN``
  after it, whatever its attempt, since a lost dynamic word forgets the
  attempt.

A lost dynamic word also forgets a resend whose copy has not left. An RDMA
WRITE resend can wait long in ``kh_tx``, for example when its source re-read
page-faults and backs off 4,096 and then 8,192 cycles while a late ACK finds
the word lost. The copy age bound of ``kh_net`` (see Reliability in the
interface specification) covers this case on its own:

- The age of a resend counts from the cycle in which its launcher took the
  request from ``kh_rel``, not from the re-read. Both launchers take a resend
  in the cycle it is offered, and ``kh_tx`` keeps that time in the plan
  through its fault retries.
- The launcher takes the resend no later than the cycle whose time the event
  that finds the word lost reads in stage 1. The resend reaches the port two
  cycles after its pop's decision, and the next event of the entry issues at
  least four cycles after the pop. The drain ends no earlier than ``DRAIN``
  after that time.
- The copy leaves within ``DRAIN / 2`` of the request or is dropped, and one
  that leaves is written at the receiver within ``W + H + M``. With ``DRAIN >
  2 * (W + H + M)`` it has landed before the completion. A dropped copy is
  reported as a departure and moves the end as above.

The bound compares times modulo 2^25, so it holds only while a copy spends
less than about 2^24 cycles inside the launchers. Fault retries in ``kh_tx``
take about 2.6e5 cycles in all at the reset values, but a large
``BACKOFF_BASE`` can take them past that. The tracker therefore also keeps the
entries of its outstanding resends, those requested and not yet departed or
cancelled, in ``kh_rel_issue``. The resend caps limit them to 48, so this
costs 48 slots of an index, a VC and a valid bit (576 flops in the large build)
instead of a flop per entry. A slot is filled when a resend leaves the pipeline and
cleared when a departure or cancel of that entry issues. A pop that would end
an ``ECC`` drain while its entry has a slot writes a deadline one wheel slot
ahead instead, and the departure of the copy then moves the end as above.
``drain_ecc_resend_late`` shows both ends: a resend that leaves ``2 * DRAIN``
after the loss, and one cancelled then.

Any answer to an entry that failed with ``ECC`` is stale, because the tag it
matched may come from a bad word.

Ownerless entries
~~~~~~~~~~~~~~~~~

An entry whose static word and owner copy are both uncorrectable is
ownerless. Stage 1 finds this again at every read, since both words stay bad
until the index is allocated again, and only the first read is reported
(``ECC_RAM_REL_TRACK`` with two uncorrectable reads). For such an entry:

- the event matches on its index alone, because the generation is unknown,
- it is fenced, so it is never retransmitted and every answer to it is
  stale,
- it fails as any lost tracking word does, so it drains as an ``ECC``
  failure, no earlier than ``DRAIN`` after the later of the read and its
  last departure, and is held while a resend of it is out,
- at the end of the drain its live flop is cleared and it posts nothing: no
  channel completion, no message unit, error or stop, no chunk abort, no
  served-job done and no ``PKT_FAILED`` record,
- its index is not returned to the free list, so one tag is lost until reset
  (``o_free_reuse`` of ``kh_rel_pipe`` is low for that free).

We keep the index out of the free list because its generation is gone. The
sender has no copy or answer of the entry left after the drain, but a
receiver keeps a delivered mailbox entry for the dedup lifetime ``L``, which
is far longer than ``DRAIN``. An index comes round several hundred times
within ``L`` under mailbox load, so any guessed generation may match such an
entry, and a new message with that tag would be ACKed without a write.
Holding the index for ``L`` after its last copy would also work, but it needs
a timer per held index for a double error. Teardowns do not wait for the lost
index, because its live flop is clear.

The entry's VI is unknown too, so its free does not touch the per-VI counts
and the launched count of its VI stays one ahead for good. Detection sets a
flag (``orphan_r`` in ``kh_rel_count``) that is cleared only by reset. While
it is set, every teardown, one already running included, waits as for a lost
count: until every entry live at its pulse is freed. That wait is bounded by
the retry bound plus ``DRAIN``, so no teardown can wait for an entry whose
free it cannot see. The cost is a longer teardown after such an error, until
the next reset.

Dead message records
~~~~~~~~~~~~~~~~~~~~

A record read with both the record and its generation copy uncorrectable is
dead. An event that uses it (any event but an owed notice) and has room in
the stop and done queues writes it back with the event's message generation,
``done`` and ``stop_sent`` set, first error ``ECC`` and the poisoned bit, and
posts a stop for that generation with the ``dead`` bit of ``kh_msg_ref_t``
set. The write clears the record's owed notices and its poison walk, so the
done flag in the record is never posted. From then on every event of that
generation or an older one is stale, and a newer generation starts the record
afresh as for any record.

An event without room, and an owed notice, find the record dead, are stale
(an answer counts as such), post nothing and leave the record unwritten, so the next event that
uses it finds it dead again. The dead stop is therefore never dropped and
never owed. It is posted by the first event with room, and until then no
done of the slot can be posted, because every done needs a record write.
Each such read is reported, so a record that stays dead while ``kh_tx``
holds its ports low is reported once per event. When no further event comes,
the open message ends at its own deadline with ``ECC``. We chose this over an
owed dead stop, which needs a third owed flag per record and must also hold
back a done of a newer generation until the stop has gone.
``msg_ecc_dead_full`` shows it: an old chunk and two ACKs find the record
with the done queue full, and the first ACK after the ports open posts the one
dead stop.

``kh_tx`` applies a stop with ``dead`` set to whatever message is open on
the slot, of any generation, and sets that entry's ECC flag. The message
then stops, and its CQ record has status ``ECC`` (with the zero cookie,
descriptor index and length of a lost table word) whether a done or the
owner's deadline ends it. A stop that finds the slot free is dropped.

The dead bit is needed because the event that finds the record dead can
carry an older generation than the open message (a pop of a READ_REQ entry
that outlived its message, say). The open message's later events then start
the record afresh, with no counts and no error, and could complete it with
``OK`` after its first error was lost (a stopped WRITE whose last packets
were never sent). The ECC flag turns that done into ``ECC``. No other
message can be completed by a dead record, because it posts no done. The
stop reaches ``kh_tx`` before any done of the restarted record, since the
restart needs a later event and ``kh_tx`` takes stops on every cycle. The
mailbox TIMEOUT rule does not apply to ``ECC``. A static word
stays bad until the entry is allocated again, so later reads take the copy
(counted as corrected reads of the copy) and report nothing new, because the
dynamic word already shows DRAIN with ``ECC``.

Departure and path
~~~~~~~~~~~~~~~~~~

A lost departure word gives a resend the first time ``now - (lifetime -
fabric_lat - rx_hold) - 1``, one cycle past the mailbox retry stop. ``kh_net``
then drops the copy as expired for the next 2^31 cycles, and the packet ends
TIMEOUT after its drain. A mailbox message's age is therefore never made
younger. For the timeout and the drain the current time stands in, which can
only delay them. The same event writes the dynamic word with the departure
lost bit and that time as the last departure, so the word is not used or
reported again. When the lost word is read by the departure of a later copy,
the current time becomes ``older_depart`` and can be later than that copy's
departure. The drain then follows the later copy alone, which still left
after the real first copy.

A lost path only steers a retransmission. The resend carries the decoded
value as the path to avoid, which ``kh_net`` takes as a hint, and a timeout in
that event is not reported to the path health, so no path is charged with a
timeout it may not have had. The next launch rewrites the word.

Message records
~~~~~~~~~~~~~~~

A lost record is rebuilt in stage 1 from its generation copy: generation,
done and stop sent from the copy, first error ``ECC``, no counts, and the
poisoned bit. The write-back writes it whole, and posts a stop (or owes one)
unless the copy shows the stop sent or the message done. A poisoned record
takes no finished unit, final count or error, and an event is stale only if
it is older or the record is done. A newer generation starts the record
afresh as for any record.

``kh_rel_poison`` walks the entry flops, one entry a cycle. A record poisoned
before a walk starts owes its done once a whole walk has seen no live entry
of its message and no allocation for it. The ``EV_NOTE`` that takes the owed
done writes the record done and posts the done with ``ECC``. The done flag in
the copy keeps a completed message from being completed again. The done
follows the free of the message's last entry within two walks (``2 *
(NUM_TRACK + 2)`` cycles) and the notice queue, and every entry ends within
the retry bound plus ``DRAIN`` of ``kh_tx`` taking the stop. A packet that
``kh_tx`` launched after the done, before it saw the stop, is stale when it
finishes.

Free list
~~~~~~~~~

The freed-tag FIFO is a ``kh_fifo_ram`` with its ECC option, which stores
SECDED code words. A word that cannot be read is dropped, the FIFO count goes down as for a pop, and
the report names the FIFO slot. The entry it held is lost to the free list
until reset, which is safer than handing out an index that may be live. The
report makes ``kh_err`` count and log it.

Timer next pointers
~~~~~~~~~~~~~~~~~~~

A lost next pointer reads as the end of its list, so the entries behind it
are cut off. ``kh_rel_rescue`` then works as follows:

- At the cut every linked entry becomes suspect, and a suspect is cleared
  when it is popped.
- A link never goes more than ``NUM_SLOT - 2`` slots ahead, so after
  ``NUM_SLOT`` cursor advances since the latest cut every reachable suspect
  has been popped. The suspects still linked are exactly the entries cut off.
- One scan over the entries then holds each of them in a register for a
  cycle and offers it to the pop port, ahead of the wheel candidate, which is
  never rescued itself. An entry leaves the suspects when it is held, and a
  cut does not make a held entry suspect again.

A cut-off entry is in no list, so it is never popped twice and never linked
twice. A rescue is boosted as soon as it is offered (see Priority boost), so
it waits only while an event of its own entry is in the stages, at most three
cycles. The next entry is held in the cycle the previous one issues, so the
scan still ends within ``4 * NUM_TRACK`` cycles under any load, and its last
rescue issues at most five cycles after it was found. A cut-off entry is
popped at most one turn (``NUM_SLOT * 32`` = 4,096 cycles while the wheel
keeps up with time) plus ``4 * NUM_TRACK`` cycles after the cut, once the
resend queues allow it. For these entries the retry bound
grows by that much (4,608 cycles in the small build and 8,192 in the large
one).

ECC report
~~~~~~~~~~

``o_ecc`` is registered and merges the pipeline reads (reported from stage 3),
the count RAMs, the parked lists, the free list and the wheel. One uncorrectable read is named with its RAM code and
index (zero when there is none), in this order: a count error first, because
it asks for a teardown, then the pipeline (tracking, departure, path,
message), the parked lists, the free list and the wheel. A read whose word is replaced by a
forward or whose event does not use it reports nothing. Only a count error
sets ``disable_vi``. When two uncorrectable count reads of different VIs fall
in one cycle, both are counted and the launch read's VI is named, so the
other VI is not torn down.

The count fields hold 7, and by term count up to 15 reads of either kind
reach ``kh_rel`` in one cycle: four count words, seven stage words and two
parked list words from ``kh_rel_pipe`` (``a_ecc_pipe_reads``), one free list
word and one next pointer. ``kh_rel_pipe`` hands over its sum unsaturated, and ``kh_rel``
carries what does not fit into the following cycles.

- Corrected reads carry as a plain count. The carry drains by at least one in
  every cycle with fewer than seven new reads, and it can only grow while
  nearly every word read has a single-bit error. We have not derived a rate
  bound for that, so ``a_ecc_carry_bound`` holds it at 15 as an assumption.
- Uncorrectable reads carry with a name. ``kh_err`` logs the named read of
  every report whose count is not zero, so a count sent alone in a later
  cycle must name a read that no report has named yet, or the log would
  hold a duplicate. A cycle that passes 7 always has a second source with an
  error, because no single source reports more than 7, and its RAM code and
  index are kept with the carry (``a_ecc_lost_carry_named``). Within
  ``kh_rel_pipe`` that second name is the stage error of a cycle with a count
  error, or else a parked list error of a cycle with either. A later report with errors of its own names one of them and keeps
  the carried name. The carry must stay within 7 so that one named report
  drains it, and ``a_ecc_lost_carry_bound`` checks that. One cycle leaves at
  most 6. Over a run of k cycles the carry stays within 7 as long as the run
  brings at most ``7 * (k + 1)`` uncorrectable reads, which we assume and have
  not derived.

Every record names a distinct read, and records plus ``LOG_OVERFLOW`` still
equal ``ECC_UNCORRECTED``. Note two departures from the specification's ECC
and counter paragraphs. A cycle with more than seven uncorrectable reads can
get two records, one with its own report and one with the carry, where the
specification keeps one. The carry also makes ``ECC_UNCORRECTED`` lag by a
cycle or more, which the specification allows only for ``ECC_CORRECTED``.

The module ``tb_rel_ecc_burst`` lines up eight reads with errors in one
cycle (the reads of one ACK, both teardown copies and a launch read) and
checks that all eight are counted, once with single-bit and once with
double-bit errors.

Counters and log
----------------

.. list-table::
   :header-rows: 1

   * - Counter
     - Pulsed when
   * - ``ACK_RX``
     - an ACK matches a live, unfenced entry (in DRAIN, only one that turns
       a pending failure into OK)
   * - ``NACK_RX``
     - a NACK matches the latest attempt
   * - ``STALE_ANSWER``
     - any other answer, also one whose message record is done or older
   * - ``RETRANSMIT``
     - a resend is requested
   * - ``TIMEOUT``
     - WAIT expires with the copy unanswered
   * - ``RETRY_EXHAUSTED``
     - a packet fails at the retry limit
   * - ``STALE_INCARNATION``
     - an answer carries another incarnation
   * - ``ANSWER_DROPPED``
     - never, because the VC1 hold keeps room for every answer (an assertion
       checks it)

A failed packet logs ``PKT_FAILED`` with its VI, tag and status.

Ports added
-----------

The chunk abort is a valid/ready port beside the message outputs, and
``kh_nic`` connects it to ``kh_rx``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
   * - ``o_chunk_abort_valid``
     - output
     - ``logic``
   * - ``i_chunk_abort_ready``
     - input
     - ``logic``
   * - ``o_chunk_abort``
     - output
     - ``kh_chunk_abort_t``

Verification
------------

The testbench (``dv/tests/unit/rel``) drives the small build with a Python
model written from the rules above. The model follows every entry and
message, checks each resend (attempt, path to avoid, not before its deadline),
each completion (status, exactly once, not before DRAIN) and every counter,
and at the end takes every tag to check that all ``NUM_TRACK`` indices come
back with the right generation. Every failed READ_REQ must give exactly one
chunk abort with its index, message and status, and no other entry may give
one. Offers, resends, message outputs and aborts see random backpressure.

The model judges whether a timer failure counts in ``RETRY_EXHAUSTED`` by the
message's stop as it stood at the entry's deadline, because it sees the
completion only when the freed tag is offered again, by which time a sibling
or the chunk close may have stopped the message.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``random_mix``
     - 900 packetizer packets, 30% mailbox, with ACKs, losses, NACKs of every
       code, duplicate ACKs, late ACKs after a retransmission, wrong
       generation and incarnation, NACKs of older attempts, cancels and
       mailbox expiry. ``RETRY_LIMIT`` is 3, so that some packets fail at the
       limit (with the resend cap at 24 no packet of this mix runs out at the
       default of 4)
   * - ``random_mix_limit_two``
     - the same mix on seed 12 with ``RETRY_LIMIT`` 2
   * - ``random_mix_lossy``
     - the same mix on seed 13 with twice the losses and retry NACKs, at
       ``RETRY_LIMIT`` 4
   * - ``time_wrap``
     - the same traffic with the cycle counter crossing 2^32
   * - ``backoff_and_limit``
     - every copy NACKed, backoff checked against the rule, failure at the
       retry limit
   * - ``drain_and_resend_pending``
     - mostly late ACKs around retransmissions
   * - ``line_rate``
     - one allocation and one ACK every cycle for 3,000 cycles, each channel
       taking its next packet only after its completion, as in ``kh_pkt``, on
       seeds 15 to 22
   * - ``teardown_fence``
     - teardown of one VI under traffic
   * - ``messages``
     - eight ACKs of one message on consecutive cycles with its final count
       among them, chunk completions back to back, a stale chunk, then 40
       random messages with PROT NACKs, stops and slot reuse
   * - ``reset_mid_traffic``
     - reset under traffic, outputs low in reset, traffic again after
   * - ``served_and_reads``
     - 70 messages: RDMA writes on records 2 to 9, reads on records 10 to 15
       whose READ_REQ entries are ACKed or NACKed PROT and whose chunks close
       later with OK, FAULT or PROT, and served jobs on records
       ``NUM_MSG + job``
   * - ``chunk_abort``
     - 40 reads of one to four chunks whose READ_REQs are ACKed, NACKed
       PROT, NACKed FAULT to the retry limit or never answered, with the
       testbench closing each chunk on its abort as ``kh_rx`` does. Then the
       abort port is held low for 1,500 cycles while 20 more reads fail PROT
       beside packetizer traffic
   * - ``message_hold``
     - messages and packetizer traffic while ``kh_tx`` holds stop and done
       ready low for 2,500 and 2,000 cycles, more than 8 notices owed
   * - ``resend_timing_light``
     - at most four packets in flight, most copies lost or NACKed, every
       resend and timer failure checked against ``RESEND_BOUND`` (64 cycles)
   * - ``same_message_ack_burst``
     - 20 ACKs of one message on consecutive cycles, all matched, none dropped
   * - ``same_message_ack_flood``
     - 100 ACKs of one message on consecutive cycles. All matched, no
       timeout, no resend, no hold
   * - ``same_message_answers_200``
     - 200 packets of one message launched on consecutive cycles, each ACKed
       30 cycles later, so 200 answers arrive back to back. All matched on
       consecutive cycles, no hold, no timeout, no resend
   * - ``answer_mix_full_rate``
     - 1,500 cycles of launches on both ports and one answer per cycle over
       packetizer entries and eight messages (ACK, NACK STALE, NACK PROT, 3%
       duplicates, 5% of offers left waiting in ``kh_fmt``). No drop, no
       timeout, no resend, each message done once with the model's status
   * - ``vc1_hold_no_wait``
     - for 2,000 cycles the resend, stop, done and abort readies are low,
       resends pile up at the cap and chunk completions keep arriving, while
       bursts of 36 copies of a delivered ACK back up the answer queue on one
       entry. Answers are still processed (all but those in flight), the hold
       comes and goes (never longer than 24 cycles) and nothing is dropped
   * - ``timer_full_load``
     - eight packets, one launched every 12 cycles, whose copies are all
       lost, while an answer arrives on every cycle the hold allows (stale
       ones on indices past ``NUM_TRACK`` fill the gaps) and a chunk
       completion and a final count are offered on every cycle. At least 98%
       of the cycles issue an event, pops are boosted, and every resend and
       timer failure comes within ``RESEND_BOUND`` plus 18 cycles for each
       live entry

A second module (``tb_rel_cases``) holds one directed test for each protocol
model counterexample that reaches ``kh_rel`` (see the protocol check notes),
named after the model variant that shows it, and the directed cases of the
allocation write and of the drain rule. In these tests the testbench places
every departure, answer and resend copy itself, with ``DRAIN`` set above
``TIMEOUT`` (2,000 against 600 cycles) so that a completion posted before the
end of the drain is visible. Where a test bounds a completion from above, it
uses the specification's ``min(TIMEOUT, BACKOFF_BASE) + 64``, which is 364
cycles at these settings.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``proto_write_no_drain``
     - an RDMA WRITE and a packetizer WRITE whose first copies are held and
       whose resends are ACKed. The held copy's ACK arrives in the drain and
       is stale, and both complete OK ``DRAIN`` to ``DRAIN`` + 364 cycles
       after the held copy left, the last one without an answer
   * - ``proto_mbx_no_drain``
     - two mailbox packets sent once and stopped at the retry stop. One ends
       TIMEOUT no earlier than ``DRAIN`` after its only copy. The other,
       whose slow ACK of its only copy arrives in the drain, ends OK within
       16 cycles of that ACK
   * - ``proto_mbx_short_drain``
     - eight such packets 7 cycles apart with ``DRAIN`` = 1,013. Every
       completion comes 0 to 64 cycles after the end of its drain
   * - ``proto_write_no_resend_hold``
     - the first copy's ACK arrives while the resend waits for credits. No
       completion for 300 cycles, then OK at once after a cancel, and OK
       ``DRAIN`` after the copy left when it is sent
   * - ``proto_mbx_no_stop_at_depart``
     - a mailbox resend held 400 cycles and stopped as it departs. TIMEOUT
       after the drain, one resend in all
   * - ``proto_mbx_no_inc_echo``
     - reset with a mailbox ACK outstanding, then the same index and
       generation with a new incarnation. The old ACK is counted in
       ``STALE_INCARNATION`` and the packet completes only on its own ACK
   * - ``proto_mbx_no_nack_unknown``
     - with a retry limit of 2, mailbox packets whose first copy is lost and
       whose second is NACKed FAULT end TIMEOUT, or OK when the first copy's
       ACK comes in the drain. A WRITE ends FAULT. Each completes ``DRAIN``
       to ``DRAIN`` + 364 cycles after the unanswered first copy left, and a
       mailbox packet NACKed PROT on its only copy ends PROT at once
   * - ``pipe_no_msg_fwd``
     - the ACK of a message's first packet and its final count at offsets
       -3 to +3 cycles. Each message completes once with both packets counted
   * - ``pipe_no_link_min``
     - a timeout of 3,000 cycles and NACK BUSY with a backoff of 300, at
       eight phases of the wheel. Every resend comes within 64 cycles of its
       backoff deadline
   * - ``pipe_no_drop_first``
     - an entry ACKed and left linked is taken again from the free list and
       allocated -3 to +3 cycles from the cycle in which the wheel drops its
       old link (found by a first run and repeated cycle for cycle after a
       reset). At offset 0 the drop and the allocation meet, and at every
       offset the new packet's lost copy times out and is resent
   * - ``stop_at_failure``
     - with ``DRAIN`` 2,000 and a retry limit of 1, a message packet whose
       only copy is lost, and a resent message packet NACKed PROT. Each stop
       comes within 64 cycles of the failure, each completion only after the
       drain, and the message ends with the failure
   * - ``reuse_old_ack``
     - an entry is freed and taken again, and an ACK of its previous
       generation reaches the tracker -1 to +2 cycles from the new launch.
       The ACK is stale each time, at least one of them waits for the
       allocation write, and the new packet finishes on its own ACK
   * - ``drain_late_ack_duplicate``
     - the first copy is lost, and after the resend left a late ACK of the
       first copy, a duplicate of it 4 cycles later and the resend's ACK 300
       cycles later arrive. The late ACK finishes the packet OK, the
       duplicate is stale before and after the completion, and the channel
       completes ``DRAIN`` to ``DRAIN`` + 364 cycles after the first copy
       left
   * - ``drain_old_attempt_answer``
     - after the resend left, a NACK FAULT of the lost first copy is stale
       and the resend's ACK still leaves ``DRAIN`` after the first copy to
       wait out. An ACK of the first copy finishes another packet OK, which
       waits ``DRAIN`` after its unanswered resend. Both end within 364
       cycles of the end of the drain
   * - ``drain_newest_answered``
     - the resend's ACK with the first copy lost drains from the first copy,
       and with two copies lost from the second. With the first copy NACKed
       FAULT instead, every copy has an answer and the channel completes
       within 16 cycles of the resend's ACK
   * - ``drain_teardown``
     - a teardown of the VI while its packet drains. No completion, busy
       drops when the drain has ended, and the index comes back
   * - ``teardown_drain``
     - a teardown with three packets of the VI unanswered and a fourth whose
       resend the launcher holds. The first packet's entry, and busy, last
       from ``DRAIN`` to ``DRAIN`` + 364 cycles after its copy left. The
       second and third, ACKed and NACKed FAULT after the teardown, are freed
       within 20 cycles of the answer. The fourth is freed ``DRAIN`` to
       ``DRAIN`` + 364 cycles after its resend leaves, 500 cycles after the
       teardown. No channel completes
   * - ``expired_after_ack``
     - a mailbox packet whose first copy is ACKed after its resend was
       requested, and whose resend is then stopped at the retry stop. It
       ends OK within 20 cycles of the expired departure
   * - ``drain_reset``
     - a reset while a packet drains, with a new incarnation after it. No
       completion, the ACK of the old first copy counts in
       ``STALE_INCARNATION``, and every index comes back at generation 0
   * - ``drain_nack_before_departure``
     - with a retry limit of 2, the first copy is lost and the NACK of the
       resend reaches the tracker before its departure: three times with the
       departure report 14 cycles behind the NACK (PROT, FAULT, STALE), and
       twice with the departure held in its queue by stale answers on every
       cycle while the NACK, arriving 5 cycles after it, passes it (PROT,
       FAULT). Each ends with the NACK's outcome ``DRAIN`` to ``DRAIN`` + 364 cycles
       after the lost copy left
   * - ``mbx_full_every_copy``
     - with a retry limit of 2, a mailbox packet whose two copies are NACKed
       FULL ends FULL within 16 cycles of the second NACK. One whose first
       copy is lost and whose second is NACKed FULL ends TIMEOUT ``DRAIN`` to
       ``DRAIN`` + 364 cycles after the lost copy left
   * - ``drain_time_wrap``
     - ``BACKOFF_BASE`` and ``DRAIN`` at 2^24 - 1, ``BACKOFF_MAX`` 6 and a
       retry limit of 10. The first copy is lost and copies 1 to 8 are NACKed
       FAULT. During each backoff the testbench moves the cycle counter, and
       the wheel cursor with it, to 1,000 cycles before the deadline, so the
       time passes 2^31 + ``DRAIN`` after the lost copy. The ACK of copy 9
       completes the channel OK within 16 cycles
   * - ``pipe_final_after_stop``
     - a PROT NACK for one packet of a message while ``kh_tx`` takes the tag
       of a further packet 0 to 7 cycles later, unless it has seen the stop.
       The final count includes that packet, and the message completes once,
       with PROT, after the packet is ACKed or has timed out and drained
   * - ``cancel_behind_answer``
     - with ``DRAIN`` 300, the ACK of a lost first copy waits in the answer
       queue behind 12 stale answers of one index when the resend is
       cancelled. The cancel is seen waiting, the packet ends OK, and a
       second packet cancelled in the same cycle with no ACK ends TIMEOUT
   * - ``src_fault_cancel``
     - four message packets with their first copy lost and source page
       faults on their resends. One faults on attempts 1 to 3, each resend
       within 64 cycles of ``BACKOFF_BASE * 2^n`` after its fault, and fails
       with ``SRC_FAULT`` at the limit, its stop within 16 cycles of the last
       fault and its done no earlier than ``DRAIN`` after the lost copy. One
       has the ACK of its first copy before the fault and ends OK within 16
       cycles of it. One faults once, is sent and ACKed, and still ends no
       earlier than ``DRAIN`` after the lost copy. One is torn down before
       its fault and is freed with no done. The resend cap count is zero at
       the end
   * - ``stale_answers_only``
     - with a retry limit of 1, a READ_REQ loses its only copy while its
       chunk closes and the final count completes the read. Its timer expiry
       fails it with TIMEOUT and finds the record done, and a second chunk
       of the closed read finds it done too. ``STALE_ANSWER`` stays at zero,
       and an ACK of an older generation of the entry then counts once
   * - ``read_req_cancel_quiet``
     - a READ_REQ loses its ACK, its chunk closes, and a second READ_REQ of
       the read opens a later chunk. The first one's resend is cancelled:
       it ends TIMEOUT after the drain with an abort that names its own
       chunk generation, the read is not stopped, and it completes OK once
       the second chunk closes

The testbench stands in for ``kh_net`` and ``kh_fmt`` on the answer path. An
answer leaves the VC1 buffer two cycles before it is due while
``o_vc1_hold`` is low, or when it was left waiting by ``kh_fmt``, and reaches
``kh_rel`` two cycles later. Every test treats an ``ANSWER_DROPPED`` pulse as
an error.

The model takes an answer, and a departure report of a later copy, in the
cycle the tracker takes it from its queue (``ans_take`` and ``dep_take`` of
``kh_rel_issue``), and every other event at its port handshake. The order of
an answer and a departure report inside the tracker is left free by the
interface specification, and the outcome differs with it. With both taken
at the port, ``random_mix`` at ``RETRY_LIMIT`` 2 or with twice the losses
disagreed with the tracker. On seed 11 a resend's departure waited 25 cycles
behind answers, the ACKs of both copies came first, and the tracker counted
the second in ``ACK_RX`` where the model, having seen the departure, counted
it stale. That case was the model's. On seed 12 a cancel issued ahead of a
queued ACK of its own entry, and the tracker ended the packet TIMEOUT where
the model had OK. That case was a tracker fault, and the answer queue holds
such a cancel back (see Answer queue and VC1 hold). The three ``random_mix``
tests keep seeds 11, 12 and 13.

The model learns of a timer failure at the retry limit only from the stop it
posts, because it sees a message packet's completion only when the freed tag
is offered again. A stop the model cannot explain is taken as that failure,
with TIMEOUT, at the cycle it reaches the head of the stop queue.

A third module (``tb_rel_ecc``) covers the live counts and the SECDED
actions. The busy flag must be high while the model has an undecided entry of
the VI (or, after a lost count, of the entries live at the teardown), and low
within 16 cycles of the last one. ECC errors are made by flipping code bits
in the RAM model's array (``u_ram.g_behav.mem_r``), never through a port.
Where a word is read a number of times that depends on the timer pops, the
tests check that at least the expected reads were counted as corrected.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``count_after_reset``
     - six launches of one VI from the first cycle after reset, three ACKed
       at once and a teardown four cycles in
   * - ``count_back_to_back``
     - three rounds of 120 launches of one VI, one per cycle, each ACKed 12
       cycles after it left, so launches and frees of the VI meet in the same
       cycles, with a teardown in the middle of the stream
   * - ``count_ecc_single``
     - one flipped bit in each of the four count words of a VI. Four
       corrected reads are reported, no uncorrectable one, and the teardown
       ends as the model says
   * - ``count_ecc_double``
     - two flipped bits in a launched count. One report with
       ``ECC_RAM_REL_VI``, the VI and ``disable_vi``. The testbench answers
       with a teardown that has ``ecc`` set, and busy waits for the entries
       of another VI that were live then. A later teardown of the VI waits
       the same way
   * - ``count_ecc_teardown_copy``
     - two flipped bits in a freed count copy. One report without
       ``disable_vi``, busy waits for every entry live at the teardown, and
       the next teardown of the VI counts again
   * - ``track_ecc_single``
     - one flipped bit in a static word, a dynamic word in BACKOFF and a
       message record, and one in an owner copy that is not read. Every
       packet and the message end OK, nothing uncorrectable is reported
   * - ``track_ecc_double``
     - two flipped bits in the static word of a channel packet (its owner
       copy with one more), in the dynamic word of a channel packet in
       BACKOFF, and in the static word of a message packet. Three reports
       with ``ECC_RAM_REL_TRACK`` and the entry, both channels end with
       ``ECC`` no earlier than ``DRAIN`` after the failure, the message stops
       once and ends with ``ECC``, and every index comes back
   * - ``track_ecc_ownerless``
     - two flipped bits in both the static word and the owner copy of a
       channel packet and of a message packet. Two reports with
       ``ECC_RAM_REL_TRACK`` and four uncorrectable reads, both answers
       stale, both entries freed no earlier than ``DRAIN`` after the read
       with no channel completion, message done or stop. A teardown of the
       channel packet's VI then ends once the entries live at its start
       are freed. Packet traffic then cycles the free list three times, and
       neither index is offered again
   * - ``track_ecc_resend``
     - a static word lost while the entry's resend has not left, found by a
       late ACK, and a dynamic word lost while a resend waits 300 cycles.
       Both channels end with ``ECC``, the first no earlier than ``DRAIN``
       after its resend left, the second no earlier than ``DRAIN`` after the
       late copy left
   * - ``drain_ecc_resend_late``
     - two dynamic words lost while their resends are held by the launcher.
       One resend leaves ``2 * DRAIN`` after the loss, and its channel ends
       ``ECC`` no earlier than ``DRAIN`` after it left. The other is
       cancelled then, and its channel ends ``ECC`` within 100 cycles of the
       cancel
   * - ``drain_ecc_double``
     - two flipped bits in the dynamic word of a packet that drains after its
       resend was ACKed, found by a duplicate of that ACK. The duplicate is
       stale, one report with ``ECC_RAM_REL_TRACK`` and the entry, and the
       channel ends ``ECC`` no earlier than ``DRAIN`` after the read
   * - ``msg_ecc_double``
     - two flipped bits in an open message's record, one in its generation
       copy. One report with ``ECC_RAM_REL_MSG`` and the record, one stop,
       one done with ``ECC`` after its last packet was answered. The slot
       then completes a new generation with OK
   * - ``msg_ecc_owed``
     - the same while ``kh_tx`` holds the stop and done ports low for 1,000
       cycles. The message ends exactly once with ``ECC``
   * - ``msg_ecc_dead``
     - two flipped bits in an open message's record and two in its
       generation copy, after its final count. One report with
       ``ECC_RAM_REL_MSG`` and two uncorrectable reads, one stop with the
       dead bit, no done, and all four packets stale. The slot then completes
       a new generation with OK. Every other stop of every test is checked
       to carry the dead bit only for a slot with a dead record
   * - ``msg_ecc_dead_full``
     - the same loss after the final count of a generation 2 message, while
       ``kh_tx`` holds the stop and done ports and six dones of other
       messages fill the done queue. A generation 1 chunk and two ACKs find
       the record dead without room. After the ports open, exactly one stop
       with the dead bit comes for the message and no done, and the six other
       messages get their dones
   * - ``src_fault_ecc``
     - source fault cancels of two held message resends, one entry with its
       static word and owner copy lost and one with its static word lost.
       Neither backs off or is resent. Both are freed no earlier than
       ``DRAIN`` after the cancel, the message stops once and gets no done
       (its ownerless packet posts no unit), and the ownerless index stays out
       of the free list
   * - ``depart_path_ecc_single``
     - one flipped bit in the departure word and in the path word of two lost
       copies. Both resends are on time and avoid the right path
   * - ``depart_path_ecc_double``
     - two flipped bits in the departure word of a lost mailbox copy and in
       the path word of another lost copy. The mailbox resend's age is past
       the retry stop, the testbench drops it as ``kh_net`` would and the
       channel ends TIMEOUT. The other resend is ACKed. One report each with
       ``ECC_RAM_REL_DEPART`` and ``ECC_RAM_REL_PATH``
   * - ``free_ecc_single``
     - one flipped bit in a free list word. Corrected once, and all 128
       indices come back
   * - ``free_ecc_double``
     - two flipped bits in a free list word. One report with
       ``ECC_RAM_REL_FREE`` and the FIFO slot. That entry never comes back,
       every other does
   * - ``next_ecc_single``
     - one flipped bit in the next pointer of the fourth of eight lost
       copies. Every resend within the usual 200 cycles of slack
   * - ``next_ecc_double``
     - two flipped bits in the same pointer. One report with
       ``ECC_RAM_REL_NEXT`` and the entry, and every packet is resent once,
       within its deadline plus 4,096 + 200 cycles, then ACKed
   * - ``next_ecc_full_load``
     - the same error under the load of ``timer_full_load``. Every packet is
       resent within its deadline plus 4,096 + ``4 * NUM_TRACK`` + 64
       cycles and ends OK within that plus ``DRAIN``

In ``count_back_to_back`` no answer is in flight around the teardown, because
the model fences entries in the teardown cycle and the tracker fences an
answer when it reaches stage 1.

``python3 -m pytest -q dv/tests/unit/rel`` runs nine modules on one build:
``tb_rel`` (27 tests, ``line_rate`` once per seed), ``tb_rel_cases`` (28),
``tb_rel_ecc`` (23), ``tb_rel_cap`` (4), ``tb_rel_corner`` (3),
``tb_rel_ecc_burst`` (2), ``tb_rel_td_hold`` (2), and ``tb_rel_race`` and
``tb_rel_cap_load`` (1 each). All pass. The runner starts every run from
random initial values, and the ECC tests that flip no bits run with the
quiet ECC check.

We checked the directed tests against broken copies of the RTL. On the RTL
before the fenced entry was freed by the drain rule, ``teardown_drain`` sees
the unanswered entry freed 565 cycles after its copy left. On the RTL before
ownerless entries and dead records, ``track_ecc_ownerless`` sees a channel
completion with ``ECC`` for the ownerless packet, and ``msg_ecc_dead`` a
done with ``ECC`` for a generation that no message had. On the RTL before
the held NACK, the mailbox rule on ``older_seen`` and the clearing of old
departures, ``drain_nack_before_departure`` and ``mbx_full_every_copy`` end
TIMEOUT, and ``drain_time_wrap`` sees no completion within 2,000 cycles of
the ACK. Without the entries of outstanding resends, both channels of
``drain_ecc_resend_late`` complete before the held resend leaves. Without the
drop clause of the allocation link, ``pipe_no_drop_first`` fails at offset 0.
Without the wait at issue for the allocation write, ``reuse_old_ack`` fails,
because the old ACK finishes the new packet for the previous owner.
Without the queued answer indices, ``cancel_behind_answer`` ends the ACKed
packet TIMEOUT. With a resend in BACKOFF setting ``answered``,
``src_fault_cancel`` completes the faulting message 1,674 cycles in, where
the drain after the lost copy ends at 2,013. With the dead stop dropped for
want of room, ``msg_ecc_dead_full`` sees no stop. With the drain of every
resent packet counted from its newest copy, ``tb_rel_cases`` fails four tests
(``proto_write_no_drain``, ``proto_mbx_no_nack_unknown``,
``drain_old_attempt_answer``, ``drain_newest_answered``). With the older
copies never waited for, it fails nine, among them every ``drain_`` test of
the module. With the rescue pops switched off,
``next_ecc_double`` fails, and without the drain extension for a copy that
leaves during an ``ECC`` drain, ``track_ecc_resend`` fails. With the priority
boost switched off, ``timer_full_load`` issues no pop in 200,000 cycles and
``next_ecc_full_load`` never reads the bad pointer. The largest delay of a
resend past its deadline, as each test logs it under ``make test``:

.. list-table::
   :header-rows: 1

   * - Test
     - Largest delay (cycles)
   * - ``resend_timing_light``
     - 36
   * - ``teardown_fence``, ``backoff_and_limit``
     - 37 and 39
   * - ``messages``, ``served_and_reads``
     - 49 and 43
   * - ``reset_mid_traffic``, ``message_hold``
     - 74 and 53
   * - ``time_wrap``
     - 162
   * - ``random_mix``, ``drain_and_resend_pending``
     - 352 and 391
   * - ``pipe_no_link_min``
     - 36
   * - ``timer_full_load``
     - 83
   * - ``next_ecc_full_load`` (entries cut off)
     - 3,755

The 36 cycles are measured at the resend port, which leaves 28 cycles of the
interface figure for the launcher and ``kh_net``. In the random tests most of
the 128 entries start together and expire together, and the resend cap and
the launcher latency set the pace, so they bound the delay at 1,200 cycles.

Synthesis
---------

``make synth`` synthesizes and times ``kh_rel`` with the whole block, and
both builds meet the clock. The synthesis notes give its cells and flops in
both builds. In the large build the paths from the stage RAM read into the
backoff deadline are among the worst of the block. Stage 1 decodes SECDED on
the tracking, departure and record words ahead of the time arithmetic, with
``OUT_REG`` 0.

Stage 1 looks up ``live``, ``fresh`` and ``departed`` from the registered
stage 1 index (``key_idx_r[0]``) rather than at issue, because at issue the
lookup ends a path that misses the clock in the large build. That path runs
from the registered launch index (``wr_idx``, merged with the allocation link
index by synthesis) through the allocation wait of every entry source, the
priority pick and the 8-way index select into the ``NUM_TRACK``-way select
of ``live_r``. In logic levels it is a 10-bit compare, the wait and hazard
terms, the pick, the index select, the 10 levels of the 1,024-way select
with buffering for its select bits, and a final AND with the index range
bit.

The flops can have changed in the issue cycle only by an allocation or a
first departure of that entry, since the hazard check keeps every other
writer of the entry out, so stage 1 masks those two with a registered
compare:

- ``s1_live`` is the live bit without an allocation of the entry in the
  issue cycle (``wr_alloc`` and ``wr_idx`` in stage 1),
- ``s1_departed`` is the departed bit without a first departure of the
  entry in the issue cycle,
- ``s1_fresh`` needs no mask, because it only counts while the entry is
  live.

Two assertions (``a_stage1_live_lookup``, ``a_stage1_entry_lookup``) check
every stage 1 lookup against the value the flops held at issue, in every
unit test. The issue path ends at the stage 1 key flops and the RAM read
addresses, and the three large selects do not load the issue index. The
lookup runs from a flop in parallel with the RAM read and its SECDED decode,
which it gates, and which is the longer of the two. The record flags
(``rec_valid_r``, ``poison_wait``) are read at issue, through the message
slot select.

Known issues
------------

- Answers of one entry within three cycles of each other (duplicates from
  the fabric) issue four cycles apart. A long run of them fills the answer
  queue and holds VC1 for a few cycles at a time. Nothing is lost.
- The testbench model judges ``RETRY_EXHAUSTED`` for a timer failure by the
  message's stop as it stood at the entry's deadline, and learns of a
  sibling's timer failure from the stop queue. A stop and a sibling's
  failure within the pop delay of each other can be judged either way.
- With no pop waiting, the boost lets the highest waiting source pass the
  answers, so a final count or an owed notice can still wait behind chunk
  completions offered on every cycle. ``kh_rx`` offers one per read chunk,
  far below that rate.
- A stream of answers at one per cycle leaves the wheel one issue slot in 16.
  When more than two pops per wheel slot fall due during such a stream (the
  lazy wheel visits every live entry once per ``min(TIMEOUT, BACKOFF_BASE)``),
  the wheel falls behind time and retransmissions are late by the backlog.
  The large build at the reset values can need about eight per slot with
  every entry live.
- A poisoned message ends once its tracking entries are free. A read chunk
  that ``kh_rx`` closes after that is ignored, and a packet that
  ``kh_tx`` launched before it saw the stop finishes stale.
- The testbench takes the order of answers and later departures from the
  tracker's issue handshakes, so the random tests do not check that order.
  Only the cancel order is checked, by ``cancel_behind_answer``.
- A dead record that is read while the stop and done queues lack room is
  reported once per event until an event with room writes it.
- A source fault cancel of an entry whose dynamic word is lost is handled as
  any cancel of such an entry, but no test sends one.
- A due resend of an entry that still has a node in a parked list, or of a
  VC whose list is full, is relinked one wheel slot later and can then join
  the list behind resends that fell due after it. After a lost list word the
  listed entries are parked again in index order.
