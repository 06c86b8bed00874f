Test plan
=========

The top-level tests run two ``kh_nic`` instances of the small build, joined by
the fabric model, each with its own host port and memory model with SMMU. Both
instances are checked against the transaction-level model ``khmodel``
(``dv/model``), which is written from the interface specification alone. The
testbench feeds the model what it sees: host stores and loads, every packet
sent and delivered on the fabric, and every slot write with its B response.
The model answers with the expected response of each access, the expected
head and payload of each packet, the answer that each received packet must
get, and the end state of channels, memory, mailbox rings and counters.

Model
-----

We model end states and events, not cycles. The model keeps the register map
and access rules, the packetizer channels, the per-VI mailbox rings with the
dedup table, and the sender's tracking of each tag. Timers are judged as
windows: a resend must not leave before its timeout or backoff has run, and
it is flagged when it has not left well after. The receive side follows the
order of checks in the specification (framing, CRC, opcode, length, node, VI)
and then the mailbox steps in order (quiet period, PROT, dedup, BUSY, FULL,
accept).

Mailbox messages are matched to slot writes by their contents, so every
payload in a test is unique. A message is published, and its ACK expected,
only when the model's tail passes its slot. An ACK that leaves before then is
an error. A slot fault makes the model wait for every outstanding slot write
of the mailbox, then expect NACK FAULT for each message past the tail.

The RDMA part of the model parses every packet as its sender put it on the
link, before any corruption by the fabric, and keeps the attempts sent of
each tag. Each ACK is matched to the copy that it answers, and an ACK of an
attempt that was never sent is an error. Only the first ACK of a tag proves
that a WRITE packet's data is visible, so a late or duplicate ACK never moves
the time by which a CQ record may be written.

We hold ``DB_HEAD`` between two bounds, because the NIC moves it some
cycles after the descriptor reads return. The lower bound moves on evidence
that the NIC has passed a descriptor (a ``DB_HEAD`` read, or the descriptor
seen executed), and the upper bound when the reads of a descriptor and of
every one before it have returned. A ``DB_TAIL`` write is taken when it fits
the ring from the lower bound. It is refused when it does not fit from the
upper bound or lies behind a descriptor whose fetch has started. Otherwise
its outcome is left open and settled by the response seen. A ``DB_HEAD``
read is checked only when the two bounds meet. The top-level benches do not
report descriptor fetches to the model, so there both bounds stay at
zero.

The fabric model also holds every retransmission of every top-level test to
the bound in the Reliability section of the interface specification (see
Resend bound below).

Some values are left open by the specification, and the model does not check
them:

- whether a rejected launch (``BAD_DESC``) advances ``PKT_LAUNCH`` and the
  launch count,
- ``RX_PACKETS`` once a packet with a good CRC has been dropped by a later
  check,
- which bytes of a faulting WRITE landed on pages without a fault,
- ``PATH_FAILED`` when a timeout falls within one timer wheel interval of an
  answer on the same path, because the wheel may pop it on either side of
  that answer,
- ``TIME``, ``STATUS`` and ``PATH_STATUS`` read values.

Resend bound
~~~~~~~~~~~~

The fabric model follows every WRITE, MBX, READ_REQ and READ_RESP by its
sender, incarnation, index and generation, and every answer that reaches the
sender with a good CRC. The values of ``TIMEOUT``, ``BACKOFF_BASE`` and
``BACKOFF_MAX`` are taken from the privileged stores of the host port and
return to their reset values at a reset of the node. When a copy with a
higher attempt leaves, its due time is computed from the copy before it:

- ``TIMEOUT`` after that copy left, when no NACK of its attempt arrived, with
  the head flit giving the earliest and the tail flit the latest time,
- ``BACKOFF_BASE << min(n, BACKOFF_MAX)`` after a NACK FAULT, FULL or BUSY of
  that attempt, n being the earlier such NACKs of the packet,
- either of the two when the NACK arrived after the timeout, or less than
  64 cycles before it.

The copy fails the test when it leaves before its due time. Its bound is the
due time plus 64 cycles, plus 18 cycles for each other packet of the node
whose timeout or backoff fell due within 31 cycles of it without an ACK, plus
for a WRITE or READ_RESP the longest memory read of the node that started
after the due time and ended before the copy left (AR to the last R beat) and
one cycle for each flit of the copy, which is held whole for its CRC.
The tests that damage a timer link add the ``4096 + 4 * NUM_TRACK`` cycles of
the ECC table for the entries involved.

Beyond this bound the specification lets a resend wait only for credits,
for answers on VC1, for at most 64 flits of its VC staged ahead of it and for
the flits of other resends of its VC that fell due before it or less than 32
cycles after it, and never behind new packets. Because the port alternates
the data flits of the two VCs, the copy can also wait for one data flit of
the other VC beside each flit of its own VC that it waits for or sends. From
the due time to the departure we therefore add:

- every cycle in which the port sent an ACK or NACK,
- every cycle in which the copy's VC held fewer credits than the next data
  packet to start on it needs, outside a packet already started there (a
  one-flit ACK or NACK can start with a credit that a waiting data packet
  cannot use, and answers are counted by the item above),
- every cycle in which the port sent a flit of another resent copy of the
  copy's VC whose earliest due time, as the check judged that copy, is at
  most 31 cycles after the copy's latest due time,
- at most 64 other cycles in which the port sent a flit of the copy's VC,
- other cycles in which the port sent a data flit of the other VC (READ_RESP
  and READ_ERR for a VC0 copy, VC0 packets for a READ_RESP), at most as many
  as the two items above add plus one for each flit of the copy.

A cycle is counted once. Other-VC data sent while the copy's VC was short of
credits is already covered by the credit item, so it neither adds to the
wait nor uses up the other-VC allowance. A copy that leaves later than the
bound plus these cycles fails, and the message gives the other-VC data
cycles counted and their limit beside the port usage. A copy whose attempt
is more than one above the copy before it follows a copy dropped inside the
sender for its age, and the port does not show when that happened. Such a
copy is counted as undecided and logged, and does not fail the test. The
end checks of a test log the resends, how many were decided, undecided and
failed, and how many left on an idle port.

The recovery tests write their goodput figures and check the target before
the resend check, so a late resend never hides a missed goodput target.

The check bounds when a copy leaves, not when its source read starts. On an
RTL before the final one, the source read of one READ_RESP resend in
``test_landing_ack_blackout`` started 393 cycles after its due time while
six new READ_RESPs left. The copy met the bound, because VC1 was short of
credits for most of that time. We have not traced why the read waited, and
the final RTL has not been checked for such a wait.

In the ``make test`` of ``.ci/run`` on the final RTL, every resend that the
run prints a count for was decided and none was late. ``test_recovery`` sent
51 resends, ``test_recovery_sustained`` 159, and each of the five
``test_landing.py`` tests between 166 and 735.

Setup
-----

Every test resets both instances, programs node IDs ``0x0A`` and ``0x0B``,
incarnations, VIs 0 to 7 (PDID ``0x55``, VI 7 ``0x66``), rings of 8 slots and
the timers below, and waits for ``STATUS`` bit 0 to clear. The end of the
quiet period is checked against ``LIFETIME``.

.. list-table::
   :header-rows: 1

   * - Register
     - Value
   * - ``TIMEOUT``
     - 1,024
   * - ``BACKOFF_BASE``, ``BACKOFF_MAX``
     - 512, 2
   * - ``RETRY_LIMIT``
     - 4
   * - ``LIFETIME``, ``FABRIC_LAT``, ``RX_HOLD``
     - 6,000, 200, 200
   * - ``DRAIN``
     - 1,200

Each test ends by waiting until the model expects no packet and no answer and
the fabric is empty, then checks every channel state, the memory written by
each WRITE, every mailbox ring and ``MBX_TAIL``, every event counter of both
instances, and the protocol checkers of the fabric, memory and host models.
Every test has a cycle watchdog.

The host model times a launching store by the cycle in which its last W beat
was accepted. Every store in flight holds an AWID of its own, and the host
model pairs each WLAST with an AW in AW order, so a store is timed from its
own beat while other stores overlap it, or when it was issued in the edge
that releases reset. ``host_launch_overlapping_stores`` in the environment
self-test (``dv/tests/unit/env``) checks this with six tasks storing at once
into an AXI RAM, the first store in the releasing edge.

Software rules
~~~~~~~~~~~~~~

The DRAIN register notes of the specification ask software for
``L > W + H``, ``D > 2 * (W + H + M)`` and ``TIMEOUT`` and ``BACKOFF_BASE``
of at least ``2 * NUM_TRACK``. The end checks of every test log the rules
that its registers break, with M taken as the longest read (AR to the last R
beat) or write (AW to the beat landing) that the test's memory models saw.
Every test keeps the first and the last rule. The DRAIN rule stands as
follows:

.. list-table::
   :header-rows: 1
   :widths: 30 12 12 10 36

   * - Tests
     - W + H
     - D
     - M seen in ``make test``
     - State
   * - packetizer, mailbox, errors, reset and bring-up tests
     - 400
     - 1,200
     - 81
     - within the rule
   * - RDMA and goodput tests
     - 1,224
     - 4,000
     - 431
     - within the rule
   * - ECC tests
     - 400
     - 1,700
     - 400
     - within the rule
   * - ``test_ecc_served_reuse``
     - 400
     - 8,192
     - 3,385
     - within the rule for reads of up to 3,600 cycles, the 3,000 cycles by
       which the test slows one job's source reads included
   * - recovery corner cases, teardown and owner reset tests
     - 912
     - 3,072
     - 397
     - within the rule
   * - ``test_teardown_fence``
     - 2,012
     - 5,120
     - 18
     - within the rule
   * - ``test_teardown_hold.py`` tests
     - 400
     - 1,500
     - 255
     - within the rule
   * - ``test_mailbox_retry_stop``
     - 1,700
     - 4,608
     - 396
     - within the rule
   * - ``test_launch_held_across_teardown``
     - 500
     - 2,560
     - 398
     - within the rule
   * - ``test_resend_under_register_load``
     - 400
     - 1,200
     - 26
     - within the rule
   * - ``test_recovery``, ``test_recovery_sustained``
     - 912
     - 3,072
     - 394
     - within the rule
   * - ``test_mailbox_hold_drop``
     - 912
     - 6,144
     - 2,004
     - within the rule, the 2,000-cycle AW hold included
   * - ``test_landing.py`` tests
     - 2,012
     - 6,144
     - 385
     - within the rule
   * - ``test_b_hold_ack_burst``
     - 6,400
     - 20,480
     - 2,000 or more
     - within the rule for writes of up to 3,840 cycles, the 2,000-cycle B
       hold included
   * - ``test_b_hold_reads_both_ways``
     - 912
     - 1,536
     - 3,000 or more
     - broken, because the test holds B for 3,000 cycles on both nodes
   * - ``test_answers_behind_stalled_reads``
     - 400
     - 14,336
     - 5,102
     - within the rule, the AWREADY hold of about 5,600 cycles included
   * - ``test_reset_fall_*``
     - 200
     - 1,536
     - 388
     - within the rule, logged at the fall of the reset

