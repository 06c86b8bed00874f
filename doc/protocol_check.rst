Protocol model check
====================

We check the reliability protocol and the kh_rel pipeline with two Murphi
models under rumur, at the smallest sizes where requests collide. Both live in
``dv/murphi``. ``make model`` runs ``dv/murphi/run.sh``, which builds every
configuration in ``build/murphi`` and fails if a model fails or if a broken
variant passes.

A rule under check is a boolean constant named ``RULE_*`` at the top of each
model. The run script sets each one false in turn, and that variant must fail.
Every rule below therefore has a counterexample that shows why the RTL needs it.
These constants are deliberate checks of the models and have no counterpart
in the RTL. A variant counts as failed only when rumur prints an error trace,
so a time-out or a crash is never taken for the expected failure.

Message model
-------------

``kh_protocol.m`` has one sender and one receiver joined by two channels. Time
is a tick that ages every counter at once. A tick is blocked while a request
has been in the fabric for ``W`` ticks or a memory write has taken ``M``
ticks, so these bounds hold, and every other delay is free.

The model contains:

- a sender with tracking entries, tags {index, generation, attempt}, the
  retry limit, a timeout and a NACK backoff that fire after any delay, a
  copy being prepared inside the sender (from resend request to head flit
  departure, of any length), and the mailbox retry stop at ``L - W - H``
  checked as the copy departs
- the drain times of each entry: the departure of the newest copy, cleared
  by an answer that carries its attempt, and the newest departure among the
  older copies that had no answer when they were replaced
- the departure report of a resend, which reaches the tracking entry at any
  time after the copy left and carries its departure time. Answers can be
  taken before or after it. A NACK with the resend's attempt that is taken
  before it is held in the entry and applied with it. A first copy is
  recorded as it leaves.
- a sticky bit per entry (``older_seen``), set when a departure is recorded
  while the copy before it still has no answer
- a receiver with a two-packet hold buffer stamped at head arrival, the hold
  bound ``H``, one dedup set of 2 ways in RAM plus a 3-entry pending flop
  table, a RAM read that can happen at any time between head arrival and the
  accept decision, the sweep, a one-slot mailbox ring with a software reader,
  slot write faults, page faults on WRITE and an initiator read chunk with a
  generation
- messages of other senders that land in the same dedup set (and, in the
  mailbox configuration, in the same ring)
- a reset of each side, with incarnations echoed by every answer and the
  receiver's quiet period of ``L`` after reset
- a request channel that loses and reorders and delivers within ``W``
  (copying is a switch for one failing run only), and an answer channel
  that loses and reorders with no bound on delay
- ghost state per operation for the checks: completions, mailbox enqueues,
  data written, and the value held at one memory address

The checks are:

- an operation completes at most once, and every operation can still reach its
  end from every state (liveness, which also covers deadlock)
- no copy is sent beyond the retry limit
- a mailbox message is enqueued at most once
- no copy is enqueued or lands in memory after its operation's completion
  (this covers WRITE and READ_RESP as well as MBX)
- an OK completion finds the message enqueued, or the written value in memory,
  or for a READ_RESP the data placed in its read, unless a reset of the
  initiator has closed that read
- a mailbox completion with a NACK code finds the message not enqueued
- the value at the write address never falls back below the last completed
  write (writes carry increasing values and are posted one after another)
- a READ_RESP is never placed in a read other than its own
- an answer never matches an entry that has not sent, or an attempt not yet
  assigned, and the pending table and dedup ways never overflow

The model runs in four configurations:

.. list-table::
   :header-rows: 1

   * - Configuration
     - Operations
     - Other settings
   * - ``proto_mbx``
     - 1 mailbox message
     - 1 foreign message in the set and the ring, 1 reset of each side
   * - ``proto_dedup``
     - 1 mailbox message
     - 2 foreign messages in the set, no reset
   * - ``proto_write``
     - 2 RDMA writes to one address, 1 entry
     - 1 reset of each side
   * - ``proto_read``
     - 2 READ_RESP, 1 entry
     - 1 reset of each side

Common sizes are ``W = H = M = 1``, ``L = 4``, a retry limit of 2, 2 packets
in flight each way and a completion drain ``D = W + H + M + 1``.

A time is kept as an age that saturates at ``D``, so a drain time that can no
longer delay anything takes a single value. The time of the newest copy has
one more value, for a copy with an answer, because ``older_seen`` must tell
an answered copy from one that is only old. A cover asks for an entry whose
newest copy is answered and whose drain is still held by an older copy, so
every passing configuration reaches the case that the older time exists
for. Two more
covers ask for a NACK held for its departure report and for a mailbox
message that ends with a NACK code, the cases that the held NACK and
``older_seen`` exist for.

