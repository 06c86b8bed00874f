kh_mbx mailbox receive unit
===========================

``kh_mbx`` takes mailbox packets from ``kh_fmt``, decides for each one whether
it is dropped, answered or enqueued, writes accepted messages into the
destination VI's ring with one 64-byte burst, and answers once the published
tail has passed the slot. The unit is split into four files:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kh_mbx``
     - packet buffer, candidate and decision stages, slot address stage,
       write port, answer and log FIFOs, quiet period, counters
   * - ``kh_mbx_ctx``
     - per-VI context copy (``PDID``, ``ASID``, ``MBX_BASE`` and ``MBX_LOG2``
       in a ``kh_ram_1r1w`` of ``NUM_VI`` lines of 79 bits, ``ENABLE`` in
       flops), ``MBX_HEAD``, reserved tail, published tail, register bus
   * - ``kh_mbx_dedup``
     - four way RAMs (``kh_ram_1r1w``, ``NUM_DEDUP / 4`` entries of 93 bits
       each), lookup compare, clear after reset, age sweep
   * - ``kh_mbx_pend``
     - 32-entry flop table of accepted messages: slot write state, in-order
       publication, fault rollback and the pending dedup entries

Pipeline
--------

A packet is two flits. The head flit takes one of four buffer slots and starts
two reads in the same cycle: the dedup set and the context line of its VI. The
set is ``(index ^ gen ^ src_node ^ inc) mod (NUM_DEDUP / 4)``. The four ways
return the next cycle, and each is reduced to two bits that are kept with the
slot:

- match: valid, the same key, and an age at the packet's head arrival of at
  most ``LIFETIME``
- held: valid, and an age at the time of the read of at most
  ``LIFETIME + RX_HOLD``

A way that is not held is free for a new message. An entry between ``L`` and
``L + H`` therefore no longer hits but still fills its way, because a copy
stamped earlier can still be waiting upstream. The way chosen at accept is
written at delivery, and by then the old entry is only older. ``L + H`` is
registered, so a change of either register reaches the compare one cycle
later.

The candidate stage loads the next packet to decide every cycle: ``ENABLE``
and the ring pointers of its VI, the context fields kept with the slot, the
pending table (key hit, ways held in its set, recovery of its VI) and the way
bits. The decision stage
then needs only the CRC verdict, so the decision is made in the verdict cycle.
After an accept, the candidate stage skips one cycle so that the next decision
sees the new reserved tail and pending entry without a forwarding path. This
sets the rate at one accepted packet every two cycles, which is the rate of
two-flit packets on the input.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle
   * - head flit taken, dedup set and context line read
     - before t
   * - tail flit taken
     - t
   * - CRC verdict (from ``kh_fmt``)
     - t + 1 to t + 2
   * - accept decision, slot reserved, pending entry made
     - verdict cycle
   * - slot address register
     - decision + 1
   * - ``o_aw_valid`` and ``o_w_valid``
     - decision + 2, at most t + 4

The decision takes the first rule that applies, in this order: bad verdict
(discarded without a count), quiet period, hold bound, NACK PROT, dedup hit on
a delivered entry (ACK again), dedup hit on a pending entry (dropped), NACK
BUSY (four ways held or VI recovering), NACK FULL, accept.

Buffer, pending table and ready
-------------------------------

``o_rx_ready`` is high inside a packet and, between packets, only while a
buffer slot is free, the pending table has an entry for every undecided
packet plus one, and no context write holds the context RAM read port. So an accept never waits for a table entry, and a packet whose
head has been taken is never refused. A slot is freed in order once its
decision has no write, or once its AW and W have both been taken.

The pending table has 32 entries, one for each write the memory port can hold
outstanding. An entry is made at accept and holds the message key, set, way,
answer fields and head arrival time. Its slot write uses the entry index as
the memory tag. It leaves the table when its rollback NACK is sent, or when it
has been delivered and every lookup that was in flight at its delivery write
has been decided. The second rule keeps a delivered message visible to a
lookup whose RAM read began before the write.

Publication and rollback
------------------------