The M logged for the two B-hold tests ends at the landing of the beat and
does not show the B hold, so the table gives the hold.

No tracked packet leaves within ``D`` of reset, so ``test_b_hold_ack_burst``
allows ``D`` more for its first ACKs.

``test_b_hold_reads_both_ways`` sets 1,536. Its READ_RESP and WRITE copies
wait for credits while both memories hold their B responses for 3,000 cycles,
and at 1,536 the copy age bound ``D / 2`` of 768 cycles lies inside that hold,
so a copy can be dropped for its age and sent again, and the operations must
still complete with their data. A value within the rule (above 7,824) puts the
bound beyond the hold, which hides that case. The test measures no target.
Whether any copy of this test is dropped for its age has not been checked.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 32 32 18

   * - Test
     - Drives
     - Checks
     - Covers
   * - ``test_bringup``
     - Programming of both nodes, one packetizer write and one mailbox
       message each way
     - Register read-back, ACKED channels, memory, slots, counters
     - bring-up, packet format, CRC
   * - ``test_sizes_alignments``
     - 377 packetizer writes, one at a time: every alignment 0 to 63 with
       sizes 1, 64, the flit edges and a random size, and every size 1 to 64
     - Head fields and payload placement of every packet, memory, TX
       latency at most 12 cycles on every launch that found the port idle
       (no other flit from 12 cycles before the store to the head flit)
     - TX latency target, payload placement
   * - ``test_page_straddle_fault``
     - A 64-byte write from 20 bytes before a page end whose second page
       faults
     - NACK FAULT on each of ``RETRY_LIMIT`` copies with backoff,
       channel NACKED FAULT, nothing written on the faulting page, no burst
       across 4 KiB
     - page fault mid-packet, retry limit
   * - ``test_back_to_back_all_channels``
     - Every channel of six VIs on both nodes, launched as fast as the host
       port takes the stores, writes and mailbox messages mixed
     - Every packet answered once, ``STALE_ANSWER`` zero
     - review finding 13
   * - ``test_many_vis_both_ways``
     - Six VIs per node sending 14 messages each to the other node, with
       software consuming and advancing ``MBX_HEAD``
     - Slot contents at every consume, ring wrap, NACK FULL retries, RX
       latency on every message
     - mailbox delivery, RX latency target
   * - ``test_ring_full``
     - Three messages into a ring of two slots, then ``MBX_HEAD`` advanced
     - NACK FULL sent, channel ACKED after the head moves
     - ring full
   * - ``test_behind_writes``
     - Mailbox packets each right behind a 64-byte packetizer write
     - RX latency of every mailbox packet at most 10 cycles
     - review finding 11 (no RDMA path in the build)
   * - ``test_slots_behind_one_write``
     - On VC0 back to back, from a node with no port: a 1 KiB WRITE to VI 1
       and mailbox packets to VIs 0 and 3. AWREADY and WREADY are always
       high and B comes 5 to 10 cycles after the last W beat
     - The three packets reach the port with no gap, the WRITE lands and is
       ACKed, and each slot write's AWVALID rises at most 10 cycles after
       its packet's last flit
     - RX latency target behind a write
   * - ``test_slots_behind_many_writes``
     - 24 such bursts of a WRITE of up to 1 KiB and one to three mailbox
       packets to VIs 0, 3 and 4 (rings of 32 slots), consumed by software
     - RX latency of every mailbox packet at most 10 cycles, every slot
       and ring as the model gives
     - RX latency target behind writes
   * - ``test_burst_two_senders``
     - Eight injected messages two cycles apart from a third node and four
       from node 0, into one mailbox
     - Twelve slots, eight ACKs to the injecting node, RX latency
     - review finding 12
   * - ``test_two_slots_behind_write``, ``test_four_slots_behind_write``,
       ``test_eight_slots_behind_write``,
       ``test_twelve_slots_behind_two_writes``
     - Injected on VC0 back to back: one 1 KiB WRITE and then two, four or
       eight mailbox packets to two VIs, or two WRITEs and then twelve
       (RX latency module)
     - Slot contents, RX latency of every mailbox packet at most 10 cycles
     - RX latency target behind bulk writes
   * - ``test_slot_fault_out_of_order``
     - Ring placed so that slot 0 sits on a faulting page, slot 0's B
       response held back behind slots 1 and 2
     - No ACK before the tail passes the slot, NACK FAULT for all three and
       rollback, each message enqueued exactly once after the fault clears
     - review findings 4 and 5
   * - ``test_protection_nacks``
     - Writes and messages from a VI with another PDID, to a disabled VI and
       to a page with a permission fault
     - NACK PROT, one copy only, channel NACKED PROT, nothing written
     - protection
   * - ``test_slverr_reasons``
     - One refused access for each reason 1 to 9, reads and writes
     - SLVERR, zero read data, ``HOST_SLVERR`` and a log record with the
       reason and VI
     - access rules
   * - ``test_slverr_doorbell_range``
     - ``DB_TAIL`` written two ahead of the head of a one-descriptor ring
     - SLVERR reason 9
     - access rules (doorbell)
   * - ``test_bad_launch``
     - Launches with size 0 and 65, destination VI 40, destination node
       ``0xFFFF``
     - NACKED ``BAD_DESC``, nothing sent
     - launch checks
   * - ``test_corrupt_dropped_and_resent``
     - The first copies of four requests and two ACKs corrupted by the fabric
     - ``RX_CRC_ERR`` on the right node, resend after the timeout, each
       message enqueued once, ``MBX_DUP`` for the resend of a delivered one
     - corruption, exactly-once delivery
   * - ``test_malformed_dropped``
     - Injected packets with an unknown opcode, a request on VC1, a head
       without its payload flit, a length beyond 64, another node's ID and a
       VI out of range
     - Dropped without an answer and counted under the first failing check
     - receive checks
   * - ``test_late_ack_then_duplicate``
     - The first copy's ACK delayed past the resend, the resend's ACK later
       still, for a message and a write
     - Each operation finishes once, ``ACK_RX`` 2 and ``STALE_ANSWER`` 2
     - late ACK corner case
   * - ``test_framing_dropped``
     - Raw flits on VC0: a packet cut by the next head, a flit with no head
       before it and a packet of 18 flits, then framed packets with an answer
       on VC0, a WRITE on VC1, three payload flits for 30 bytes, a WRITE of
       length 0 and a READ_REQ of 65,537 bytes, between two rounds of writes
       and messages
     - ``RX_BAD_FRAMING`` 3, ``RX_BAD_OPCODE`` 2, ``RX_BAD_LEN`` 3, the
       message behind the cut packet taken and ACKed, every ingress credit
       returned, the traffic around the drops ACKed with correct data
     - receive checks (framing)
   * - ``test_reset_receiver_in_traffic``, ``test_reset_sender_in_traffic``
     - Reset of one node in mid-traffic while the peer keeps sending, a store
       in the first cycle after reset, reprogramming with a new incarnation
     - No false completion, no duplicate mailbox entry across the reset,
       quiet period drops, traffic flows both ways afterwards
     - review finding 7, reset rules
   * - ``test_reset_host_busy``, ``test_reset_memory_busy``,
       ``test_reset_fabric_busy``
     - Reset of one node in mid-traffic while a host read burst, memory
       writes, or a packet in each direction of its fabric port is in
       progress. In the first cycle with ``i_rst_n`` high, a host AW and W
       beat and a READ_REQ flit for a disabled VI are presented
     - Every valid and ready output low during reset, no ready and no memory
       or fabric request in the first cycle with ``i_rst_n`` high, AW taken
       in the second, the write takes effect, the flit is answered NACK PROT
       with credits at their reset values, traffic flows both ways after
       reprogramming
     - reset of one node, first access after reset
   * - ``test_reset_fall_w_beat``, ``_aw``, ``_ar``, ``_flit``,
       ``_credit``
     - A 16 KiB RDMA WRITE and READ each way on the RDMA bench. ``i_rst_n``
       of one node falls 300, 1,100, 1,700 or 2,350 ps after a rising edge
       (period 2,500 ps), in a cycle in which that node drives a W beat, an
       AW, an AR, a flit or a credit
     - Every valid and ready output low and ``o_rx_credit`` zero 50 ps after
       the fall, and again after each of the next four edges
     - reset rule at the ports between clock edges
   * - ``test_reset_fall_memory_w``, ``test_reset_fall_memory_aw``,
       ``test_reset_fall_fabric_tx``, ``test_reset_fall_rx_credit``,
       ``test_reset_fall_host_r``
     - ``i_rst_n`` falls a quarter cycle after an edge at which the named
       output is high, in mid-traffic
     - Every valid and ready output and ``o_rx_credit`` low an eighth of a
       cycle after the fall, traffic flows both ways after reprogramming
     - reset rules

Cover points
------------

These points are testbench bins. When ``KH_COVERAGE=1``, a top-level test
writes each bin it hits to its own file under ``build/coverage/bins``, and
``make coverage`` fails when a bin of ``scripts/cover_points.txt`` was hit by
no test, or when a test wrote a bin that the list does not hold. A bin is
taken from what the models saw, once the end checks of the test have passed
where the bin depends on them:

- the alignment and size of a packetizer write are taken from the model's
  launch when its channel ended ACKED with its bytes in memory,
- a ring wrap is a VI whose checked ``MBX_TAIL`` passed the ring size,
- a refusal reason is taken from an SLVERR that the model also expected,
- a receive drop is a counter that matched the model and is not zero,
- the fabric bins (a mailbox packet delivered within two cycles of a write's
  last flit, 100 ACKs delivered on consecutive cycles, a late ACK followed by
  a second ACK) are read from the fabric log at the end of every test.

