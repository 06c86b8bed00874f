kh_mbx mailbox receive unit
===========================

``kh_mbx`` takes mailbox packets from ``kh_fmt``, decides for each one whether
it is dropped, answered or enqueued, writes accepted messages into the
destination VI's ring with one 64-byte burst, and answers once the published
tail has passed the slot. Every per-VI word and every dedup way sits in a
``kh_ram_ecc_1r1w`` with ``OUT_REG`` 0. Only ``ENABLE`` and one
written-since-reset bit per VI stay in flops, 512 flops in the large build.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kh_mbx``
     - packet buffer, candidate and decision stages, pointer copies of
       undecided packets, teardown state, sub-block wiring
   * - ``kh_mbx_ctx``
     - context copy (``PDID``, ``ASID``, ``MBX_BASE``, ``MBX_LOG2``, 79 bits
       per VI), ``ENABLE`` and written bits, context write merge
   * - ``kh_mbx_ptr``
     - ring pointer RAMs, their forwarding, ``MBX_HEAD`` and ``MBX_TAIL``
   * - ``kh_mbx_dedup``
     - four way RAMs (``NUM_DEDUP / 4`` entries of 93 bits), lookup compare,
       clear after reset, age sweep, poison clear
   * - ``kh_mbx_poison``
     - sets held busy after an uncorrectable way
   * - ``kh_mbx_pend``
     - 32-entry flop table of accepted messages: slot write state, in-order
       publication, rollback and the pending dedup entries
   * - ``kh_mbx_wr``
     - payload per buffer slot, slot address stage, AW, 16-beat W queue
   * - ``kh_mbx_ans``
     - answer FIFO and its sources, fault log FIFO, counters
   * - ``kh_mbx_quiet``
     - quiet period after reset
   * - ``kh_mbx_ecc``
     - the ``o_ecc`` report

Pipeline
--------

A packet is two flits. The head flit takes one of four buffer slots and
starts its reads in the same cycle: the dedup set, the context word, and the
head and reserved tail words of its VI. The set is
``(index ^ gen ^ src_node ^ inc) mod (NUM_DEDUP / 4)``. The words return
corrected in the next cycle and are kept with the slot. Each way is reduced
to two bits:

- match: valid, the same key, and an age at the packet's head arrival of at
  most ``LIFETIME``
- held: unreadable, or valid with an age at the time of the read of at most
  ``LIFETIME + RX_HOLD``

A way that is not held is free for a new message. An entry between ``L`` and
``L + H`` therefore no longer hits but still fills its way, because a copy
stamped earlier can still be waiting upstream. The way chosen at accept is
written at delivery, and by then the old entry is only older. ``L + H`` is
registered, so a change of either register reaches the compare one cycle
later.

Until a packet is decided, every write of its VI's context, head or reserved
tail word also goes into the packet's copy, so the copy is the word as it
stands. The candidate stage loads the next packet to decide every cycle from
these copies, ``ENABLE``, the pending table and the poison table, so the
decision stage needs only the CRC verdict and is made in the verdict cycle.
After an accept the candidate stage skips one cycle, so the next decision
sees the new reserved tail and pending entry. This sets the rate at one
accepted packet every two cycles, which is the rate of two-flit packets on
the input.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle
   * - head flit taken, dedup, context and pointer reads
     - t - 1
   * - tail flit taken, words kept with the slot
     - t
   * - candidate stage loaded
     - t + 1
   * - CRC verdict (from ``kh_fmt``), accept decision, reserved tail
       written, pending entry made
     - t + 2
   * - slot address register
     - t + 3
   * - ``o_aw_valid`` and ``o_w_valid``
     - t + 4

The RX latency budget is 10 cycles. With a verdict one cycle after the tail,
or after a one-flit packet, the decision waits a cycle for the candidate
stage.