Each entry holds a vector of the older unpublished entries of its VI. An entry
whose write has a good B response and whose vector is empty is the oldest of
its VI, so it is published: the published tail advances by one, its dedup way
is written with its head arrival as timestamp, and its ACK is queued. One
entry is published per cycle.

A faulted B response marks every unpublished entry of its VI as doomed. A
doomed VI counts as recovering, so new packets to it get NACK BUSY. A message
accepted in the cycle of the fault is doomed as well. Once no doomed entry of
the VI still waits for a B response, the doomed entries are NACKed FAULT one
per cycle and removed, and the last one sets the reserved tail back to the
published tail. A log record (type ``MBX_FAULT``) is written for each faulted
B response.

Answers share one 4-entry FIFO. Decision answers go first, then publication
ACKs, then rollback NACKs.

Context writes
--------------

A context line write is applied in two steps. In the cycle after the request
the RAM line is read, and head flits are held off for that cycle because the
read port is taken. One cycle later the line is merged with the write data
under its byte strobes and written back, ``ENABLE`` is updated in its flop
and, on a rising ``ENABLE``, the ring pointers are cleared. So a context write
commits two cycles after its request.

Two hazards are covered around the write:

- A read issued in the cycle of a write to the same VI returns the written
  line from a bypass register. This serves both a second context write to the
  same line on the next cycle and a head flit taken in the write cycle.
- Packets of the VI that have read their line but are not yet decided take
  the merged line in the write cycle. Decided packets keep their copy, which
  is safe because a VI can be written only while it is disabled and drained.

A line that has not been written since reset reads as zeros, through a flop
per VI, so partial writes after reset merge onto zeros as the flops used to.

Dedup table upkeep
------------------

After reset the unit writes every set invalid, one set per cycle, and the
quiet output stays high until this clear is done. Lookups made during the
clear are dropped as quiet. The sweep then reads sets in cycles without a
lookup and clears ways older than ``LIFETIME + RX_HOLD``, the same bound that
frees a way for a new message. A clear is skipped
when the way is held by a pending entry or its write port is taken by a
delivery, and the same set is read again.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Access
     - Notes
   * - ``MBX_HEAD``
     - read, write
     - byte strobes apply. A new head outside the range from the head to the
       published tail (modulo ``2^32``) answers ``err`` (reason 9) and is
       not written.
   * - ``MBX_TAIL``
     - read
     - published tail

The response comes two cycles after the request. The write is committed in
the first of those cycles. The full check uses the head as it stood when the
packet's candidate stage was loaded, one cycle before the decision. A head
write can only free slots, so this is never less strict.

Quiet period and teardown
-------------------------

``o_quiet`` is high from reset until ``LIFETIME`` cycles after the first
cycle in which ``lifetime_written`` is seen, and while the dedup table is
being cleared. Every mailbox packet decided meanwhile is dropped and counted
(``MBX_QUIET_DROP``).

A teardown pulse makes every packet of that VI get NACK PROT from the pulse
cycle on. Slot writes already accepted complete normally and are published and
ACKed. ``o_td_busy`` is high until the VI has no unpublished entry.

Verification
------------

