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
     - per-VI context copy (``ENABLE``, ``PDID``, ``ASID``, ``MBX_BASE``,
       ``MBX_LOG2``), ``MBX_HEAD``, reserved tail, published tail, register bus
   * - ``kh_mbx_dedup``
     - four way RAMs (``kh_ram_1r1w``, ``NUM_DEDUP / 4`` entries of 93 bits
       each), lookup compare, clear after reset, age sweep
   * - ``kh_mbx_pend``
     - 32-entry flop table of accepted messages: slot write state, in-order
       publication, fault rollback and the pending dedup entries

Pipeline
--------

A packet is two flits. The head flit takes one of four buffer slots and starts
the dedup lookup in the same cycle. The set is ``(index ^ gen ^ src_node ^
inc) mod (NUM_DEDUP / 4)``. The four ways return the next cycle, and each way
is reduced to a live bit (valid, and age at the packet's head arrival at most
``LIFETIME``) and a match bit, which are kept with the slot.

The candidate stage loads the next packet to decide every cycle from committed
state: the context and ring pointers of its VI, the pending table (key hit,
ways held in its set, recovery of its VI) and the way bits. The decision stage
then needs only the CRC verdict, so the decision is made in the verdict cycle.
After an accept, the candidate stage skips one cycle so that the next decision
sees the new reserved tail and pending entry without a forwarding path. This
sets the rate at one accepted packet every two cycles, which is the rate of
two-flit packets on the input.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle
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
BUSY (set full or VI recovering), NACK FULL, accept.

Buffer, pending table and ready
-------------------------------

``o_rx_ready`` is high inside a packet and, between packets, only while a
buffer slot is free and the pending table has an entry for every undecided
packet plus one. So an accept never waits for a table entry, and a packet whose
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

Dedup table upkeep
------------------

After reset the unit writes every set invalid, one set per cycle, and the
quiet output stays high until this clear is done. Lookups made during the
clear are dropped as quiet. The sweep then reads sets in cycles without a
lookup and clears ways older than ``LIFETIME + RX_HOLD``. A clear is skipped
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

All tests pass on the small build, and ``burst_latency`` also passes on the
large build. The worst measured tail-to-AW latency in ``burst_latency`` is 4
cycles.

Known limits
------------

- The per-VI context and ring pointers are flops (about 45,000 in the large
  build). A RAM holding the context fields would need a forwarding path from
  the register bus.
- The dedup RAMs are plain ``kh_ram_1r1w`` without SECDED.
- A pending entry that is delivered counts as a dedup hit regardless of its
  age. It is held only until the lookups in flight have been decided, so this
  matters only when ``LIFETIME`` is shorter than a slot write's latency.