``scripts/coverage.py points`` reports these bins alone, for a run of a few
tests. Each point below names the test that is planned to hit it, and any
other test may hit it too. The ``make coverage`` of ``.ci/run`` on the final
RTL hit all 153 bins, each one by a test planned for it. Many were hit by
other tests as well, for example a mailbox packet behind a write's last flit
by 37 tests and ``RETRY_LIMIT`` copies of one packet by 12.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - every alignment 0 to 63 and every size 1 to 64 of a packetizer write
       (128 bins)
     - ``test_sizes_alignments``
   * - a mailbox ring wraps on each node (2 bins)
     - ``test_many_vis_both_ways``
   * - NACK FULL sent and the message delivered after ``MBX_HEAD`` moves
     - ``test_ring_full``
   * - a mailbox packet arrives within two cycles of a write's last flit
     - ``test_behind_writes``
   * - a slot write faults while later slot writes of the mailbox are out
     - ``test_slot_fault_out_of_order``
   * - ``RETRY_LIMIT`` copies of one packet
     - ``test_page_straddle_fault``
   * - each SLVERR reason 1 to 9 (9 bins)
     - ``test_slverr_reasons``
   * - each receive drop counter: ``RX_BAD_FRAMING``, ``RX_CRC_ERR``,
       ``RX_BAD_OPCODE``, ``RX_BAD_LEN``, ``RX_BAD_NODE``, ``RX_BAD_VI`` (6 bins)
     - ``test_malformed_dropped``, ``test_corrupt_dropped_and_resent``,
       ``test_framing_dropped``
   * - a mailbox packet dropped for the hold bound and sent again
     - ``test_mailbox_hold_drop``
   * - over 100 ACKs of one message back to back at the sender
     - ``test_b_hold_ack_burst``
   * - an ACK of an older attempt arriving after the resend, then a
       duplicate ACK
     - ``test_late_ack_then_duplicate``
   * - mailbox packets dropped in the quiet period after a reset
       (``MBX_QUIET_DROP`` counted)
     - ``test_reset_receiver_in_traffic``

Recovery, corner cases and teardown
-----------------------------------

These tests share the RDMA bench and add mailbox senders with exactly-once
checks. The timers are set for the small build (``TIMEOUT`` 1024,
``BACKOFF_BASE`` 512, ``RETRY_LIMIT`` 8, ``FABRIC_LAT`` 400, ``RX_HOLD`` 512,
``DRAIN`` 1536, ``LIFETIME`` 16384). Each test sets ``DRAIN`` as the table
under Software rules gives.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``test_recovery``
     - 64 KiB RDMA writes and reads and mailbox messages on both nodes, once
       on a clean fabric and once with 1% of packets and ACKs dropped, 0.1%
       corrupted, one path killed mid-run and 0.5% of receive pages faulting
     - every operation ends with correct data or the right error, no
       duplicate mailbox entry, and the lossy goodput is at least 60% of the
       clean one (printed as ``RECOVERY``, with the split of the extra
       cycles below)
   * - ``test_recovery_sustained``
     - the impairments of ``test_recovery`` over 42 RDMA operations of
       64 KiB and 256 mailbox messages spread over the run, so the clean run
       takes about 25,000 cycles against about 6,500
     - the checks of ``test_recovery``. Goodput here is a steady-state
       figure, because one packet that is resent several times near the end
       of the short run can add a quarter to its lossy time (printed as
       ``RECOVERY SUSTAINED``)
   * - ``test_late_ack_duplicate``
     - the first ACK delayed past ``TIMEOUT``, then duplicated
     - the operation completes once
   * - ``test_fault_mid_packet``
     - a fault on the middle burst of a WRITE packet whose earlier beats
       landed
     - NACK FAULT, the retry lands, final data correct
   * - ``test_prot_with_siblings``
     - a protection fault on one packet of a message with siblings in flight
     - the message ends PROT once, its record after the siblings finish
   * - ``test_path_fails_loaded``
     - a path killed with packets on it
     - every operation completes, ``PATH_STATUS`` shows it, later packets
       avoid it
   * - ``test_mailbox_retry_stop``
     - ACKs dropped and credits held so a message reaches ``L - W - H``
     - TIMEOUT, and the message is in its ring at most once
   * - ``test_teardown``
     - ``TD_START`` on a VI with channels, mailbox and RDMA traffic at both
       ends
     - host writes refused, incoming packets NACK PROT, no CQ record or
       channel change after ``TD_START``, ``TD_STATUS`` done, other VIs
       unaffected. A peer's WRITE or READ toward the VI ends with ``PROT``
       when any of its packets arrived after ``TD_START`` or its served read
       job was still open, with ``OK`` only when it was answered before, and
       never waits for ``READ_TIMEOUT``
   * - ``test_teardown_fence``
     - one packetizer WRITE of a VI held 1,400 cycles in the fabric, with
       ``FABRIC_LAT`` 1,500 and ``DRAIN`` 5,120, and ``TD_START`` for the VI
       while it is held. The copy is then delivered. The same follows on a
       second VI, whose held copy is dropped by the fabric instead
     - ``TD_STATUS`` shows done only after the held copy has landed in the
       receiver's memory or has been dropped, no packet of the VI arrives
       and no memory access of the VI is made after done, no copy of the VI
       leaves after ``TD_START``, and the channel keeps its state (see
       Teardown fence below)
   * - ``test_launch_held_across_teardown``
     - VC0 of the sender filled by a 64 KiB WRITE while the partner keeps
       the credits, then a packetizer WRITE of a victim VI whose answers are
       dropped, with ``TD_START`` right behind the launching store or 0 to
       57 cycles after its response and the credits given back 0 to 200
       cycles after ``TD_START``, on four VIs in turn
     - ``TD_STATUS`` done no earlier than ``DRAIN`` after the copy left, no
       write of the launch lands after done, no second copy, the channel
       keeps its state, and the WRITE of VI 1 completes correctly
   * - ``test_resend_under_register_load``
     - the first copy of a packetizer WRITE lost, and from 200 cycles
       before its resend falls due 24 outstanding ``CH_STATUS`` reads of
       another VI (then 24 payload writes), valid on at least 97% of the
       cycles
     - the resend leaves within the request bound, the register wait and
       the path of an idle VC0 after it fell due, and the channel ends ACKED
   * - ``test_prot_stops_message``
     - a 64 KiB WRITE to a VI with another PDID, so the first packet gets
       NACK PROT
     - record ``PROT``, no packet sent twice, at most three packets of the
       message leave after the NACK reaches the sender (the kh_fmt staging
       depth in the microarchitecture notes, because the interface
       specification gives no number)
   * - ``test_mailbox_hold_drop``
     - 32 messages injected from a node with no port into four VIs, then 16
       messages from node 0 into two others, while the receiver's memory
       holds AWREADY low and every B response for 2,000 cycles (``RX_HOLD``
       512, ``DRAIN`` 6,144, ``LIFETIME`` 6,000)
     - ``MBX_HOLD_DROP`` counted, unanswered copies no fewer than the hold
       drops and no more than the hold drops and duplicates, each dropped
       copy of node 0 sent again unless its message was ACKed or timed out,
       no copy after ``L - W - H``, every message in its ring at most once and
       exactly once when ACKed
   * - ``test_b_hold_ack_burst``
     - a 128 KiB WRITE whose receiver holds every B response for 2,000
       cycles, with ``TIMEOUT`` 16,384, ``RX_HOLD`` 6,000 and ``DRAIN``
       20,480. The fabric holds the ACKs until the receiver stops sending
       them and delivers each twice, because the 32 outstanding writes and
       the 64 VC1 credits alone allow fewer than 100 in a row
     - at least 100 ACKs back to back at the sender, no retransmission or
       timeout, ``ACK_RX`` equal to the packets sent, ``STALE_ANSWER`` equal
       to the duplicates, ``ANSWER_DROPPED`` 0 on both nodes, the WRITE
       complete with its data
   * - ``test_b_hold_reads_both_ways``
     - 64 KiB READs and a 32 KiB WRITE each way, both memories holding every
       B response for 3,000 cycles while the data streams
     - every operation completes ``OK`` with its data within the watchdog
   * - ``test_read_across_owner_reset``
     - a 64 KiB READ whose owner is reset while its READ_RESP packets stream,
       the owner reprogrammed with a new incarnation, then a second READ
     - the first READ ends ``TIMEOUT`` on its chunk timeout with only posted
       data landed, the initiator's ACKs of the old incarnation counted as
       ``STALE_INCARNATION`` at the owner and matching nothing, the second
       READ complete with its data and the new incarnation
   * - ``test_answers_behind_stalled_reads``
     - ``TIMEOUT`` 4,096, ``FABRIC_LAT`` 100, ``RX_HOLD`` 300, ``DRAIN``
       14,336. A packetizer write of VI 1 whose receiver holds its B
       response, so its answer reaches the sender 1,500 cycles before the
       packet's ``TIMEOUT``. The sender's memory holds AWREADY low from
       before the launch until 1,500 cycles past that ``TIMEOUT``, and a
       16 KiB READ of VI 0 fills the sender's VC1 ingress with READ_RESPs.
       The answer is an ACK in the first round and a NACK PROT (permission
       fault at the receiver) in the second
     - the case: the answer arrives behind at least 17 VC1 flits while the
       sender has returned no VC1 credit for 64 cycles. Then ``ACK_RX`` or
       ``NACK_RX`` up by one 64 cycles after the arrival, the channel
       ``ACKED`` or ``NACKED`` ``PROT`` within ``min(TIMEOUT,
       BACKOFF_BASE) + 64`` of it, and no second copy of the packet
   * - ``test_answer_behind_held_read_resp``
     - AWREADY of node 0 held low while it reads 6 KiB from node 1, so the
       READ_RESPs are accepted and wait for their writes. Node 0 then sends
       an RDMA WRITE that node 1 ACKs and one to a VI of another PDID that
       node 1 NACKs PROT. Both answers arrive on VC1 behind READ_RESP flits,
       well before the WRITEs' ``TIMEOUT`` and while AWREADY is still low
     - neither WRITE sent again, the first ends ``OK``, the second
       ``PROT``, and the READ ``OK``
   * - ``test_vc1_resend_vc0_held``
     - 16 packetizer writes and two 16 KiB RDMA WRITEs from node 0 whose
       first copies are all lost, then the link partner keeps every VC0
       credit of node 0, and node 1 reads 2,500 bytes from node 0, whose
       first READ_RESP copy is lost. The VC0 credits come back 1,500 cycles
       after that READ_RESP fell due
     - the READ_RESP resend leaves within the resend bound (Resend bound
       above) while VC0 is held, every WRITE ``OK`` and every channel
       ``ACKED`` after the credits return

