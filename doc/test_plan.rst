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
       progress. In the first cycle after reset, a host AW and W beat and a
       READ_REQ flit for a disabled VI are presented
     - Every valid and ready output low during reset, AW taken in the first
       cycle, no memory or fabric request in it, the write takes effect, the
       flit is answered NACK PROT with credits at their reset values, traffic
       flows both ways after reprogramming
     - reset of one node, first access after reset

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
   * - each receive drop counter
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
       512, ``DRAIN`` 3,500, ``LIFETIME`` 6,000)
     - ``MBX_HOLD_DROP`` counted, unanswered copies no fewer than the hold
       drops and no more than the hold drops and duplicates, each dropped
       copy of node 0 sent again unless its message was ACKed or timed out,
       no copy after ``L - W - H``, every message in its ring at most once and
       exactly once when ACKed
   * - ``test_b_hold_ack_burst``
     - a 128 KiB WRITE whose receiver holds every B response for 2,000
       cycles, with ``TIMEOUT`` 16,384, ``RX_HOLD`` 6,000 and ``DRAIN``
       12,000. The fabric holds the ACKs until the receiver stops sending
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

SECDED error injection
----------------------

These tests share the recovery bench and run background traffic on VIs 1 to
4 of both nodes throughout: RDMA WRITEs and READs, mailbox messages and
packetizer writes, all checked against the model. Errors are injected by
flipping bits of one word in the behavioural array of a RAM wrapper, never
through a port of the design. Each RAM gets its own victim VI, so a
teardown leaves the others untouched. The timers are those of the recovery
tests except ``RETRY_LIMIT`` 4, ``FABRIC_LAT`` 200, ``RX_HOLD`` 200,
``DRAIN`` 1,000 and ``LIFETIME`` 3,000.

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

Every ECC test also checks that ``ECC_UNCORRECTED`` equals the type 6
records plus ``LOG_OVERFLOW``, that the other node counts nothing, that no
mailbox ring holds a message twice, and that the watchdog never fires.

Not covered
-----------

- ECC at the top level in the other words behind codes ``0x10``, ``0x13``,
  ``0x14``, ``0x15`` and ``0x22``: the owner copy and dynamic part of the
  tracking words, the second timer link RAM, the message generation copy,
  the launched counts, the teardown copies of the counts, and the reply word
  of a served job. The kh_rel and kh_tx unit tests inject both kinds of
  error into each of them.
- The end of a poisoned dedup set after ``L + H``, because no test can
  choose the set of a new message.
