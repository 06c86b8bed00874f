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

Some values are left open by the specification, and the model does not check
them:

- whether a rejected launch (``BAD_DESC``) advances ``PKT_LAUNCH`` and the
  launch count,
- ``RX_PACKETS`` once a packet with a good CRC has been dropped by a later
  check,
- which bytes of a faulting WRITE landed on pages without a fault,
- ``TIME``, ``STATUS`` and ``PATH_STATUS`` read values.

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
     - 600

Each test ends by waiting until the model expects no packet and no answer and
the fabric is empty, then checks every channel state, the memory written by
each WRITE, every mailbox ring and ``MBX_TAIL``, every event counter of both
instances, and the protocol checkers of the fabric, memory and host models.
Every test has a cycle watchdog.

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
   * - ``test_burst_two_senders``
     - Eight injected messages two cycles apart from a third node and four
       from node 0, into one mailbox
     - Twelve slots, eight ACKs to the injecting node, RX latency
     - review finding 12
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
   * - ``test_reset_receiver_in_traffic``, ``test_reset_sender_in_traffic``
     - Reset of one node in mid-traffic while the peer keeps sending, a store
       in the first cycle after reset, reprogramming with a new incarnation
     - No false completion, no duplicate mailbox entry across the reset,
       quiet period drops, traffic flows both ways afterwards
     - review finding 7, reset rules

Cover points
------------

Each cover point is reached by the test named, and the test fails when it is
not reached.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - every alignment 0 to 63 and every size 1 to 64 of a packetizer write
     - ``test_sizes_alignments``
   * - a mailbox ring wraps on both nodes
     - ``test_many_vis_both_ways``
   * - NACK FULL sent and the message delivered after ``MBX_HEAD`` moves
     - ``test_ring_full``
   * - a mailbox packet arrives within two cycles of a write's last flit
     - ``test_behind_writes``
   * - a slot write faults while later slot writes of the mailbox are out
     - ``test_slot_fault_out_of_order``
   * - ``RETRY_LIMIT`` copies of one packet
     - ``test_page_straddle_fault``
   * - each SLVERR reason 1 to 9
     - ``test_slverr_reasons``
   * - each receive drop counter except framing
     - ``test_malformed_dropped``, ``test_corrupt_dropped_and_resent``
   * - an ACK of an older attempt arriving after the resend, then a
       duplicate ACK
     - ``test_late_ack_then_duplicate``
   * - mailbox packets dropped in the quiet period after a reset
     - ``test_reset_receiver_in_traffic``

Recovery, corner cases and teardown
-----------------------------------

These tests share the RDMA bench and add mailbox senders with exactly-once
checks. The timers are set for the small build (``TIMEOUT`` 1024,
``BACKOFF_BASE`` 512, ``RETRY_LIMIT`` 8, ``FABRIC_LAT`` 400, ``RX_HOLD`` 512,
``DRAIN`` 1536, ``LIFETIME`` 16384).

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
       clean one (printed as ``RECOVERY``)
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
       unaffected

Not covered
-----------

- Framing errors on the link, because the fabric model only delivers framed
  packets.
- ECC, which is not built.
- The receive hold bound ``H`` at the top level (the unit tests of kh_rx and
  kh_mbx cover it).
- An RDMA READ across a reset of the owner.