Source faults on resends
~~~~~~~~~~~~~~~~~~~~~~~~

A WRITE or READ_RESP resend whose source read page-faults is not sent and
counts as an attempt, so the next copy of the packet skips that attempt
number. The memory model can fault one chosen AR burst alone, and the tests
use that to fault only the resend reads of one packet.

The RDMA model keeps the source bytes of every WRITE and READ_RESP packet
that has left. A faulted read burst that lies within the lines of exactly one
unanswered packet is taken as a fault of that packet's resend, and bursts
whose ARs are less than 128 cycles apart are one read. The next copy must
skip at least one attempt for each such read (more when a copy expired in
the sender), no copy or resend read may come after the attempts have reached
``RETRY_LIMIT``, and once they reach it with a page fault, or at once on any
other fault, the model expects ``SRC_FAULT``.

The bench reports each faulted resend read to the resend check, which then
judges the next copy from the last fault instead of counting it undecided.
Its due time is one backoff after the fault returned, with a shift of n at
the earliest and of n plus the earlier faults of the packet at the latest,
where n counts its FAULT, FULL and BUSY NACKs. The specification does not
say whether a source fault raises the shift, so both are allowed.

Both tests use ``RETRY_LIMIT`` 5 and ``DRAIN`` 3,072 with the other timers
of the table above. The bench posts an 8 KiB WRITE from VI 1 whose local and
remote buffers share their offset in the line, so that each packet reads
lines of its own, and drops the first copy of its fourth packet (the
target), of two sibling packets and of two packets of a 4 KiB WRITE from VI
3. A second 4 KiB WRITE from VI 5, with two first copies dropped, is posted
when the first faulted read is seen, so that its resends fall due while the
target backs off.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``test_src_fault_then_ok``
     - the first two resend reads of the target page-fault, the third
       returns its data
     - every WRITE ends ``OK`` once with its data, the target's copies carry
       attempts 0 and 3, three reads of its lines after its first copy, each
       read after a fault starts at least ``BACKOFF_BASE`` after the fault
       returned, and the target's resend and every other resend of node 0
       that left during the faults are within the bound
   * - ``test_src_fault_every_read``
     - every resend read of the target page-faults
     - the model expects ``SRC_FAULT`` and the 8 KiB WRITE ends with it in
       exactly one record, four faulted reads and no copy after the first,
       the record after ``DRAIN`` from the lost first copy and within the
       retry bound (the right side of the ``OP_DEADLINE`` rule without the
       read chunk term, 279,408 cycles here), the other WRITEs ``OK`` and
       the other resends within the bound

Before the rule was in the RTL both tests failed. In the first the target's
copy after two faulted reads carried attempt 2, and in the second five
resend reads faulted before the WRITE ended ``SRC_FAULT``, because ``kh_tx``
retried the read behind its own backoff. With the page-fault cancel in
``kh_tx`` and the backoff in ``kh_rel`` both pass.

Transmit source stress
~~~~~~~~~~~~~~~~~~~~~~

The transmit engine reads every WRITE and READ_RESP payload into its landing
buffer before the packet leaves, and a resend reads its source again and
passes the new packets that wait. If landing space were reused while an older
new packet still waited for a tag or for credits, that packet would leave with
another packet's bytes under a good CRC. The tests in ``test_landing.py``
build that situation from the outside: new packets wait for tags or
for VC0 credits while many resends land and leave.

Every WRITE and READ_RESP copy is compared with the posted source as it leaves
the port. A wrong copy is reported with its tag, attempt, op and offset, and
with the op and offset whose bytes it carries and the last copies that carried
them. Memory, CQ records and statuses are checked as in the RDMA tests, and
every status must be ``OK``. The resend bound is checked last, so a late
resend never hides a data fault.

All five tests use ``TIMEOUT`` 1024, ``BACKOFF_BASE`` 512, ``BACKOFF_MAX`` 2,
``RETRY_LIMIT`` 8, ``FABRIC_LAT`` 1500, ``RX_HOLD`` 512, ``DRAIN`` 6144,
``LIFETIME`` 16384 and ``READ_TIMEOUT`` 400000, with ``OP_DEADLINE`` at its
reset value, which is above the deadline rule for M up to 1,000 cycles. The
memory model keeps its 200-cycle read latency. The fabric drops only first
copies and holds an ACK for at most 1,400 cycles, below ``W``. A test fails
when the memory times it saw break the ``DRAIN`` rule. Operations use random
byte offsets for both VAs and lengths from 70 bytes to 60 KiB, so packets start
and end anywhere within their 1 KiB.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``test_landing_tags_busy``
     - 24 WRITEs and READs per node over six VIs. 45% of first WRITE and
       READ_RESP copies and 15% of first READ_REQ copies are dropped, 40% of
       ACKs held 50 to 500 cycles and 8% held 1,100 to 1,400, 5% of first-copy
       ACKs dropped
     - at least 20 data resends of each node leave while 120 or more of its
       128 tags are live and new data still waits. A tag counts as live from
       its first copy to its first ACK, and for ``D`` after every copy that
       had no answer before the next one left
   * - ``test_landing_credits_held``
     - 18 operations per node, WRITE and READ in turn, 30% of first data
       copies dropped, and VC0 credits kept back from each node in turn for
       600 to 1,500 cycles
     - at least 10 READ_RESP resends leave on VC1 inside the credit holds
       while WRITEs of the node wait
   * - ``test_landing_ack_blackout``
     - 24 operations per node, 20% of first data copies dropped, and every
       ACK to one node held for 1,300 cycles in turn, so all its packets in
       flight fall due together while their tags stay taken
     - at least 15 data resends of each node leave inside the holds while
       WRITEs of the node wait
   * - ``test_landing_ack_loss``
     - 24 operations per node, 15% of first data copies dropped, and every
       first-copy ACK to one node lost for 3,000 cycles in turn, so its tags
       stay taken for ``D`` while the resends of the burst land and leave
     - at least 20 data resends of each node leave while 120 or more tags
       are live and new data still waits
   * - ``test_landing_mixed_path_lost``
     - 12 operations per node on VIs 1 to 4, 24 mailbox messages from each
       of VIs 5 and 6 of both nodes, 20% of first data copies and 10% of
       first READ_REQ and MBX copies dropped, path 1 killed after 400 packets
     - every message in its ring exactly once, each path shown failed only
       after ``PATH_FAIL_CNT`` of its copies went unanswered for ``TIMEOUT``,
       no packet on the killed path after it failed unless every path failed

The resend bound finds two waits in these tests. A READ_REQ resend, which
reads nothing, can wait for the source reads of data resends ahead of it
(tags and mixed tests), and a landed resend can wait behind packets staged
for a VC that has no credits (credits and blackout tests). ``kh_tx`` avoids
both, because it launches a packet only when its VC has room and its resend
slots, a set for each VC, launch out of order (Resend lane in the ``kh_tx``
note). The count of resends inside the holds is checked after the resend
bound.

Teardown fence
~~~~~~~~~~~~~~

Once ``TD_STATUS`` shows done, no packet that the node sent for the VI may
still land anywhere. ``test_teardown_fence`` holds one packetizer WRITE of a
VI for 1,400 cycles in the fabric, within ``W`` of 1,500, and writes
``TD_START`` about ten cycles after the copy left. It then polls
``TD_STATUS`` every 16 cycles. The copy is delivered at the end of its hold.
A second VI does the same with a copy that the fabric drops at the end of
its hold. The test fails when:

- ``TD_STATUS`` shows done before the held copy has landed in the
  receiver's memory or has been dropped,
- it shows done less than ``D`` after the departure of a copy that never
  had an answer,
- a packet of the VI arrives, or a memory access of the VI is made, after
  done, or a copy of the VI leaves after ``TD_START``,
- ``STALE_ANSWER`` does not rise by the answers that reached the node for
  the VI after ``TD_START``, or the channel changes state.

A done that comes less than one poll and one register read before the copy
lands can go unseen. ``kh_rel`` frees a fenced entry by the drain rule, so
done waits until the ACK of the delivered copy has reached the node, and for
the dropped copy until ``D`` has passed since it left.