Pipeline model
--------------

``kh_rel_pipe.m`` advances one clock cycle per rule. Each cycle commits the
write stage, shifts the read, modify and write stages, issues at most one
event, makes at most one allocation and takes at most one answer from the
fabric. Answers issue first, then the final count, then timer pops, and in
any cycle a timer pop or the final count may instead go ahead of a waiting
answer, which covers the issue boost of the RTL. An event
stalls in front of the read stage while its entry is in the modify or write
stage. The message record is not a hazard key. Each event takes the record
as the events ahead of it wrote it, which the model does by loading the
committed record into an event as it enters the write stage
(``RULE_MSG_FWD``). The answer waiting to issue holds back the next answer
from the fabric, as the VC1 hold does.

The model contains:

- a tracking RAM of 2 entries (generation, message generation, attempt,
  deadline), free and linked flops, and the next generation kept with the free
  list
- a lazy timer wheel of 4 slots with head and tail pointers and a next-pointer
  RAM, and deadlines compared modulo 8
- one message record (finished count, final count and valid, first error,
  generation) used by 2 messages of 2 packets one after the other
- kh_tx as seen by kh_rel: blind allocation of tagged packets, the stop
  signal, and one final-count event per message
- copies in flight per entry that can be ACKed, NACKed, NACKed PROT or lost,
  and late ACKs with an old generation

It leaves out:

- the forwarding network itself. The RTL merges the three writes ahead of an
  event in stages 1 and 2, and the model treats the merge as complete. The
  directed test ``pipe_no_msg_fwd`` places an ACK and the final count of one
  message at offsets -3 to +3 cycles to cover each forwarding path.
- the answer queue depth and the VC1 hold count, which the unit tests cover.
- DRAIN and the early stop of a failing message. A failure here completes at
  once and stops the message in the same write-back. The entry word holds no
  departure times. The two drain times and the departure report belong to
  one entry, whose events the entry hazard already keeps in issue order, so
  the drain adds no hazard of its own. The order in which an answer and the
  departure report of one entry arrive is free in the message model, which
  covers answers that go ahead of the departure queue at issue.
- owed notices and their hazard, chunk aborts and teardown.

The checks are:

- no entry is in two slot lists, and a busy entry is always on the wheel or
  in the pipeline as a pop, with its linked bit set
- no pop is later than the entry's deadline
- the finished count written back equals the number of entries finished
- a message completes only with no packet of it in flight, at most once
- every message can still complete and every entry can still be freed
  (liveness)

Most of the time of the ``pipe`` run goes to its liveness check, which runs
on one thread.

Run times and state counts
--------------------------

These were measured on an 8-core machine with ``make model`` (that is,
``dv/murphi/run.sh``), rumur 2025.02.02 at its default of one verifier thread
per core and gcc 12 at ``-O2 -mcx16``. The time is the model run alone, taken
while other jobs loaded the machine (load average 3 to 15). That ``make
model`` passed every check in 5 minutes 9 seconds including the builds, and
``pipe``, the largest run, took 108 seconds, so every run stays within five
minutes. A failing variant stops at the first counterexample one of its
threads finds, so its state count and sometimes its message change from run
to run.

This ``make model`` ran on the message model as it stood before a NACK STALE
finished its packet with OK (see NACK STALE), and it has not been run since.
The change reaches only READ_RESP packets, so only the rows of
``proto_read`` and its two variants can differ on the model as it stands.