The unit testbench is ``dv/tests/unit/mbx``. It drives the ports each cycle
from Python models of the ``kh_fmt`` source (verdict two cycles after the
tail), the memory client (AW and W back-pressure, B responses out of order
after a random delay, or held and released by the test, with faults on chosen
slots) and the answer sink (random back-pressure). A scoreboard written from
the interface specification checks every slot address and image, that each
ACK follows the publication of its slot, exactly-once delivery, and an ACK or
NACK FAULT for every slot written.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``ring_wrap_full_and_head``
     - ring wrap, NACK FULL, ``MBX_HEAD`` range check, ``MBX_TAIL``
   * - ``protection``
     - disabled VI and PDID mismatch
   * - ``duplicates``
     - retry of a delivered message (ACK again, no write) and of a pending
       one (no answer)
   * - ``set_full_with_pending``
     - two messages back to back into a set with three live entries
   * - ``retry_races_delivery``
     - a retry whose lookup races the delivery of its original, at eleven
       offsets of the B response
   * - ``fault_after_later_response``
     - B responses out of order, slot 0 faults after slot 1 has completed
   * - ``fault_in_middle``
     - fault on the middle of three outstanding writes with the third still
       out, NACK BUSY while recovering
   * - ``burst_latency``
     - 40 back-to-back packets from two senders, tail to AW at most 4 cycles
       on every packet (also run on the large build)
   * - ``hold_bound``
     - a packet held past ``RX_HOLD`` is dropped
   * - ``quiet_period``
     - drops before and during the quiet period, accept after it
   * - ``teardown_drain``
     - NACK PROT after teardown, busy until the slot write drains
   * - ``random_traffic_and_reset``
     - random traffic to three VIs with duplicates, bad verdicts, faults and
       head writes, reset in mid-traffic and a head flit taken in the first
       cycle after reset
   * - ``way_free_after_margin``
     - four ways aged between ``L`` and ``L + H`` give NACK BUSY to a new
       message and to a copy of one of them, one way past ``L + H`` takes
       exactly one message, and a copy of an entry between ``L`` and
       ``L + H`` is a new message whose old way stays held
   * - ``context_write_under_traffic``
     - a whole-line write, a PDID write and an ``ENABLE`` write to one VI on
       consecutive cycles, at four placements in a stream that mixes in an
       enabled VI, and four times with packets waiting undecided behind a
       full answer FIFO
   * - ``proto_*``
     - the protocol model counterexamples below

Seven counterexamples of the protocol model concern the receiver, and each
has a test. New tests are named after their model variant and use ``L = 400``
and ``H = 300`` where ages matter. The remaining mailbox counterexamples
(retry stop, drain, and the sender's handling of answers) belong to the
sending side.

.. list-table::
   :header-rows: 1

   * - Model variant
     - Test
     - Case
   * - ``proto_dedup_no_pending_way``
     - ``set_full_with_pending``
     - a pending entry counts as a held way
   * - ``proto_dedup_no_way_margin``
     - ``proto_dedup_no_way_margin``
     - a foreign message delivered past the original's ``L`` takes the empty
       way, and a copy stamped at ``L - 1`` is ACKed again
   * - ``proto_mbx_no_pending_keep``
     - ``retry_races_delivery``
     - a copy whose RAM read races the delivery write
   * - ``proto_mbx_no_sweep_margin``
     - ``proto_mbx_no_sweep_margin``
     - a copy stamped at ``L - 1`` and decided ``H - 15`` cycles later, with
       the sweep passing the set meanwhile, is ACKed again
   * - ``proto_mbx_no_rx_quiet``
     - ``proto_mbx_no_rx_quiet``
     - a resend after a receiver reset is dropped in the quiet period
   * - ``proto_mbx_no_inc_echo``
     - ``proto_mbx_no_inc_echo``
     - a new incarnation with the same index and generation is a new
       message, and every answer echoes its packet's incarnation
   * - ``proto_mbx_no_nack_unknown``
     - ``proto_mbx_no_nack_unknown``
     - a resend faults and is NACKed FAULT, then the first copy is taken
       into the same slot and ACKed

All tests pass on the small build, and ``burst_latency`` also passes on the
large build. The worst measured tail-to-AW latency in ``burst_latency`` is 4
cycles. We also ran the suite on copies of the RTL with one fault each, and
every fault was caught: a way freed at ``L`` (the previous design, caught by
``way_free_after_margin`` and ``proto_dedup_no_way_margin``), a sweep at
``L`` (``way_free_after_margin`` and ``proto_mbx_no_sweep_margin``), and no
context forwarding, no bypass or no head hold-off
(``context_write_under_traffic``).

Known limits
------------

- The ring pointers (``MBX_HEAD``, reserved and published tail) stay in
  flops, about 25,000 in the large build, because they are read and updated
  on every accept.
- The dedup and context RAMs are plain ``kh_ram_1r1w`` without SECDED.
- A pending entry that is delivered counts as a dedup hit regardless of its
  age. It is held only until the lookups in flight have been decided, so this
  matters only when ``LIFETIME`` is shorter than a slot write's latency.