The decision takes the first rule that applies, in this order: bad verdict
(discarded without a count), quiet period, hold bound, NACK PROT (disabled,
torn down, unreadable context or pointer word, PDID mismatch), NACK BUSY for
a poisoned set, dedup hit on a delivered entry (ACK again), dedup hit on a
pending entry (dropped), NACK BUSY (four ways held or VI recovering), NACK
FULL, accept.

Ring pointers
-------------

The pointers are split by event stream, because each RAM has one write port
and an accept, a publication and a head write can each hit a different VI in
one cycle.

.. list-table::
   :header-rows: 1

   * - RAM
     - Written by
     - Read by
   * - head, register copy
     - ``MBX_HEAD`` write, zeroing
     - register path
   * - head, packet copy
     - ``MBX_HEAD`` write, zeroing
     - head flit
   * - reserved tail
     - accept, rollback, zeroing
     - head flit
   * - published tail
     - publication, zeroing
     - register path

Every datapath update is a whole-word write of a value already known, so no
update needs a read of its own:

- An accept writes the packet's reserved tail copy plus one.
- A publication writes its message's slot number plus one. The pending entry
  keeps the slot number from the accept, and publication is in ring order.
- A rollback writes the slot number of the oldest NACKed message. Rollback
  NACKs go youngest first, so the last one, which carries the rollback, holds
  the published tail.

The head is kept twice so that the register path and the head flit each have
a read port, and neither waits for the other.

A context write that enables the VI, or is the first to its line since
reset, writes zero to all four pointer words in its merge cycle. Reads of a
VI whose line was never written return zero through the written bit, and
their check bits are ignored.

Port priority and hazards
~~~~~~~~~~~~~~~~~~~~~~~~~

Reads never conflict: head flit reads and register reads use different RAMs,
and the context RAM holds head flits off for the one cycle a context write
reads it. Writes are ordered as follows:

- A zeroing write takes every pointer RAM. It comes two cycles after its
  register beat, like a head write, and the register bus carries one beat
  per cycle, so the two never meet. Decisions, publications and rollbacks
  wait that one cycle.
- A rollback waits for a cycle without an accept. They cannot concern the
  same VI, because a VI with doomed messages answers BUSY.
- A decision waits in the cycle after a register access finds an
  uncorrectable word, so only one VI is disabled per cycle.

A read returns the word as it stood before its own cycle's write, so each
RAM keeps its last write and a read compares that write's VI (forward depth
one, for ``OUT_REG`` 0). A write in the return cycle reaches the packet's
copy directly. These cases are covered:

- Two messages of one VI accepted back to back: the first accept writes the
  second packet's copy in its cycle, and the skipped candidate cycle lets the
  second decision see it.
- A publication meeting an accept: different RAMs, both written.
- A rollback: it reaches the copies of undecided packets like an accept, and
  those packets answer BUSY until the rollback is done.
- ``MBX_HEAD`` write and an accept of the same VI: different RAMs. The write
  requested in cycle q is decided at q + 1 and written at q + 2, and the
  candidate load at q + 2 takes it from the write. So every decision from
  q + 3 on uses the new head. A decision that misses it sees an older head,
  which can only refuse, never overfill.
- A teardown in the cycle of a decision: the decision answers NACK PROT from
  the pulse cycle, and a head write of that cycle still lands.

At one packet every two cycles the reserved tail takes one accept per two
cycles and the published tail one publication per accept, each on its own
write port. Nothing in the steady flow waits, and the only waits are one
cycle per zeroing context write and per rollback that meets an accept.
``same_vi_back_to_back`` checks that 40 packets of one VI are taken within
84 cycles.

Register path
~~~~~~~~~~~~~

An ``MBX_HEAD`` or ``MBX_TAIL`` access reads the register copy of the head
and the published tail in its request cycle q. At q + 1 the words are
forwarded from the head write of that cycle and the last write of each RAM,
a write is merged under its byte strobes and range-checked, and the answer
is registered for q + 2. The head write is committed at q + 1 and reaches
the RAMs at q + 2, so a following access to the same VI sees it.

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