.. list-table::
   :header-rows: 1

   * - Run
     - Expected
     - Result
     - States
     - Time (s)
   * - ``proto_mbx``
     - pass
     - pass
     - 872,800
     - 22
   * - ``proto_dedup``
     - pass
     - pass
     - 640,516
     - 19
   * - ``proto_write``
     - pass
     - pass
     - 1,061,561
     - 29
   * - ``proto_read``
     - pass
     - pass
     - 1,114,511
     - 30
   * - ``proto_write_no_drain``
     - fail
     - data written after its completion
     - 824
     - 0
   * - ``proto_mbx_no_drain``
     - fail
     - mailbox message enqueued after its completion
     - 5,599
     - 0
   * - ``proto_mbx_short_drain``
     - fail
     - mailbox message enqueued after its completion
     - 5,228
     - 0
   * - ``proto_write_newest_only``
     - fail
     - data written after its completion
     - 3,124
     - 0
   * - ``proto_mbx_newest_only``
     - fail
     - mailbox message enqueued after its completion
     - 15,170
     - 0
   * - ``proto_write_report_late``
     - fail
     - data written after its completion
     - 3,755
     - 0
   * - ``proto_write_fabric_dup``
     - fail
     - data written after its completion
     - 498
     - 0
   * - ``proto_write_no_hold_drop``
     - fail
     - data written after its completion
     - 3,756
     - 0
   * - ``proto_write_no_resend_hold``
     - fail
     - resend read the source after completion
     - 779
     - 0
   * - ``proto_dedup_no_pending_way``
     - fail
     - no free dedup way for a delivered message
     - 2,157
     - 0
   * - ``proto_dedup_no_way_margin``
     - fail
     - mailbox message enqueued twice
     - 284,366
     - 3
   * - ``proto_mbx_no_pending_keep``
     - fail
     - no free dedup way for a delivered message
     - 25,644
     - 0
   * - ``proto_mbx_no_sweep_margin``
     - fail
     - mailbox message enqueued twice
     - 103,652
     - 1
   * - ``proto_mbx_no_stop_at_depart``
     - fail
     - mailbox message enqueued twice
     - 114,972
     - 1
   * - ``proto_mbx_no_inc_echo``
     - fail
     - answer for an entry that never sent
     - 40,323
     - 0
   * - ``proto_read_one_inc``
     - fail
     - stale READ_RESP placed in a newer read
     - 6,836
     - 0
   * - ``proto_read_no_close_drained``
     - fail
     - stale READ_RESP placed in a newer read
     - 283
     - 0
   * - ``proto_mbx_no_rx_quiet``
     - fail
     - mailbox message enqueued twice
     - 61,004
     - 1
   * - ``proto_write_no_tx_quiet``
     - fail
     - newer write data overwritten
     - 45,009
     - 0
   * - ``proto_mbx_no_nack_unknown``
     - fail
     - NACK status for a message that was enqueued
     - 14,866
     - 0
   * - ``proto_mbx_no_older_sticky``
     - fail
     - NACK status for a message that was enqueued
     - 58,498
     - 1
   * - ``proto_mbx_seen_by_age``
     - fail
     - NACK status for a message that was enqueued
     - 14,752
     - 0
   * - ``pipe``
     - pass
     - pass
     - 2,507,448
     - 108
   * - ``pipe_no_msg_fwd``
     - fail
     - message counter update lost
     - 451
     - 0
   * - ``pipe_no_link_min``
     - fail
     - timer popped an entry after its deadline
     - 5,432
     - 0
   * - ``pipe_no_drop_first``
     - fail
     - busy entry off the timer wheel
     - 1,991
     - 0

What the models leave out
-------------------------

- Two of our own mailbox messages with resets did not finish in five minutes
  (15 million states explored). Without resets the run was stopped at 200
  seconds with 21 million states and the queue still growing. The mailbox
  configuration therefore has one own message and one foreign one, so FULL
  and BUSY come from the foreign message.
- The fabric never copies a packet in a passing run, and copies come only
  from retransmission. Rule 1 depends on this, because an answer proves that
  one copy will not land later only when no other copy carries the same
  attempt. ``proto_write_fabric_dup`` shows the failure when the fabric
  copies.
- VI teardown, paths and path health, READ_REQ, READ_ERR and the served-read
  table are not modelled. PROT occurs only in the pipeline model.
- The pipeline model has one message slot. Events of different messages
  would overlap in the forward paths and are not checked.
- Time is abstract. Timeout and backoff values, exponential growth and the
  real ratios of ``L``, ``W``, ``H`` and ``D`` are not checked, only their
  ordering.

Rules the RTL must follow
-------------------------

Each rule is a decision that the models settled. The constant that switches it
off is given in parentheses.

#. A tracked packet does not finish until more than ``W + H + M`` cycles
   after the departure of the last copy that has had no answer, where ``M``
   bounds the time from accept to a visible memory write. The bound is
   strict, because a write that completes in the same cycle as the
   completion is posted can still be seen after it. This applies to MBX and
   READ_RESP as well as WRITE (``RULE_DRAIN``). The entry keeps the departure
   of its newest copy and the newest departure among older copies that had
   no answer when a newer copy left. An ACK or NACK with the newest copy's
   attempt clears the first, and answers to older copies change nothing. The
   older time must be kept (``RULE_OLDER_DRAIN``). The rule is safe only
   because the fabric never copies a packet. With ``FABRIC_DUP`` set the
   fabric copies packets and the model fails.
