Design review
=============

The plan was reviewed against the requirements before design work, by
reviewers who had no part in it, and again in a second reading of the plan.
Each row is a case they showed to fail on the plan, the change made, and the
test or run that covers it. A row whose test is not in the tree yet is named
in the known-issues list of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An ACK of message M and the launch of another packet of M enter the
       kh_rel pipeline a cycle apart on different entries. Both read the same
       counts and the second write-back loses the first, so M never completes
       or completes early.
     - high
     - kh_tx counts launches and sends one final count. kh_rel keeps only the
       finished count, and forwards the message record to every event behind
       its writer.
     - kh_rel unit tests ``messages`` and ``pipe_no_msg_fwd``, and the kh_rel pipeline model under ``make model``
   * - 2
     - A 64 KiB read chunk at local offset 0x200 spans 65 packets, and its
       64-bit bitmap aliases two of them.
     - high
     - Chunks are cut at 64 KiB boundaries of the local VA, and the bitmap is
       indexed by VA bits 15:10.
     - top-level ``test_read_sizes`` (64 KiB and 200 KiB at local offsets 0x200 and 0x3C0), kh_tx unit test ``read_chunks``
   * - 3
     - READ_REQ lacks the initiator's destination VA, so the owner cannot
       place bytes at the initiator's alignment.
     - high
     - READ_REQ carries source and destination VA. READ_RESP carries the read
       tag and its destination VA.
     - top-level ``test_read_sizes`` with offsets 0x10 and 0x30, kh_rx unit test ``read_placement``
   * - 4
     - Slot 1's B response returns before slot 0's, message 2 is ACKed with
       the tail at 0, and a fault on slot 0 then rolls back and overwrites it.
     - high
     - A message is ACKed only when the published tail passes its slot, and
       tails advance only over contiguous completed slots.
     - kh_mbx unit test ``fault_after_later_response``, top-level ``test_slot_fault_out_of_order``
   * - 5
     - After a slot fault the retry of slot 10's message and the next message
       both write slot 11 while its first write is still outstanding.
     - high
     - The mailbox stops reserving until every slot write has its B response,
       then NACKs FAULT everything past the published tail and rolls back.
     - kh_mbx unit test ``fault_in_middle``
   * - 6
     - A copy resent just before the retry limit waits in both NICs, reaches
       the receiver after its dedup entry expired, and is enqueued twice.
     - high
     - The stop at L - W - H is checked as the head flit leaves. The receiver
       judges age at head arrival, drops mailbox packets held over H, and the
       sweep clears only entries older than L + H.
     - kh_net unit test ``mbx_retry_stop``, kh_mbx ``hold_bound``, kh_rel ``proto_mbx_no_stop_at_depart``, top-level ``test_mailbox_retry_stop``, and the protocol model under ``make model``
   * - 7
     - After one node resets, its tags restart and an old ACK completes a new
       packet, or its empty dedup table takes a retry of a delivered message.
     - high
     - Every answer echoes the requester's incarnation and mismatches are
       dropped. Mailbox packets are dropped for one lifetime after the
       lifetime register is written following reset.
     - top-level ``test_reset_receiver_in_traffic`` and ``test_reset_sender_in_traffic``, kh_mbx ``quiet_period`` and ``proto_mbx_no_inc_echo``
   * - 8
     - A failed message completes while packet 4's allocation is still
       waiting, and that allocation later counts toward the slot's next
       message.
     - high
     - Launches are counted at tag assignment in kh_tx, a stop handshake
       returns the final count, and allocations carry the message generation.
     - kh_rel ``pipe_final_after_stop``, kh_tx ``stop_around_tag``, top-level ``test_prot_with_siblings``
   * - 9
     - Without a source buffer, reads land in the staging slots, which are
       held for the read latency, and goodput falls to 9 to 49%.
     - high
     - A 256-beat landing buffer in kh_tx, measured at a 200-cycle memory
       latency.
     - top-level ``test_goodput_one_way`` (94.1%), kh_tx unit test ``goodput``
   * - 10
     - RX credits that cover only the link give about 30% goodput, because
       store-and-forward holds each credit for the round trip and the packet.
     - high
     - 64-flit ingress buffers per VC and a stated credit round trip of at
       most 24 cycles.
     - kh_net unit test ``rx_buffers``, top-level ``test_goodput_one_way``
   * - 11
     - A mailbox packet behind a 1 KiB write leaves the shared VC0 buffer 16
       beats late and misses the 10-cycle RX target.
     - high
     - kh_fmt dispatches each packet by opcode into its consumer's own buffer
       as it arrives.
     - top-level ``test_rx_latency`` (7 cycles behind a 1 KiB write) and ``test_behind_writes``
   * - 12
     - kh_mbx needs four one-port RAM accesses per message, and bursts back
       up past the latency target.
     - medium
     - One RAM per way read in parallel, pending entries in flops, one RAM
       write per message, a rate of one packet every two cycles.
     - kh_mbx unit test ``burst_latency``, top-level ``test_burst_two_senders``
   * - 13
     - Allocation, answer and timer pop exceed one event per cycle for
       two-flit packets, and a starved allocation lets a head flit leave
       before its entry is written.
     - medium
     - Allocation is a blind write outside the pipeline, free and linked bits
       sit in flops, and the entry is written before its head flit leaves.
     - kh_rel unit test ``line_rate``, top-level ``test_back_to_back_all_channels`` (no stale answer)
   * - 14
     - Two instances writing to each other carry one ACK flit per packet, so
       the ceiling is 88.9% and little slack remains.
     - medium
     - No change. The target is measured one way, and the two-way figure is
       reported.
     - top-level ``test_goodput_both_ways`` (88.9%)


Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A WRITE copy delayed in the fabric lands after a resent copy was ACKed
       and the operation reported OK, overwriting newer data.
     - high
     - A WRITE sent more than once finishes no earlier than ``DRAIN`` cycles
       after its last copy left, and the receiver drops WRITEs held over H
       before their memory write.
     - kh_rel ``proto_write_no_drain`` and ``drain_and_resend_pending``, kh_rx ``hold_bound``, and the protocol model
   * - S2
     - A resend waiting for its source read is overtaken by the late ACK of
       the first copy. The operation completes, the user refills the buffer,
       and the resend sends the new bytes to the old destination.
     - high
     - A packet with a resend requested but not yet departed or cancelled is
       not finished by an ACK. It finishes when the copy leaves or is
       cancelled.
     - kh_rel ``drain_and_resend_pending`` and ``proto_write_no_resend_hold``, and the protocol model
   * - S3
     - Two messages to a dedup set with one free way both miss and both
       become pending. The second is delivered with no way left.
     - high
     - Pending entries count as occupied ways, and the way is reserved at
       accept.
     - kh_mbx unit test ``set_full_with_pending``
   * - S4
     - A retry's lookup reads the dedup RAM just before the original's
       delivery write and checks the pending table just after its entry was
       removed, so it is enqueued twice.
     - high
     - A delivered pending entry stays visible until every lookup that began
       before its RAM write has decided.
     - kh_mbx unit test ``retry_races_delivery``
   * - S5
     - A READ_RESP has one incarnation field. After the owner resets, the
       initiator's ACK echoes the initiator's value and the owner drops it,
       so every READ_RESP is resent to the limit.
     - high
     - READ_RESP carries the owner's incarnation (echoed) and the
       initiator's (checked) in separate fields.
     - kh_rx unit test ``wrong_incarnation``. A top-level READ across a reset of the owner is not written yet
   * - S6
     - The lazy timer wheel cannot move an entry to an earlier deadline, so a
       NACK backoff or a reused entry waits for a far slot.
     - high
     - No entry is linked further ahead than the shorter of ``TIMEOUT`` and
       ``BACKOFF_BASE``, so an entry popped early is relinked.
     - kh_rel ``pipe_no_link_min``, ``backoff_and_limit`` and ``resend_timing_light``