Launches held in the sender, register load and descriptor fetch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests drive cases at the ports that meet on one resource inside the
sender: a launch that waits for VC0 credits when its VI is torn down, a
resend that register accesses compete with, a descriptor slot that software
rewrites, a READ_REQ that times out after its READ has completed, and one
that times out while a later chunk of its own READ is open. Each
test builds its case from the interface specification alone and logs the
condition that shows the case was reached.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``test_teardown_held_launch``
     - ``DRAIN`` 1,500, ``FABRIC_LAT`` and ``RX_HOLD`` 200. Before each case
       the partner keeps node 0's VC0 credits and an RDMA WRITE of 3,840
       bytes from VI 1 takes all 64 of them. A packetizer WRITE or mailbox
       launch of another VI follows, its answers are dropped, ``TD_START``
       for that VI comes 1 to 57 cycles after the store's B response, and
       the credits come back 0 to 200 cycles after ``TD_START``. Eight
       cases, one VI each
     - the launch had not left at ``TD_START``. ``TD_STATUS`` (read back to
       back) shows done no earlier than ``D`` after the last copy of the VI
       left, no copy leaves or reaches node 1 and no beat of the VI lands
       there after done, and the VI's channel words do not change after
       ``TD_START``
   * - ``test_teardown_held_rdma``
     - as above with an RDMA WRITE of 100 bytes from the victim VI, with
       ``TD_START`` 0 to 57 cycles after its source read returned or 0 to
       200 cycles after its source AR. Ten cases
     - the checks above, and no CQ record of the WRITE
   * - ``test_resend_under_status_reads``
     - a packetizer WRITE of VI 0 whose first copy the fabric drops and
       answers with NACK BUSY (``RETRY_LIMIT`` 4, ``DRAIN`` 1,200). From the
       NACK on, VI 1 of the same node reads its own ``CH_STATUS`` lines with
       24 reads outstanding, so ``ARVALID`` is high on every cycle
     - the load was applied on at least 95% of its cycles. The resend leaves
       within 144 cycles of ``BACKOFF_BASE`` after the NACK (64 for the
       request, 64 staged flits, its two flits and the 12-cycle TX latency),
       the channel ends ACKED, and the end checks hold the resend to the
       Resend bound above
   * - ``test_resend_under_payload_writes``
     - as above with VI 1 writing its own payload lines, ``AWVALID`` and
       ``WVALID`` high on every cycle
     - as above
   * - ``test_desc_slot_reuse``
     - memory read latency 150 to 200 cycles, a descriptor ring of one
       slot. Software posts descriptor 0, polls ``DB_HEAD`` back to back
       until it reads 1, then writes descriptor 1 into the same slot and
       sets ``DB_TAIL`` to 2
     - records 0 and 1 carry the index, cookie, length and status of
       descriptors 0 and 1, and both transfers land. The log gives the reads
       of the slot still outstanding when ``DB_HEAD`` read 1
   * - ``test_desc_read_fault``
     - six descriptors, one at a time, whose descriptor read returns fault
       code 1, 2 or 3 with ``OKAY`` or ``SLVERR`` and random data. The
       memory model returns chosen data on a faulted beat for this
     - each record is ``SRC_FAULT`` with a zero cookie and no packet leaves.
       A clean descriptor then completes ``OK``
   * - ``test_read_req_resend_other_read``
     - ``TIMEOUT`` 2,048. READ A of 1,434 bytes whose READ_REQ ACK is
       dropped completes on its data. READ B of 1,818 bytes on the same VI
       follows, and the first copies of its READ_RESPs are dropped, so B is
       open when A's READ_REQ times out
     - every copy of every tracked packet repeats the opcode, nodes, VIs,
       PDID, ``va``, ``aux_va``, ``len``, ``inc``, ``peer_inc`` and
       ``read_tag`` of its first copy, and no copy of A's READ_REQ leaves
       after A's CQ record
   * - ``test_read_req_timeout_not_stale``
     - as above without READ B
     - ``STALE_ANSWER`` rises by no more than the answers that reached the
       node across A's READ_REQ timeout, and the checks above
   * - ``test_read_req_resend_in_later_chunk``
     - ``TIMEOUT`` 2,048. One READ of 1,115,235 bytes in 19 chunks: 704
       bytes up to a 64 KiB boundary of the local VA, 17 whole chunks and
       419 bytes. That is more chunks than ``NUM_RCHUNK``, so later chunks
       wait for entries that earlier ones free. The ACK of the first
       chunk's READ_REQ is dropped, and the chunk completes on its data
     - the checks of tracked copies above, the first copy of each chunk's
       READ_REQ carries the ``va``, ``aux_va`` and ``len`` of its cut, and
       the READ completes ``OK`` with its data. A later chunk holds the
       first chunk's index when the first READ_REQ falls due, and a resend
       of it, if one is sent, leaves within the resend window
   * - ``test_teardown_meets_read_open``
     - the timers of the teardown tests. A READ of 64 to 2,048 unaligned
       bytes on a fresh victim VI and one on VI 1, their doorbells in
       adjacent beats, then ``TD_START`` of the victim timed against the
       launch that an undisturbed READ shows. It lands 24, 20 and 16
       cycles before the victim's READ_REQ head (around the return of its
       descriptor read) and at every cycle from 12 before to 8 after, one
       VI per case. VI 1's READ_REQ follows the victim's by a few cycles,
       so the same ``TD_START`` meets it from 28 cycles before to 4 after
     - ``TD_STATUS`` shows done for the victim without bit 2, and the
       victim's READ gets no CQ record. No copy of the victim leaves or
       arrives after done, none is sent again, and one without an answer
       holds done for ``D``. ``STALE_ANSWER`` rises by the answers for the
       victim after ``TD_START``, every READ_RESP for the victim gets NACK
       PROT, and no memory access or response of the victim comes after
       done. These checks are made again once ``READ_TIMEOUT`` has passed
       since the last ``TD_START``, so a victim chunk that the teardown left
       open would show. VI 1's READ completes ``OK`` with its data, and the
       test fails when an offset of the sweep was not reached
   * - ``test_back_to_back_read_opens``
     - 48 READs of 64 to 2,048 bytes at random local and remote offsets,
       four per VI on VIs 1 to 6, in two rounds whose doorbells are written
       together. The second round is rung once the first round's data
       arrives, so chunks open while others close, and three times
       ``NUM_RCHUNK`` READs reuse chunk indices
     - every READ completes once with ``OK`` and its data, and every copy
       repeats its first copy's fields. The test fails unless a chunk index
       is opened twice and a READ_REQ leaves within 4 cycles of another
       READ's last data write
   * - ``test_refused_read_closes_early``
     - a READ to a VI of another PDID, or to a VI that was never enabled,
       with a good READ of another VI rung with it, and a third READ aimed
       so that its READ_REQ leaves at every cycle from 8 before to 8 after
       the NACK PROT's arrival. One case per offset
     - the refused READ completes once with ``PROT`` within 2,000 cycles of
       the NACK, its READ_REQ is sent once, and the other two complete
       ``OK`` with their data
   * - ``test_read_timeout_among_opens``
     - ``READ_TIMEOUT`` 8,192. The fabric model drops every READ_RESP and
       READ_ERR of a READ on VI 1. A first such READ gives the time from
       its READ_REQ to its record. Three more follow, and for each, single
       READs of VIs 2 to 5 are aimed so that their READ_REQs leave from 46
       cycles before the predicted record to 2 before, 4 cycles apart over
       the three rounds
     - every dropped READ completes once with ``TIMEOUT`` and none of its
       bytes lands, and the other READs complete ``OK`` with their data. The
       test fails unless an opener's READ_REQ leaves in the 64 cycles before
       a dropped READ's record

Recovery time by cause
~~~~~~~~~~~~~~~~~~~~~~

``test_recovery`` (seed 701) splits the extra cycles of its lossy run by
cause and prints the split with its goodput figure under ``make test``. The
last CQ record ends the run, so we follow the operation that wrote it. Of
its packets we take the one that finished last, counting the ``DRAIN`` wait
after its last copy without an answer (a copy with no answer of its attempt
before the next copy left). For a READ the chain starts at its READ_REQ. The
chain's waits are split as follows:

- a copy without an answer waits ``TIMEOUT`` from its departure, charged to
  the failing path when the copy was lost there before the node showed the
  path failed,
- a NACKed copy waits its round trip and the backoff,
- from the due time to the next copy's departure is the resend request and
  source read,
- from the first ACK to the end of the drain is the drain.

The same split of the clean run is subtracted, the later departure of the
chain's first copy is shown as such, and what is left is listed as other.
The rows then add up to the extra cycles. ``test_recovery_sustained`` (seed
711) prints the same split.

The split below is that of ``make test`` in ``.ci/run`` on the final RTL,
where both tests set ``DRAIN`` to 3,072 (Software rules above).

.. list-table::
   :header-rows: 1

   * - Cause
     - ``test_recovery``
     - ``test_recovery_sustained``
   * - timeouts after lost copies
     - 1,024
     - 1,024
   * - timeouts after copies lost on the failing path before it failed
     - 0
     - 0
   * - NACK round trips and backoffs
     - 0
     - 0
   * - resend requests and source reads
     - 262
     - 279
   * - drains past the last answer
     - 1,666
     - 1,643
   * - later first copy of the last packet
     - -291
     - 1,010
   * - other (round trips, queueing, record writes)
     - -10
     - 19
   * - total extra cycles
     - 2,651
     - 3,975

``test_recovery`` ran 6,474 clean and 9,125 lossy cycles (79.1% and 56.1%,
ratio 0.71), and ``test_recovery_sustained`` 25,278 and 29,253 (85.1% and
73.5%, ratio 0.86). In both runs the last packet is a WRITE of two copies
whose first copy was lost. Its drain counts ``D`` from that lost copy and
ends long after the resend's ACK, and the drain row grows with ``DRAIN``.
Off the chain, 38 copies of ``test_recovery`` and 40 of
``test_recovery_sustained`` were lost on the killed path before the nodes
showed it failed, and 51 and 159 resent copies took 837 and 2,568 port
cycles. None of the resends was late.

SECDED error injection
----------------------

These tests share the recovery bench and run background traffic on VIs 1 to
4 of both nodes throughout: RDMA WRITEs and READs, mailbox messages and
packetizer writes, all checked against the model. Errors are injected by
flipping bits of one word in the behavioural array of a RAM wrapper, never
through a port of the design. Each RAM gets its own victim VI, so a
teardown leaves the others untouched. The timers are those of the recovery
tests except ``RETRY_LIMIT`` 4, ``FABRIC_LAT`` 200, ``RX_HOLD`` 200,
``DRAIN`` 1,700 and ``LIFETIME`` 3,000.