#. A receiver drops without an answer a WRITE, MBX or READ_RESP packet whose
   accept decision comes more than ``H`` cycles after its head arrived
   (``RULE_HOLD_DROP``). READ_RESP needs the rule as much as WRITE, because
   a READ_RESP copy that waits in the receive buffer could otherwise be
   written after the owner's completion.
#. An ACK that arrives while a resend is requested but has not departed is
   remembered. The entry finishes when the departure of that copy is
   reported (then rule 1 counts from its departure) or when the resend is
   cancelled
   (``RULE_RESEND_HOLD``).
#. Pending mailbox entries count as occupied ways in the full-set check
   (``RULE_PENDING_WAY``).
#. A dedup way counts as free, both in the full-set check and for the
   delivery write, only once its entry is older than ``L + H``. A hit still
   needs an age below ``L`` at the head stamp. An entry between ``L`` and
   ``L + H`` can still be needed by a packet that arrived earlier
   (``RULE_WAY_MARGIN``).
#. A pending entry that has been delivered stays in the pending table, marked
   delivered, until every lookup that read the RAM before the delivery write
   has decided. A hit on it is treated as a delivered hit
   (``RULE_PENDING_KEEP``).
#. The sweep clears only entries older than ``L + H`` (``RULE_SWEEP_MARGIN``).
#. The mailbox retry stop at ``L - W - H`` is checked as the copy departs
   (``RULE_STOP_AT_DEPART``).
#. Every answer echoes the requester's incarnation, and the sender drops an
   answer with another incarnation (``RULE_INC_ECHO``).
#. A READ_RESP carries two incarnations. The initiator's, copied from the
   READ_REQ, is checked on arrival against the initiator's own incarnation,
   together with the chunk generation. The owner's is echoed by the ACK or
   NACK (``RULE_TWO_INC``).
#. A read chunk closes, by a full bitmap, a READ_ERR or the read timeout,
   only when no accepted write into it is still waiting for its B response.
   Two copies of one READ_RESP can both be accepted before the bitmap fills
   (``RULE_CLOSE_DRAINED``).
#. After a receiver reset, kh_mbx drops every mailbox packet whose head
   arrives within ``L`` of the reset (``RULE_RX_QUIET``).
#. After a sender reset, nothing is launched for ``D`` cycles, so no copy sent
   before the reset can land after a completion posted after it
   (``RULE_TX_QUIET``).
#. A mailbox packet that fails on a NACK reports TIMEOUT when one of its
   copies still had no answer as the departure of the next copy was
   recorded, because that copy may have been enqueued. Otherwise every
   earlier copy was NACKed, and the packet reports the code of its last
   NACK. An ACK that arrives before the completion is posted turns any
   failure into OK (``RULE_NACK_UNKNOWN``). The entry keeps this in the
   sticky ``older_seen`` bit, set whenever the older unanswered departure
   time is taken. The older time itself cannot stand in for the bit,
   because it runs out ``D`` after that copy left while the NACK of the
   next copy can come much later (``RULE_OLDER_STICKY``). For the same
   reason the bit is set from the answer state of the copy before, never
   from its age. A copy whose time has run out without an answer may still
   have been enqueued (``RULE_SEEN_ANSWER``).
#. The message record is forwarded to every event behind its writer in the
   kh_rel pipeline, so answers of one message need no hazard wait
   (``RULE_MSG_FWD``).
#. An entry is never linked further ahead than the shortest programmed
   timeout or backoff. An entry popped before its deadline is linked again
   (``RULE_LINK_MIN``).
#. When the wheel drops a free entry in the same cycle as that entry is
   allocated, the allocation must see the linked bit already cleared and
   link the entry (``RULE_DROP_FIRST``).
#. kh_tx sends its final count no earlier than the cycle after it has seen
   the stop, and the count includes every tag it assigned up to then. A
   final count issued in the same cycle as an allocation missed that packet.
   This is built into the pipeline model and has no switch.
#. For rule 1, the newest copy is the newest one whose departure the entry
   has recorded. A resend becomes the newest copy when its departure report
   is taken, and a resend that is cancelled or stopped as it departs never
   becomes it. Answers issue ahead of departures in kh_rel, so an answer can
   overtake its own copy's report. Such an answer clears nothing, and the
   report does not mark the resend answered (``RULE_REPORT_FIRST``). Taken
   as an answer to the newest copy, it would clear the time of the copy
   before, which may still be in the fabric. A NACK that carries the
   resend's attempt and is taken before the report is kept, and the report
   applies it as if it had arrived just after the departure. It clears the
   resend's time, and then backs off or finishes the packet with its code.
   Dropping it as stale would also be safe, and the packet would end
   TIMEOUT, so this part has no failing variant. The cover for a held NACK
   shows that the passing runs reach it.