SECDED
------

Reports
~~~~~~~

``o_ecc`` is registered. It counts the corrected and uncorrectable reads of
each cycle whose data is used:

- context and pointer words of a decided packet with a good CRC, outside the
  quiet period and hold bound, whose VI was enabled (a word of a disabled VI
  is not trusted and reports nothing)
- dedup ways of such a packet that also passed the PROT checks
- register reads of an enabled VI
- the context read of a context write merge

The sweep reads the ways in idle cycles but reports nothing, because it would
count one bad bit again on every pass. It never clears a way it cannot read.

Up to ten corrected reads can fall in one cycle (three words and four ways
of a decision, two register-path words and a merge read), and the field
holds 7. We carry the rest into the following cycles rather than widen the
report that every unit shares. The carry is bounded as follows:

- a cycle without a decision brings at most three reads, so the carry drains
  by at least four,
- a cycle with a decision adds at most three to it,
- good verdicts come at least two cycles apart (a mailbox packet is two
  flits) and at most four packets wait in the buffer, so decisions can run
  back to back for at most nine cycles.

The carry therefore stays within ``3 * (2 * 4 + 1)`` = 27, which
``a_carry_bound`` checks, and every read is reported within five cycles of
its own report cycle. Uncorrectable
reads need no carry. A decision with a bad word uses none of its ways, so at
most six fall in one cycle (``a_uncorrected_fits``).

One uncorrectable read per cycle is named, in this order: register path,
packet words, dedup way, context merge.

.. list-table::
   :header-rows: 1

   * - RAM
     - Code
     - Index
     - Action on an uncorrectable read
   * - context copy
     - ``0x28``
     - VI
     - packet NACK PROT, ``ENABLE`` cleared, ``disable_vi``
   * - pointer words (all four RAMs)
     - ``0x29``
     - VI
     - packet NACK PROT or register access ``err`` with zero data,
       ``ENABLE`` cleared, ``disable_vi``
   * - dedup way n
     - ``0x2A + n``
     - set
     - set poisoned, NACK BUSY
   * - context copy, read by a merge
     - ``0x28``
     - VI
     - the write merges into zeros and goes ahead, no teardown

``ENABLE`` is cleared in the decision cycle, and the unpublished messages of
the VI are doomed as by a teardown. The next packet of the VI answers PROT
through the disabled VI, so the error is reported once. A word rewritten
while a packet waits (an accept, a head write, a context write) replaces the
packet's copy and its verdict.

Poisoned sets
~~~~~~~~~~~~~

A decided lookup that finds an unreadable way answers NACK BUSY, never takes
the message as new, and enters the set with its bad ways and the current
time into a table of four entries. Every message that maps to a held set
gets NACK BUSY. Once the entry is older than ``L + H``, judged by the same
compare as the dedup ages, the bad ways are written invalid and the entry is
freed. A copy of the lost entry can no longer be in flight by then, because
the sender stops retrying before ``L`` and the receiver drops what it held
past ``H``.

- A delivery into a held set rewrites its way whole, so that way leaves the
  entry's clear.
- A newly bad way in a held set restarts the entry's lifetime. Lookups that
  find only ways already held leave it alone.
- A fifth bad set finds the table full and is not held. Its own lookups still
  read the bad way and answer BUSY, and the first lookup after an entry frees
  holds it. So a set that cannot be read never takes a message, whatever the
  table holds.

Publication and rollback
------------------------

Each entry holds a vector of the older unpublished entries of its VI. An entry
whose write has a good B response and whose vector is empty is the oldest of
its VI, so it is published: the published tail is written with its slot
number plus one, its dedup way is written with its head arrival as
timestamp, and its ACK is queued. One entry is published per cycle.