Where the specification leaves open which access reads a pointer word, the
test tries the accesses in an order that cannot rewrite the word unread: a
host read of the pointer, then the traffic, then a host write. The first
one that meets the error must show the action in the table of ECC RAM codes.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``test_ecc_single``
     - One data bit flipped in a word of each RAM with codes ``0x01``,
       ``0x08``, ``0x09``, ``0x18`` to ``0x21`` and ``0x28`` to ``0x35``,
       then the access or traffic that reads it
     - ``ECC_CORRECTED`` rises, ``ECC_UNCORRECTED`` does not, no type 6
       record, no teardown, every operation ends ``OK`` with its data
   * - ``test_ecc_double_context``
     - Two data bits flipped in the word of a VI in the context lines, the
       packetizer PDID copy, the receive context, the descriptor ring
       context and pointers, the mailbox context and each mailbox pointer
       RAM
     - one type 6 record with code ``ECC``, the RAM code and the VI as
       index and VI, ``TD_STATUS`` done with bit 2 and the VI, user accesses
       refused, a peer's message NACKed PROT, the action of the table
       (SLVERR reason 9 or 10 with zero data, launch NACKED ``ECC``, NACK
       PROT, no descriptor fetched), the context line usable again after a
       whole-line write
   * - ``test_ecc_double_cq``
     - Two data bits flipped in the word of a VI in each of the six CQ RAMs
     - as above, with SLVERR reason 9 for a ``CQ_HEAD`` or ``CQ_TAIL``
       access that meets the error, and no CQ record after the teardown
   * - ``test_ecc_double_tables``
     - Two data bits flipped in a completion code word, the chunk of a READ
       in flight, the message of a 64 KiB WRITE in flight and the set of a
       mailbox message in each dedup way
     - ``CH_STATUS`` with the right state and code ``ECC``, the READ ending
       ``ECC`` with every later READ_RESP answered NACK STALE, the WRITE
       ending ``ECC`` with zero cookie, index and length, each message
       answered NACK BUSY until it ends ``TIMEOUT`` and never in its ring,
       records with the right RAM code and index and VI 0, no teardown
   * - ``test_ecc_single_rel``, ``test_ecc_double_rel``
     - After more allocations than ``NUM_TRACK``, so that the kh_rel free list
       holds every index, one or two bits flipped in one of its words while no
       packet is tracked, then more allocations than ``NUM_TRACK`` again
     - counted, a record with a RAM code from ``0x10`` to ``0x17``, every
       operation ends with its data or ``ECC`` or ``TIMEOUT``
   * - ``test_ecc_command``
     - A mailbox launch whose payload and ``CH_DST_VA`` are stored first,
       then one or two bits flipped in the channel's command line, then a
       ``CH_LAUNCH`` store alone
     - one bit: the message ACKed and in its ring once. Two bits: nothing
       sent, ``NACKED`` ``ECC`` with launch count 0, a record with RAM
       ``0x0A``, index ``VI * 4 + C`` and VI 0, the VI still enabled and the
       next launch of the channel ACKed
   * - ``test_ecc_served``
     - A 16 KiB READ, with one or two bits flipped in the owner's job word
       while its source reads are outstanding
     - one bit: the READ ends ``OK`` with its data. Two bits: exactly one
       READ_ERR of status ``ECC``, the READ ends ``ECC``, a record with RAM
       ``0x22`` and an index below ``NUM_SERVED``, no teardown
   * - ``test_ecc_single_rel_live``, ``test_ecc_double_rel_live``
     - One or two bits flipped in a kh_rel word of a packet in flight, its
       entry taken from the tag of the packet on the fabric: the tracking
       word of a mailbox message whose ACK is held (``0x10``), the
       departure time of a mailbox message whose first copy is dropped
       (``0x11``), the timer link of the second of four dropped packetizer
       writes (``0x13``), the message record and the freed count of a 4 KiB
       WRITE whose ACKs are held, once its last packet has left (``0x14``,
       ``0x15``), and the path word of a dropped packetizer write (``0x16``)
     - one bit: every operation ends ``OK`` with its data. Two bits: a
       record with the RAM code and the entry or VI as index (for ``0x14``
       only an index below ``NUM_MSG``, because the message number is not
       seen at the ports), and the action of the table, in the order above:
       ``NACKED`` ``ECC`` no earlier than ``D`` after the last copy,
       ``TIMEOUT`` with no resend, resends within ``4096 + 4 * NUM_TRACK``
       cycles past their usual bound, the WRITE ending ``ECC``, an ECC
       teardown of the VI, and a resend that is ACKed

The secondary words behind codes ``0x10``, ``0x13``, ``0x14``, ``0x15`` and
``0x22`` are found by the instance paths of the unit notes, and where those
give none, by a hierarchy listing of the built model (``u_dyn_ram``,
``u_owner_ram``, ``g_next[1]``, ``u_msg_tag_ram``, ``u_launched``,
``u_launched_td``, ``u_freed_td`` and ``u_tx.u_msg.u_job.u_reply``). An owner
copy or a message generation copy is read only while the word it copies is
lost, so its one-bit case is paired with two bits in that word.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``test_ecc_single_rel_words``, ``test_ecc_double_rel_words``
     - One or two bits in: the dynamic word of a mailbox message once its
       resend has left, with the resend's ACK held; the owner copy of a
       mailbox message whose ACK is held; the pipeline timer link of the
       second of four dropped writes after their first lazy pop; the
       generation copy of the record of a 4 KiB WRITE whose ACKs are held;
       the launched count of a VI with two writes in flight, before a third
       launch; the teardown copies of the launched and freed counts of a VI
       with writes in flight, before its ``TD_START``; the reply word of a
       served 64 KiB READ, before a ``TD_START`` of the owner VI
     - one bit: ``ECC_CORRECTED`` rises, and with the paired two-bit error
       the message still ends ``NACKED`` ``ECC`` at its own channel and the
       WRITE ends ``ECC``. Two bits, in the order above: ``NACKED`` ``ECC``
       no earlier than ``D`` after the ACK that read the word; the copy not
       read (nothing counted, message ACKed); every write ACKed with resends
       within the ``0x13`` allowance; the copy not read (WRITE ``OK``); an
       ECC teardown of the VI; ``TD_STATUS`` done without bit 2 and a record
       with the VI as index and VI 0; exactly one READ_ERR ``PROT`` with the
       initiator's node, VI and incarnation and a record with code ``0x22``
       and the job as index. Every record has the RAM code, no packet of a
       torn-down VI leaves after its teardown is done
   * - ``test_ecc_path_not_charged``
     - 16 packetizer writes whose first copies on path 1 are dropped,
       ``PATH_FAIL_CNT`` set to the number dropped, two bits in the path
       word of the first of them before its timeout, then one more dropped
       write on path 1
     - every write ACKed, path 1 not failed after the dropped copies,
       failed after one more, a record with code ``0x16`` and the entry
   * - ``test_ecc_served_reuse``
     - 16 READs of 64 KiB holding every served job slot of the owner, the
       source reads of one job slowed by 3,000 cycles in memory, two bits in
       that job's word while its reads are out, then a READ_REQ from a node
       off the fabric every 128 cycles
     - the off-fabric READ_REQs answered NACK BUSY until the last source
       read of the halted job has returned, and one taken after it, before
       any other READ has ended. The halted READ ends ``ECC``, the others
       ``OK``, a record with code ``0x22``
   * - ``test_ecc_double_copies``
     - ``OP_DEADLINE`` 72,000 with two attempts, no backoff growth and a
       read timeout of 5,000, where the rule gives 70,582. At once: two bits
       in the static word and two in the owner copy of a mailbox message
       whose ACK is held, two bits in the record and two in the generation
       copy of a 4 KiB WRITE whose ACKs are held, and the same in the record
       of a served 8 KiB READ job at its owner
     - the message ends ``NACKED`` ``ECC`` at its own channel, after
       ``OP_DEADLINE`` from its store and within the sweep of its first
       copy, with the other channels of its VI idle. The WRITE ends ``ECC``
       once at its deadline. The READ ends ``OK``, and the owner sends
       exactly one READ_ERR ``ECC`` to the initiator at the job's deadline.
       Each lost pair counts two uncorrectable errors with one record and
       one ``LOG_OVERFLOW`` (node 0 counts 2, 1 and 1, node 1 counts 4, 2
       and 2)
   * - ``test_ecc_drain_hold``
     - A packetizer write whose first copy's ACK is held past ``TIMEOUT``,
       with the VC0 credits of the sender kept back and used up, so its
       resend waits in the sender. Two bits in its dynamic word once the
       resend is due, credits returned after the channel is seen final or
       after three ``DRAIN`` periods
     - the write ends ``NACKED`` ``ECC``, and no copy of it leaves or lands
       after its completion is seen

Every ECC test also checks that ``ECC_UNCORRECTED`` equals the type 6
records plus ``LOG_OVERFLOW``, that the other node counts nothing, that no
mailbox ring holds a message twice, and that the watchdog never fires. The
check is made for each injection and again for the whole run at its end.
The bench reads the log every 400 cycles, so the log never fills, and
``LOG_OVERFLOW`` then holds only the uncorrectable errors that a unit found
while its previous record had not yet entered the log (Errors and counters
in the interface specification). A word and its copy that are read for one
event are such a pair.

Random initial state
--------------------

Every simulation starts its flops and RAM arrays from random values. The
testbench builds use ``--x-initial unique``, and every run passes
``+verilator+rand+reset+2`` and ``+verilator+seed+N``. Reset is asserted from
the first clock edge, so a control flop that reset leaves alone, or a read of
a RAM word that was never written, shows up in the run. An all-zero word is a
valid SECDED code word, so without these plusargs such a read would pass
unseen.

The seed N of a test is taken from its pytest node ID, as pytest prints it
(for example ``dv/tests/top/test_mailbox.py::test_mailbox[test_ring_full]``):

    N = zlib.crc32(node ID) mod (2^31 - 1) + 1

so a test sees the same start at every run and two tests see different ones.
A cocotb module run outside pytest takes the build folder, module and test
names instead. The run prints ``initial state seed N`` in its captured
output, and ``KH_INIT_SEED=N`` in the environment replaces the seed, to
repeat a failure or to try another start.

Verilator 5.052 draws one value per variable from the seed and the
variable's name. Every word of one array therefore starts with the same
value, while different arrays and flops start with different ones. A read
of an unwritten SECDED word still sees a random code, which is a valid code
word only once in 2^r for r check bits, so it is counted as corrected or
uncorrectable in almost every run. Words of one array never differ from one
another at the start, though, so a fault that needs two unwritten words to
differ is not found.

Within one simulation only the first cocotb test starts from random values.
The later tests of the same run start from the state that the test before
left, and then reset.

Random start values set these rules for the benches and the RAM wrappers:

- A bench writes reset at once, before it starts the clock, because cocotb
  applies the first clock edge before scheduled writes, and the logic would
  see a random reset at that edge.
- A check of the outputs in reset waits for a clock edge in reset, because a
  clock whose start value is high gives no edge at time 0.
- The ``kh_pkt`` bench checks only payload bytes written since reset,
  because the specification defines a payload byte only as last written.
- ``kh_ram_ecc_1r1w`` holds both its ports idle in reset, and
  ``kh_fifo_ram`` its read port, because the flops that drive them keep
  their start values until the first reset edge.

``test_initial_state_follows_seed`` (``dv/tests/unit/env``) checks that the
plusargs take effect. It reads every word of a ``kh_ram_1r1w`` of 32 words
that nothing has written, and the read register before its first read,
three times: seeds 11, 11 and 12. It requires known values, no zero word, the
same values for the same seed, and a different value in every word for the
other seed.

ECC end check
~~~~~~~~~~~~~

A test that injects no ECC error must count no corrected or uncorrectable
read. At unit level, the checker ``kh_chk_ecc_quiet`` (``dv/bind``) is bound
to the ``o_ecc`` report of ``kh_host_if``, ``kh_pkt``, ``kh_tx``, ``kh_rel``,
``kh_rx``, ``kh_mbx`` and ``kh_cq``, and to the error outputs of
``kh_ram_ecc_1r1w`` and ``kh_fifo_ram`` where one of them is the top of the
simulation. It fails the run at the first report after reset with a nonzero
count, naming the RAM code and the index. The checker is also bound inside
both NICs of the top-level bench. At top level, the end checks of every test
then read ``ECC_CORRECTED`` and ``ECC_UNCORRECTED`` of both nodes, which
must be zero, and empty the error log, which must hold no type 6 record.
These checks are done when the run has ``+kh_ecc_quiet``.