NACK STALE
----------

A NACK STALE answers a READ_RESP whose read chunk is no longer open, and the
status codes of the specification have no STALE. The packet is finished and
is not retried, so its served read job ends with OK in the model, as it does
in ``kh_rel``. The OK check for a READ_RESP therefore has one exception, a
read that a reset of the initiator closed, because that read never gets its
data and its operation is gone with the reset. In every other case a
READ_RESP is NACKed STALE only after an earlier copy was placed, so the data
is there.
``nack_stale_ok`` in the ``kh_rel`` tests covers the tracker side. In
``proto_read`` no operation can end on a NACK code, so the cover for one
applies to ``proto_write`` alone.

Counterexamples as directed tests
---------------------------------

Each counterexample below is a test case for the testbench. The trace of each
one is printed by running its variant (for example
``build/murphi/proto_write_no_drain.log`` after ``make model``).

.. list-table::
   :header-rows: 1

   * - Rule
     - Stimulus
     - Expected outcome
     - Unit test
   * - 1
     - An RDMA WRITE of value 1 whose first copy is held in the fabric; the
       timeout resends it, the resend is ACKed. A second WRITE of value 2 to
       the same address completes. The held first copy is then delivered.
     - The first WRITE's completion is posted only after the drain, and the
       address holds 2 at the end.
     - kh_rel ``proto_write_no_drain``
   * - 1
     - A mailbox message sent once whose ACK is slow; the retry stop fails it
       with TIMEOUT while its slot write is still in flight.
     - The TIMEOUT completion is posted after the slot write is visible,
       never before.
     - kh_rel ``proto_mbx_no_drain`` and ``proto_mbx_short_drain``
   * - 1
     - A WRITE whose first copy is accepted with its memory write still in
       flight, while the resend after its timeout is NACKed FAULT at the
       retry limit.
     - The FAULT completion is posted no earlier than ``D`` after the first
       copy left, after that copy's write has landed.
     - not covered by a unit test (``proto_write_newest_only``)
   * - 1
     - A mailbox message whose first copy waits in the receive buffer after
       a dedup miss, while the slot write of its resend faults and the NACK
       FAULT arrives at the retry limit. The first copy is enqueued after
       that.
     - TIMEOUT is posted no earlier than ``D`` after the first copy left, so
       after the enqueue, and the message is enqueued once.
     - not covered by a unit test (``proto_mbx_newest_only``)
   * - 2
     - A WRITE copy held in the receive buffer longer than ``H`` before its
       accept decision, while a resent copy is ACKed.
     - The held copy is dropped without an answer and never reaches memory.
     - kh_rx ``hold_bound``, kh_mbx ``hold_bound``
   * - 3
     - A WRITE that times out; while its resend waits for credits, the ACK of
       the first copy arrives.
     - No completion until the resend has left or been cancelled, and no
       source read after the completion.
     - kh_rel ``proto_write_no_resend_hold`` and ``drain_and_resend_pending``
   * - 4
     - A foreign message pending and the set's other way delivered, then a new
       message to the same set.
     - The new message gets NACK BUSY, and every delivery finds a free way.
     - kh_mbx ``set_full_with_pending``
   * - 5
     - A delivered entry of age ``L - 1`` at a duplicate's head arrival, and a
       foreign message delivered into the same set while the duplicate is
       held.
     - The foreign write does not take the way, the duplicate is ACKed again
       and the message is enqueued once.
     - kh_mbx ``proto_dedup_no_way_margin`` and ``way_free_after_margin``
   * - 6
     - A duplicate whose dedup RAM read misses just before the original's
       delivery write, then its decision after the write.
     - The duplicate is ACKed without a second enqueue. (The shortest trace
       of the variant in ``proto_mbx`` ends at the delivery write instead,
       which finds no free way.)
     - kh_mbx ``retry_races_delivery``
   * - 7
     - A duplicate arrives when the entry is ``L - 1`` old and waits ``H``
       before its RAM read, while the sweep runs.
     - The entry is still there, the duplicate is ACKed, one enqueue.
     - kh_mbx ``proto_mbx_no_sweep_margin``
   * - 8
     - A mailbox resend requested just before ``L - W - H`` waits for credits
       past it, with the first copy delivered and its ACK lost.
     - The resend never leaves, the message reports TIMEOUT and is enqueued
       once.
     - kh_net ``mbx_retry_stop``, kh_rel ``proto_mbx_no_stop_at_depart``
   * - 9
     - A sender reset with a mailbox message ACKed in the fabric, then a new
       message that gets the same index and generation.
     - The old ACK is dropped as stale, and the new message completes only on
       its own ACK.
     - kh_rel and kh_mbx ``proto_mbx_no_inc_echo``
   * - 10
     - A READ_RESP in flight, then a reset of the initiator and a new read
       that reuses the chunk and its generation.
     - The old READ_RESP gets NACK STALE and nothing is written for it.
     - kh_rx ``read_reset`` (answers from before a reset stay dead)
   * - 11
     - Two copies of one READ_RESP both accepted; the first fills the bitmap.
     - The chunk stays open until the second copy's write has its B
       response.
     - kh_rx ``duplicates_and_stale`` (the chunk closes once, but the wait
       for the second copy's B response is not timed by the test)
   * - 12
     - A mailbox message delivered and its ACK lost, a receiver reset, then
       its resend.
     - The resend is dropped during the quiet period and the message is
       enqueued once.
     - kh_mbx ``proto_mbx_no_rx_quiet`` and ``quiet_period``
   * - 13
     - A sender reset with a WRITE copy held in the fabric, then a new WRITE
       to the same address that completes.
     - No launch for ``D`` after the reset, and the address holds the new
       value at the end.
     - kh_net ``tx_quiet_after_reset``
   * - 14
     - A mailbox message sent twice; the second copy's slot write faults
       (NACK FAULT at the retry limit) while the first copy is accepted
       after the rollback, and its ACK is lost.
     - The message reports TIMEOUT, not FAULT, and is enqueued once.
     - kh_rel and kh_mbx ``proto_mbx_no_nack_unknown``
   * - 14
     - As above, with the NACK FAULT of the second copy delayed in the
       fabric until more than ``D`` after the first copy left.
     - The message still reports TIMEOUT.
     - not covered by a unit test (``proto_mbx_no_older_sticky``)
   * - 14
     - A mailbox message whose first copy times out and whose resend leaves
       at once, while a foreign message fills the ring. The resend is
       NACKed FULL, and the NACK is taken before its departure report. The
       ring is read, the first copy is enqueued and its ACK is lost. The
       report comes more than ``D`` after the first copy left.
     - The message reports TIMEOUT, not FULL.
     - not covered by a unit test (``proto_mbx_seen_by_age``)
   * - 14
     - A mailbox message whose first copy is NACKed FULL before its resend
       leaves, and whose resend is NACKed FULL at the retry limit.
     - The message reports FULL, and nothing is enqueued.
     - kh_rel ``mbx_full_every_copy``
   * - 19
     - A resend whose NACK FAULT is taken before its departure report.
     - The NACK takes effect when the report is taken, and the packet ends
       FAULT at the retry limit, not TIMEOUT.
     - kh_rel ``drain_nack_before_departure``
   * - 15
     - An ACK of a message's first packet and the final-count event of the
       same message on consecutive cycles.
     - The final count waits for the ACK's write-back, and the message
       completes once with both packets counted.
     - kh_rel ``pipe_no_msg_fwd``
   * - 16
     - A packet linked at its timeout, then a NACK BUSY with a backoff
       shorter than the timeout.
     - The entry is popped and sent again no later than its backoff
       deadline.
     - kh_rel ``pipe_no_link_min``
   * - 17
     - An entry ACKed and left linked, dropped by the wheel in the cycle it
       is allocated again, and its new packet lost.
     - The new packet still times out and is resent.
     - kh_rel ``pipe_no_drop_first``
   * - 18
     - A PROT NACK for one packet of a message while kh_tx assigns the tag of
       the next packet in the same cycle.
     - The final count includes that packet, and the message completes once,
       after that packet is answered or popped.
     - kh_rel ``pipe_final_after_stop``, kh_tx ``stop_around_tag``
   * - 19
     - A WRITE whose first copy waits in the receive buffer. Its resend is
       written and ACKed, and the ACK reaches kh_rel before the resend's
       departure report. The first copy is written after that.
     - The early ACK clears nothing. The packet completes OK no earlier than
       ``D`` after the resend left, after the first copy's write.
     - not covered by a unit test (``proto_write_report_late``)