A faulted B response marks every unpublished entry of its VI as doomed. A
doomed VI counts as recovering, so new packets to it get NACK BUSY. A message
accepted in the cycle of the fault is doomed as well. Once no doomed entry of
the VI still waits for a B response, the doomed entries are NACKed one per
cycle, youngest first, and removed. The last one writes its slot number into
the reserved tail. A log record (type ``MBX_FAULT``) is written for each
faulted B response.

A teardown, or an uncorrectable context or pointer word, dooms the VI's
unpublished entries the same way and marks them killed. Killed entries are
NACKed PROT instead of FAULT, and none is published.

Answers share one 4-entry FIFO. Decision answers go first, then publication
ACKs, then rollback NACKs.

Buffer and pending table
------------------------

``o_rx_ready`` is high inside a packet and, between packets, only while a
buffer slot is free, the pending table has an entry for every undecided
packet plus one, and no context write holds the context RAM read port. So an
accept never waits for a table entry, and a packet whose head has been taken
is never refused. A slot is freed in order once its decision has no write,
or once its beat has been queued and its AW taken. The count of used table
entries is a register, loaded each cycle from the entries that stay plus the
accept and less the rollback NACK of that cycle.

kh_mbx_wr copies the beat of each accepted slot, in slot order, into a W
queue of 16 beats. The oldest slot offers its AW once its beat is queued and
its line address is known. The memory port sends W in AW order, so a beat can wait in the queue
behind the beats of a long bulk write while the buffer takes new packets and
their AWs go out.

The pending table has 32 entries, one for each write the memory port can
hold outstanding. An entry is made at accept and holds the message key, set,
way, slot number, answer fields and head arrival time. Its slot write uses
the entry index as the memory tag. It leaves the table when its rollback
NACK is sent, or when it has been delivered and every lookup that was in
flight at its delivery write has been decided. The second rule keeps a
delivered message visible to a lookup whose RAM read began before the write.

Context writes
--------------

A context write reads its line in the cycle after the request, and head
flits are held off for that cycle. One cycle later the line is merged under
the byte strobes and written back, ``ENABLE`` is updated in its flop, and the
pointer words are zeroed if the write enables the VI or is the first to the
line. A line never written since reset reads as zero. A partial write onto a
line that cannot be read merges into zeros, and software must write the
whole line again. The VI's ``ENABLE`` and written bits are picked from their
256-bit vectors in the read cycle, with that cycle's updates applied, and
registered for the merge, so the zeroing decision does not wait for the
select.

- A read issued in the cycle of a write to the same line returns the written
  line from a bypass register.
- Undecided packets of the VI take the merged line in the write cycle.
  Decided packets keep their copy, which is safe because a VI can be written
  only while it is disabled and drained.

Dedup table upkeep
------------------

After reset the unit writes every set invalid, one set per cycle, and the
quiet output stays high until this clear is done. Lookups made during the
clear are dropped as quiet, so their unwritten ways are never judged. The
sweep then reads sets in cycles in which no head flit is offered and clears
readable ways older than ``LIFETIME + RX_HOLD``. An offered head flit reads
its set whether or not ``o_rx_ready`` takes it, because the read address
drives all 64 way macros of the large build and must not wait for the
ready logic. A clear is skipped when the way is held by
a pending entry or its write port is taken by a delivery or a poison clear,
and the same set is read again. A poison clear waits while a delivery takes
one of its ways.

Quiet period and teardown
-------------------------

``o_quiet`` is high from reset until ``LIFETIME`` cycles after the first
cycle in which ``lifetime_written`` is seen, and while the dedup table is
being cleared. Every mailbox packet decided meanwhile is dropped and counted
(``MBX_QUIET_DROP``).

A teardown pulse makes every packet of that VI get NACK PROT from the pulse
cycle on. Slot writes already accepted complete, and their messages are
NACKed PROT once every write of the VI has its B response. ``o_td_busy`` is
high until the VI has no unpublished entry.

Verification
------------

