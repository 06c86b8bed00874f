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
- a request channel that loses and reorders (and optionally duplicates) and
  delivers within ``W``, and an answer channel that loses and reorders with
  no bound on delay
- ghost state per operation for the checks: completions, mailbox enqueues,
  data written, and the value held at one memory address

The checks are:

- an operation completes at most once, and every operation can still reach its
  end from every state (liveness, which also covers deadlock)
- no copy is sent beyond the retry limit
- a mailbox message is enqueued at most once, and never after its completion
- an OK completion finds the message enqueued, or the written value in memory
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
  once and stops the message in the same write-back.
- owed notices and their hazard, chunk aborts and teardown.

The checks are:

- no entry is in two slot lists, and a busy entry is always on the wheel or
  in the pipeline as a pop, with its linked bit set
- no pop is later than the entry's deadline
- the finished count written back equals the number of entries finished
- a message completes only with no packet of it in flight, at most once
- every message can still complete and every entry can still be freed
  (liveness)

With rumur 2025.02.02, gcc 12 at ``-O2 -mcx16`` and two verifier threads, the
``pipe`` run passes with 2,507,448 states in 204 seconds, most of it in the
single-threaded liveness check. ``pipe_no_msg_fwd`` fails with "message
counter update lost" after a few hundred states.

Run times and state counts
--------------------------

These were measured on an 8-core machine with ``make model`` (that is,
``dv/murphi/run.sh``), rumur 2025.02.02 and gcc 12 at ``-O2 -mcx16``. The
time is the model run alone, taken while synthesis runs loaded the machine.
The last ``make model``, after timer pops and the final count were allowed to
pass a waiting answer in the pipeline model, passed every check in 7 minutes
50 seconds (the largest run, ``pipe``, took 204 seconds). A failing variant
stops at the first counterexample one of its threads finds, so its state
count and sometimes its message change from run to run.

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
     - 485,122
     - 21
   * - ``proto_dedup``
     - pass
     - pass
     - 315,678
     - 17
   * - ``proto_write``
     - pass
     - pass
     - 560,738
     - 22
   * - ``proto_read``
     - pass
     - pass
     - 1,166,500
     - 50
   * - ``proto_write_no_drain``
     - fail
     - newer write data overwritten
     - 24,925
     - 0
   * - ``proto_mbx_no_drain``
     - fail
     - mailbox message enqueued after its completion
     - 4,325
     - 0
   * - ``proto_mbx_short_drain``
     - fail
     - mailbox message enqueued after its completion
     - 6,369
     - 0
   * - ``proto_write_no_hold_drop``
     - fail
     - newer write data overwritten
     - 15,758
     - 0
   * - ``proto_write_no_resend_hold``
     - fail
     - resend read the source after completion
     - 783
     - 0
   * - ``proto_dedup_no_pending_way``
     - fail
     - no free dedup way for a delivered message
     - 1,569
     - 0
   * - ``proto_dedup_no_way_margin``
     - fail
     - mailbox message enqueued twice
     - 200,503
     - 3
   * - ``proto_mbx_no_pending_keep``
     - fail
     - no free dedup way for a delivered message
     - 20,544
     - 0
   * - ``proto_mbx_no_sweep_margin``
     - fail
     - mailbox message enqueued twice
     - 93,210
     - 1
   * - ``proto_mbx_no_stop_at_depart``
     - fail
     - mailbox message enqueued twice
     - 18,527
     - 0
   * - ``proto_mbx_no_inc_echo``
     - fail
     - answer for an entry that never sent
     - 11,496
     - 0
   * - ``proto_read_one_inc``
     - fail
     - stale READ_RESP placed in a newer read
     - 586
     - 0
   * - ``proto_read_no_close_drained``
     - fail
     - stale READ_RESP placed in a newer read
     - 598
     - 0
   * - ``proto_mbx_no_rx_quiet``
     - fail
     - mailbox message enqueued twice
     - 55,876
     - 1
   * - ``proto_write_no_tx_quiet``
     - fail
     - newer write data overwritten
     - 13,774
     - 0
   * - ``proto_mbx_no_nack_unknown``
     - fail
     - NACK status for a message that was enqueued
     - 72,263
     - 1
   * - ``pipe``
     - pass
     - pass
     - 2,507,448
     - 204
   * - ``pipe_no_msg_fwd``
     - fail
     - message counter update lost
     - 991
     - 0
   * - ``pipe_no_link_min``
     - fail
     - timer popped an entry after its deadline
     - 6,657
     - 0
   * - ``pipe_no_drop_first``
     - fail
     - busy entry off the timer wheel
     - 1,358
     - 0

What the models leave out
-------------------------

- Two of our own mailbox messages with resets did not finish in five minutes
  (15 million states explored). Without resets the run was stopped at 200
  seconds with 21 million states and the queue still growing. The mailbox
  configuration therefore has one own message and one foreign one, so FULL
  and BUSY come from the foreign message.
- A duplicating fabric with two writes did not finish in five minutes (9
  million states explored). Duplication is switched off in every run, and
  copies come only from retransmission. Note that if the fabric could copy a
  packet, rule 1 would have to apply to every packet, not only to resent
  ones.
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

#. A packet that was sent more than once, or whose last copy is unanswered
   when it fails, does not finish until more than ``W + H + M`` cycles after
   its last copy left, where ``M`` bounds the time from accept to a visible
   memory write. The bound is strict, because a write that completes in the
   same cycle as the completion is posted can still be seen after it. This
   applies to MBX and READ_RESP as well as WRITE (``RULE_DRAIN``).
#. A receiver drops without an answer a WRITE or MBX packet whose accept
   decision comes more than ``H`` cycles after its head arrived
   (``RULE_HOLD_DROP``).
#. An ACK that arrives while a resend is requested but has not departed is
   remembered. The entry finishes when that copy departs (then rule 1 counts
   from its departure) or when the resend is cancelled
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
#. A mailbox packet that was sent more than once and fails on a NACK reports
   TIMEOUT, because an earlier copy may have been enqueued. An ACK that
   arrives before the completion is posted turns any failure into OK
   (``RULE_NACK_UNKNOWN``).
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