``kh_fmt``, ``kh_net`` and ``kh_axi_m`` hold no protected RAM and have no
report. ``kh_err`` takes the reports as inputs, and its test drives them.

A pytest test that flips bits carries the mark ``injects_ecc``. Without
arguments the mark exempts the whole test. With the names of cocotb tests,
the runner runs the other tests of the module first, in a simulation of
their own with the check, and the named tests after it in a second
simulation without. The named tests keep their own checks of the expected
reports.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - pytest test
     - Exempt cocotb tests
   * - every ``test_ecc`` case (top level)
     - all
   * - ``test_ram_ecc_1r1w``, ``test_fifo_ram_ecc``
     - all
   * - ``test_mbx_poison``
     - all
   * - ``test_host_if``
     - ``test_context_ecc``
   * - ``test_pkt`` (both builds)
     - ``ecc_single_bit``, ``ecc_double_bit``, ``ecc_cmd_single_bit``,
       ``ecc_cmd_double_bit``, ``deadline_time_word_ecc``
   * - ``test_tx_doorbells``
     - ``ecc_context_word``, ``ecc_pointer_word``, ``ecc_message_table``,
       ``ecc_job_table``
   * - ``test_rel_ecc``
     - every test but ``count_after_reset`` and ``count_back_to_back``
   * - ``test_rx`` with ``rx_ctx_cases``
     - ``context_ecc``, ``read_table_ecc``
   * - ``test_mbx`` small build
     - ``ecc_single_bit``, ``ecc_double_bit_packet_path``,
       ``ecc_double_bit_register_path``, ``ecc_double_bit_dedup_way``
   * - ``test_cq`` small build
     - ``ecc_single_and_double``, ``ecc_two_vis_at_once``
   * - ``test_cq_corner``
     - all
   * - ``test_mbx_ecc_pileup``
     - ``ecc_corrected_pileup``
   * - ``test_rel_corner``
     - ``track_ecc_resend_unsent``, ``next_ecc_rescue_blocked``
   * - ``test_rel_ecc_burst``
     - ``ecc_burst_corrected``, ``ecc_burst_uncorrected``
   * - ``test_tx_deadline``
     - ``deadline_word_ecc``

A counter that a mid-test reset clears is covered by the bound checker,
which sees every report, and not by the counter read at the end.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL and counts the
cover points below. With ``KH_COVERAGE=1`` every Verilator build of ``make
test`` gets ``--coverage-line`` and ``--coverage-user``, and each simulation
writes its counts to its own file under ``build/coverage/dat``. ``make
coverage`` then merges these files with ``verilator_coverage --write`` and
reports the files under ``rtl/`` only, per unit folder and for the whole RTL
(``rtl/pkg`` is reported as ``pkg``, and ``rtl/kh_nic.sv`` holds only
instances, so it has no point). It also reports the testbench bins of the
test-level cover points (see Cover points under Tests). It
fails when the whole RTL is below 90% of its lines or of its branches, when a
bound cover point or a test-level bin was never hit, and when the counts are
missing or were taken before the last change to a file under ``rtl/`` or
``dv/``. CI sets
``KH_COVERAGE=1``, so its one test run serves both targets. Without it,
``make coverage`` runs ``make test`` with coverage first. Testbenches and the
bound cover modules are not measured.

The merged counts stay in ``build/coverage``: ``merged.dat``, ``merged.info``
(lcov), an annotated copy of every source under ``annotate/``, the report in
``report.txt`` and every line and branch not hit in ``uncovered.txt``.

How lines and branches are counted
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator 5.052 gives each point in its ``.dat`` file a type and a source
span. It places points on procedural code only: each ``always`` block and
function body, and each arm of an ``if``, ``case`` or ``?:``. Continuous
assignments without ``?:``, declarations and instances carry no point, so
they are neither counted nor missed.

- A line is a source line inside the span of a ``line`` or ``branch``
  point. It is covered when any point that spans it was hit in any build,
  instance or test. These are the ``DA`` lines of ``verilator_coverage
  --write-info``, less the lines of the few cover statements inside the RTL,
  which are cover points of their designers and not part of this report.
- A branch is one arm of a decision. Verilator types the two arms of an
  ``if`` that is not part of an ``else if`` chain (its implied ``else``
  included) and the two arms of a ``?:`` as ``branch`` points. It types the
  arms of a ``case`` statement and of an ``if``/``else if`` chain as ``line``
  points with the comment ``case``, ``if``, ``elsif`` or ``else``. We count
  both kinds as branches, so every arm of every ``if``, ``case`` and ``?:``
  is one branch. A branch is covered when its point was hit in any build,
  instance or test.

The large and small unit builds and the two NICs of the top-level bench are
merged, so a line counts as covered when either build or instance reaches it.

Waivers
~~~~~~~

Every exclusion sits in ``dv/coverage_waivers.txt``, one a line: the file,
the text of the waived line or of the first and last line of a waived range,
and the reason. A waived line and every branch that starts on it leave both
counts. A waiver whose text matches no line fails the report, so waivers
cannot outlive the code. Code that is only untested is never waived.

.. list-table::
   :header-rows: 1

   * - Waived
     - Reason
   * - ``kh_ram_1r1w``, ``kh_ram_1rw``: the macro choice functions
     - evaluated only at elaboration, for the ``SYNTHESIS`` branch
   * - ``kh_secded_enc``, ``kh_secded_dec``: the parity matrix functions
     - evaluated only at elaboration
   * - ``kh_crc32_512``: ``shift_zero``, ``data_rows`` and ``state_rows``
     - evaluated only at elaboration, for the CRC matrices
   * - ``kh_host_regs``: ``slot_mask``
     - evaluated only at elaboration, for ``SLOT_MASK``
   * - ``kh_rel_decide``: the backoff count ``nacks`` held at 15
     - there is one backoff per attempt below ``RETRY_LIMIT``, which is at
       most 15, so the count never passes 14
   * - ``kh_mbx_ctx``: a teardown or ECC disable of the VI in the read cycle
       of its context write
     - a context write reaches only a VI that is disabled and not being torn
       down (access rule 6), and a teardown or disable names an enabled VI

Code under ``ifdef SYNTHESIS`` is not seen by the testbench builds and needs
no waiver.

Unit cases for coverage holes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit cases below reach lines and branches that the other tests leave
unhit, with a stimulus that the interface specification allows and expected
values from the specification or the unit's reference model. The ``make
coverage`` of ``.ci/run`` on the final RTL ran with every one of them and
left 5 lines and 2 branches unhit (5,973 of 5,978 lines and 2,438 of 2,440
branches, Figures below), all in the holes listed after the table.

.. list-table::
   :header-rows: 1
   :widths: 22 30 30 18

   * - Test
     - Drives
     - Checks
     - Reaches
   * - ``test_mbx_corner``: ``quiet_zero_lifetime``
     - ``LIFETIME`` written as 0 after reset, one message before the write
       and one after
     - the first dropped as quiet (``MBX_QUIET_DROP``), the second written
       and ACKed once the dedup clear is done
     - ``kh_mbx_quiet``, zero lifetime
   * - ``test_mbx_ecc_pileup``: ``ecc_corrected_pileup``
     - one bad bit in every context and pointer word of a VI and in the four
       ways of a message's set, and a register read of the VI's pointers
       reported in the cycle of the message's decision
     - all nine corrected reads counted, reported from the decision cycle
       to at most three cycles after it, and the message ACKed
     - ``kh_mbx_ecc``, count carry
   * - ``test_rel_corner``: ``short_timer_horizon``
     - ``TIMEOUT`` 96 and ``BACKOFF_BASE`` 64 with one packet tracked, which
       is below the software minimum of ``2 * NUM_TRACK``. A lost copy, a
       NACK FAULT, then a lost last copy at ``RETRY_LIMIT`` 3
     - every resend between its deadline and 64 cycles after it, and the
       channel ends ``TIMEOUT`` within ``DRAIN + 128`` of the last copy
     - ``kh_rel``, wheel horizon under four slots
   * - ``test_rel_corner``: ``track_ecc_resend_unsent``
     - two bad bits in the static tracking word of two entries whose resend
       has not left, found by a late ACK. One resend is cancelled and the
       other's copy is dropped as expired
     - one ``0x10`` report per entry, both channels end ``ECC``
     - ``kh_rel_decide``, ``ECC`` kept at a cancel and at an expired copy
   * - ``test_rel_corner``: ``next_ecc_rescue_blocked``
     - two bad bits in the next pointer at the head of a timer list of eight
       entries, and answers with a stale generation for the seven cut off
       on every cycle of the rescue scan
     - one ``0x13`` report, each packet resent once within its deadline plus
       ``4096 + 4 * NUM_TRACK`` and the resend bound, then ACKed
     - ``kh_rel_rescue``, scan held behind a waiting rescue
   * - ``test_pkt_corner``: ``teardown_with_backlog``
     - launches of two VIs waiting in the backlog for tags, then a teardown
       of the second VI
     - busy while the entries of its time wait, nothing sent for the VI, its
       channels still ``ONGOING``, the other VI's launches sent
     - ``kh_pkt_engine``, teardown backlog count
   * - ``test_rx``: ``rx_corner`` ``read_teardown_ecc``
     - a teardown with ``ecc`` set while two chunks of the VI have writes
       outstanding
     - both chunks end ``ECC``, a later READ_RESP gets NACK PROT, the other
       VI's chunk ends OK
     - ``kh_rx_rtab``, ECC close of an open chunk
   * - ``test_rx``: ``rx_corner`` ``teardown_meets_closing``
     - a teardown of a VI whose finished chunk waits behind another VI's done
       record
     - busy until the VI's record is taken, both chunks OK
     - ``kh_rx_rtab``, fence of a closing chunk
   * - ``test_cq_corner``: ``ecc_context_merge``
     - a partial context write onto a context word with two bad bits, then
       ``ENABLE``
     - one uncorrectable report with ``0x30`` and the VI, then records of the
       VI written as usual
     - ``kh_cq_ctx``, context report of the register path
   * - ``test_cq_corner``: ``ecc_register_meets_record``
     - a ``CQ_HEAD`` read and a record intake of two VIs that find two bad
       bits in one cycle
     - the register path named with two errors, the record's VI disabled and
       named once by the scan
     - ``kh_cq_ctx``, record error not named
   * - ``test_cq_corner``: ``ecc_scan_meets_error``
     - a third VI's error in the cycle the scan reaches a VI that waits for it
     - the third VI named first, the waiting VI named once after
     - ``kh_cq_ctx``, scan held by an error
   * - ``test_tx_corner``: ``teardown_before_done``
     - the message done from ``kh_rel`` two cycles after the teardown pulse
       of its VI
     - no CQ record of the VI, the teardown ends, a later message of another
       VI completes
     - ``kh_tx_sched``, done of a torn-down entry
   * - ``test_tx_corner``: ``teardown_with_cancels``
     - resends of a stopped message, which become cancels, and a teardown
       while cancels wait for ``kh_rel``
     - one cancel per resend, no copy, the teardown ends
     - ``kh_tx_out``, cancel count at teardown
   * - ``test_tx_corner``: ``resend_faults_back_to_back``
     - 24 one-line WRITE resends whose source page faults, with the payload
       port ready 5% of cycles under a message of another VI
     - one page-fault cancel per resend with its tag, no copy, the other
       message whole
     - ``kh_tx_src``, page-fault resend held by the reader
   * - ``test_fmt_corner``: ``rx_both_vcs_bad_crc_burst``
     - 16 one-flit packets with a bad CRC on each VC at full rate
     - ``RX_CRC_ERR`` counts 32. It counted 23 before the backlog was
       sized for the credit limit
     - ``kh_fmt_rx``, counter backlog full