The unit testbench is ``dv/tests/unit/mbx``. It drives the ports each cycle
from Python models of the ``kh_fmt`` source (verdict two cycles after the
tail), the memory client (AW and W back-pressure, B responses out of order
after a random delay, or held and released by the test, with faults on chosen
slots) and the answer sink (random back-pressure). A scoreboard written from
the interface specification checks every slot address and image, that each
ACK follows the publication of its slot, exactly-once delivery, an ACK or
NACK FAULT for every slot written, and NACK PROT for every message a
teardown catches unpublished. SECDED errors are injected by flipping bits in
the behavioural array behind a ``kh_ram_ecc_1r1w``, and the tests check
``o_ecc`` against the rules above.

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
     - 40 back-to-back packets from two senders, last flit to AWVALID on
       every packet (also run on the large build)
   * - ``same_vi_back_to_back``
     - 40 back-to-back packets to one VI, slots in order, last flit to
       AWVALID on every packet (also run on the large build)
   * - ``aw_ahead_of_held_w``
     - eight packets with ``i_w_ready`` held low, every AW taken within the
       budget before any W beat, then data in AW order
   * - ``head_write_meets_accept``
     - an ``MBX_HEAD`` write that frees the slot a message needs, at eight
       cycles around its decision, the outcome against the q + 3 rule and
       both updates kept
   * - ``teardown_meets_accept_and_head``
     - teardown pulse and head write of one VI at seven cycles around a
       decision, with an earlier accepted message outstanding: every message
       NACK PROT, then the VI enabled again starts at slot 0
   * - ``hold_bound``
     - a packet held past ``RX_HOLD`` is dropped
   * - ``quiet_period``
     - drops before and during the quiet period, accept after it
   * - ``teardown_drain``
     - NACK PROT after teardown, busy until the slot write drains, NACK PROT
       for the message accepted before it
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
   * - ``ecc_single_bit``
     - one flipped bit in the context, both head copies, both tails and each
       dedup way: counted once, answers, slots and pointers unchanged
   * - ``ecc_double_bit_packet_path``
     - two flipped bits in the context, head or reserved tail word of a VI
       with an accepted message outstanding: NACK PROT, one report with code
       and VI and ``disable_vi``, the outstanding message NACK PROT, no write
   * - ``ecc_double_bit_register_path``
     - two flipped bits in the register head copy and in the published tail:
       ``err`` with zero data, one report, later packets NACK PROT
   * - ``ecc_double_bit_dedup_way``
     - two flipped bits in each way of a set holding a delivered message: the
       copy and a new message get NACK BUSY with a report per lookup, no
       second write, BUSY still just before ``L + H`` and the set taken after
   * - ``poison_delivery_and_clear``
     - a pending message whose way goes bad is delivered into the poisoned
       set, and the later clear of the poison leaves its way alone: the slot
       is written once and the message ACKed once
   * - ``ecc_corrected_pileup``
     - a decision that corrects its three words and four ways in the cycle
       a register read corrects both pointer words of its VI: all nine
       corrected reads counted, the message ACKed
   * - ``proto_*``
     - the protocol model counterexamples below

Seven counterexamples of the protocol model concern the receiver, and each
has a test. A test written for a counterexample is named after its model
variant and uses ``L = 400`` and ``H = 300`` where ages matter. The remaining
mailbox counterexamples (retry stop, drain, and the sender's handling of
answers) belong to the sending side.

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

All tests pass on the small build, and ``burst_latency`` and
``same_vi_back_to_back`` also pass on the large build. The worst latency from
the last flit to AWVALID that they log under ``make test`` is 4 cycles in
both, against the budget of 10.

Known limits
------------

- A pending entry that is delivered counts as a dedup hit regardless of its
  age. It is held only until the lookups in flight have been decided, so this
  matters only when ``LIFETIME`` is shorter than a slot write's latency.
- A context merge read that cannot be read and a full-strobe write report the
  error although the old line is not used.