Two holes are left, the two lines and one branch unhit in ``tx`` and the
three lines and one branch in ``rel``:

- ``source_lines`` in ``kh_tx_src``, whose ``return`` inside an ``if`` is
  reached but not counted by Verilator 5.052.
- The relink in ``kh_rel_decide`` of a due resend whose entry still has a
  node in a parked list, or whose VC's list is full. No test reaches it.

Figures
~~~~~~~

These are the figures that ``make coverage`` reported in ``.ci/run`` on the
final RTL (``make test`` with ``KH_COVERAGE=1``: 206 tests passed), with
the waivers above. Every cover point below was hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``axi_m``
     - 154 of 154 (100.0%)
     - 86 of 86 (100.0%)
   * - ``common``
     - 305 of 305 (100.0%)
     - 145 of 145 (100.0%)
   * - ``cq``
     - 380 of 380 (100.0%)
     - 151 of 151 (100.0%)
   * - ``err``
     - 178 of 178 (100.0%)
     - 57 of 57 (100.0%)
   * - ``fmt``
     - 329 of 329 (100.0%)
     - 114 of 114 (100.0%)
   * - ``host_if``
     - 380 of 380 (100.0%)
     - 122 of 122 (100.0%)
   * - ``mbx``
     - 643 of 643 (100.0%)
     - 266 of 266 (100.0%)
   * - ``net``
     - 253 of 253 (100.0%)
     - 117 of 117 (100.0%)
   * - ``pkg``
     - 6 of 6 (100.0%)
     - none
   * - ``pkt``
     - 341 of 341 (100.0%)
     - 144 of 144 (100.0%)
   * - ``rel``
     - 1,332 of 1,335 (99.8%)
     - 503 of 504 (99.8%)
   * - ``rx``
     - 636 of 636 (100.0%)
     - 276 of 276 (100.0%)
   * - ``tx``
     - 1,036 of 1,038 (99.8%)
     - 457 of 458 (99.8%)
   * - whole RTL
     - 5,973 of 5,978 (99.9%)
     - 2,438 of 2,440 (99.9%)

Cover points
~~~~~~~~~~~~

Each point is an SVA cover property, or a bin of a covergroup with a plain
cross, in a module under ``dv/bind`` that is bound into the RTL module named.
The bound modules watch ports where they can, so they follow the RTL through
internal changes. A hit of a property is a cycle in which it held, summed over
every test and both NICs. A point with no hit fails ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 40 22 8 30

   * - Cover point
     - Property, bound into
     - Hits in ``make coverage``
     - Hit by
   * - A full answer queue holding VC1: the VC1 hold on while answers still arrive
     - ``c_answer_queue_holds_vc1``, ``kh_rel``
     - 631
     - ``test_rel``, ``test_rel_ecc``, ``test_b_hold_ack_burst``
   * - A resend requested while its packet's ACK arrives: an ACK of the entry within 16 cycles of its resend request
     - ``c_resend_meets_ack``, ``kh_rel``
     - 137
     - ``test_rel``, ``test_rel_cases``, ``test_rel_race``
   * - A mailbox ring full: NACK FULL decided
     - ``c_ring_full``, ``kh_mbx``
     - 72
     - ``test_mbx_small``, ``test_ring_full``
   * - A dedup set busy: every way of the set taken, NACK BUSY decided
     - ``c_dedup_set_busy``, ``kh_mbx``
     - 5
     - ``test_mbx_small``
   * - A page fault on a middle beat: a B response with a page fault for a packet whose other burst was written
     - ``c_fault_mid_packet``, ``kh_rx_wr``
     - 6
     - ``test_rx_small``, ``test_page_straddle_fault``
   * - A path failing with packets on it: a path marked failed less than ``TIMEOUT`` after a packet was given it
     - ``c_path_fails_loaded``, ``kh_net``
     - 86
     - ``test_path_fails_loaded``, ``test_recovery``, ``test_recovery_sustained``, four reset tests
   * - Teardown under traffic: the teardown waits on a unit that still holds work of the VI
     - ``c_teardown_under_traffic``, ``kh_err``
     - 47,547
     - ``test_teardown_under_traffic``, the ECC teardown tests, ``test_err``
   * - An answer passing VC1 data: an answer taken while a VC1 data flit waits for ``kh_fmt``
     - ``c_answer_passes_vc1_data``, ``kh_net``
     - 53
     - ``test_net``, ``test_answer_behind_held_read_resp``,
       ``test_answers_behind_stalled_reads``, ``test_b_hold_reads_both_ways``
   * - Both VCs out of credit: on each VC, what waits needs more flits than the link credits left
     - ``c_both_vcs_out_of_credit``, ``kh_net``
     - 1,338
     - ``test_both_vcs_out_of_credit``
   * - 32 reads outstanding on the memory port
     - ``c_reads_outstanding_32``, ``kh_axi_m``
     - 917
     - ``test_axi_m``
   * - 32 writes outstanding on the memory port
     - ``c_writes_outstanding_32``, ``kh_axi_m``
     - 550
     - ``test_axi_m``
   * - 32 reads and 32 writes outstanding at once
     - ``c_reads_and_writes_outstanding_32``, ``kh_axi_m``
     - 272
     - ``test_axi_m``
   * - Every ECC RAM code with one and with two bits in error
     - ``cg_ecc_ram``, ``kh_ram_ecc_1r1w``, ``kh_tx_msg`` and ``kh_rel_free``
     - 56 bins
     - see below

The ECC point is a covergroup in ``kh_cover_ecc``, bound into every
``kh_ram_ecc_1r1w``. It takes the RAM code of the table of ECC RAM codes in
the interface specification from the wrapper's place in the hierarchy, because
the wrapper has no code of its own, and crosses it with one or two bits in
error. The RDMA message table holds both messages (``0x21``) and served jobs
(``0x22``), so its hits are taken from a second instance bound into
``kh_tx_msg``, which sees which entry was read. The kh_rel free list keeps its
code words inside ``kh_fifo_ram``, so a third instance is bound into
``kh_rel_free``. Every one of the 56 bins was hit in ``make coverage``:

.. list-table::
   :header-rows: 1

   * - RAM code
     - One bit
     - Two bits
   * - ``0x01``
     - 10
     - 4
   * - ``0x08``
     - 17
     - 13
   * - ``0x09``
     - 2,762
     - 3,773
   * - ``0x0A``
     - 23
     - 27
   * - ``0x10``
     - 13,781
     - 23,775
   * - ``0x11``
     - 110
     - 515
   * - ``0x12``
     - 2
     - 2
   * - ``0x13``
     - 3
     - 5
   * - ``0x14``
     - 1,305
     - 3,924
   * - ``0x15``
     - 385
     - 509
   * - ``0x16``
     - 63
     - 47
   * - ``0x18``
     - 401
     - 1,536
   * - ``0x19``
     - 11
     - 11
   * - ``0x20``
     - 706
     - 1,248
   * - ``0x21``
     - 48
     - 2
   * - ``0x22``
     - 19
     - 5
   * - ``0x28``
     - 452
     - 1,455
   * - ``0x29``
     - 20
     - 21
   * - ``0x2A``
     - 4
     - 23
   * - ``0x2B``
     - 48
     - 26
   * - ``0x2C``
     - 48
     - 25
   * - ``0x2D``
     - 47
     - 24
   * - ``0x30``
     - 601
     - 1,290
   * - ``0x31``
     - 711
     - 1,195
   * - ``0x32``
     - 2
     - 2
   * - ``0x33``
     - 557
     - 1,356
   * - ``0x34``
     - 2
     - 5
   * - ``0x35``
     - 2
     - 4

Cost of coverage
~~~~~~~~~~~~~~~~

We timed the same work plain and with coverage on a machine shared with other
jobs (load average between 15 and 45 on 8 cores), so the CPU times compare
better than the wall times.

.. list-table::
   :header-rows: 1

   * - Work
     - Plain, wall and CPU
     - Coverage, wall and CPU
   * - ``kh_axi_m`` and ``kh_net`` unit tests, ``-n 2``
     - 237 s, 81 s
     - 226 s, 90 s
   * - ``test_bringup`` alone, with the build of the two-NIC bench
     - 477 s, 238 s
     - 562 s, 324 s
   * - every test, ``-n 2``
     - not run
     - 1,731 s, 2,786 s

A coverage build costs about a tenth more CPU for the unit tests and about a
third more for the two-NIC bench, most of it in compiling the larger model.
Running the tests twice, once plain and once with coverage, would cost well
over the whole test time again, so CI runs them once with ``KH_COVERAGE=1``.
``make coverage`` then only merges and reports, which takes a few seconds.

Not covered
-----------

- Two bits in both the job word and the reply word of a served read, which
  the specification lets end the READ at its read timeout.
- The ``0x15`` rule that a teardown stays busy until every entry live at its
  start is free. When an entry is freed is not seen at the ports, so the ECC
  tests check only that the teardown ends and that nothing of the VI leaves
  after it. ``test_teardown_fence`` checks the outcome that the rule is for,
  that nothing of the VI lands after done.
- A resend that never leaves. The resend check judges each copy that
  leaves, and a missing copy shows only in the operation's end state.
- The end of a poisoned dedup set after ``L + H``, because no test can
  choose the set of a new message.
