Design review
=============

We worked concrete cases through the plan against the requirements before
design work, and again through its second version. Each row is a case shown
to fail, its severity, the fix or the reason for none, and the test or run
that exercises the fix. Later changes to the architecture and the built
design got the same treatment, and their rows follow in sections of their
own.

Figures in the last column come from ``make test`` on the small build, and
timing figures from ``make synth``. A figure marked as before a change comes
from the same test on the RTL before it, and a figure in a failing case
describes the design before its fix. ``make model`` was not run on the final
RTL, so a row that names the protocol or pipeline model rests on the last
run of that model, which the protocol check notes give. A row whose fix no test checks is
listed in the known issues of the README, and rows that changed documents
only say so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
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
     - top-level ``test_rx_latency`` (10-cycle target behind a 1 KiB write) and ``test_behind_writes``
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
     - Test or run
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
     - kh_rx unit test ``wrong_incarnation``, top-level
       ``test_read_across_owner_reset`` (a READ served after the owner's
       reset completes with its data, and its READ_RESPs carry the owner's
       new incarnation)
   * - S6
     - The lazy timer wheel cannot move an entry to an earlier deadline, so a
       NACK backoff or a reused entry waits for a far slot.
     - high
     - No entry is linked further ahead than the shorter of ``TIMEOUT`` and
       ``BACKOFF_BASE``, so an entry popped early is relinked.
     - kh_rel ``pipe_no_link_min``, ``backoff_and_limit`` and ``resend_timing_light``


Per-VI state in RAM and SECDED
------------------------------

We worked cases through the change that moved per-VI state into SECDED
RAMs and added SECDED to every control RAM from the requirements and the
microarchitecture notes alone, before its RTL. The first sixteen rows are the
faults found that way. The rest were found while the units were built, and
the last rows come from the answer path and packetizer work that went with
the change, and from the timing and recovery work that followed it (A3, A4).

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - An uncorrectable departure time is replaced by the current time, which
       restarts a mailbox message's age, so a retry can reach the receiver
       after its dedup entry expired and be enqueued twice.
     - high
     - For the mailbox age the oldest possible time is used, so the copy
       expires and reports TIMEOUT. The current time is used only for the
       drain.
     - kh_rel ``depart_path_ecc_double``
   * - R2
     - A ``DB_TAIL`` write in the cycle the fetcher reads the tail is missed
       by the head and tail compare, which then clears the pending bit, so
       the new descriptors are never fetched.
     - high
     - The pick clears the pending bit, the fetch sets it again while
       descriptors remain, and a ``DB_TAIL`` write sets it in any cycle. Head
       and tail are written only by the one read-modify-write stage.
     - kh_tx ``doorbell_meets_fetch``, ``doorbell_back_to_back``
   * - R3
     - A launch of one VI and a free of another in the same cycle both need
       the write port of one live-count RAM, so an update is lost and a
       teardown ends while a packet is live.
     - high
     - One RAM per event stream: launched and freed counts in kh_rel,
       reserved and published tails in kh_mbx, reservation count and head in
       kh_cq.
     - kh_rel ``count_back_to_back``, kh_mbx ``same_vi_back_to_back``, kh_cq
       ``same_vi_meetings``
   * - R4
     - RAMs hold random words after reset. The first lookup of a dedup set,
       or of a count or pointer word, reads garbage that decodes as an
       uncorrectable error or as a live entry.
     - high
     - Words are never trusted before their first write: written-since-reset
       or fresh bits, zeroing at ``ENABLE`` rising, or entries read only after
       allocation. A read of an unwritten word never reports an error.
     - every unit test checks that no ECC report appears without an injected
       error, kh_rel ``count_after_reset``, kh_pkt ``ecc_cmd_single_bit``
   * - R5
     - A served job whose word is lost frees its slot while its source reads
       are outstanding, so a late beat leaves as another job's data.
     - high
     - The slot is freed only when no packet of the job is left in kh_tx,
       and plans built after the error issue no read.
     - kh_tx ``ecc_job_table``, assertion ``a_job_freed_drained``
   * - R6
     - A read chunk closed at once on an ECC error lets a late write land in
       a buffer that software already reuses.
     - high
     - The chunk closes only after every accepted write has its B response.
       The outstanding count stays in flops.
     - kh_rx ``read_table_ecc``
   * - R7
     - A message-table error loses the count of assigned tags, so the final
       count is wrong and the message completes early or never.
     - medium
     - The launch count is held in flops apart from the table word.
     - kh_tx ``ecc_message_table``
   * - R8
     - A lost message record cannot tell when its packets have drained.
     - medium
     - The record is rebuilt as poisoned from a separate generation copy, and
       a walk over the entries ends the message with ``ECC`` within two walks
       of its last free. A done bit in the copy keeps it from completing
       twice.
     - kh_rel ``msg_ecc_double``, ``msg_ecc_owed``
   * - R9
     - A timer sweep with no reserved slots never runs under full load, and
       one that pops entries still linked in a list cross-links the lists.
       Timer pops themselves had the lowest issue priority, so answers on
       every cycle (or chunk completions and final counts offered on every
       cycle) kept every pop out, and no retransmission, timeout or rescue
       happened while they lasted.
     - high
     - At a cut every linked entry is marked suspect and each is cleared when
       popped. After one full turn of the wheel the suspects still marked are
       exactly the cut-off entries, and one scan pops each once, so nothing is
       linked twice. A counter of refused cycles puts a waiting pop ahead of
       answers after 15 cycles, and a rescue at once. While the pop waits for
       the resend cap, departures and cancels also pass answers. A pop issues
       within 18 cycles under any load, and a cut-off entry is popped within
       4,096 + ``4 * NUM_TRACK`` cycles of the cut while the wheel keeps up
       with time.
     - kh_rel ``next_ecc_double``, ``next_ecc_full_load``,
       ``timer_full_load``, pipeline model ``pipe``
   * - R10
     - ``o_rsv_ready`` must be answered in its request cycle, which a RAM read
       cannot do.
     - medium
     - A per-VI room bit in flops, kept exact by the count stage.
     - kh_cq ``same_vi_meetings``, ``reserve_to_full``
   * - R11
     - A context write refused for an error in the master copy has already
       been merged by the units that snoop it, and every later partial write
       is refused again.
     - medium
     - A context write is never refused. A partial write merges into zeros, a
       full one does not read, and software rewrites the whole line.
       kh_pkt drops a partial write onto an unreadable word instead, so the
       next launch finds the error.
     - kh_host_if ``test_context_ecc``, kh_rx ``context_ecc``, kh_pkt
       ``ecc_cmd_double_bit``
   * - R12
     - Two events of one VI read the same bad word, both report it, and a
       queued second teardown later tears down the re-enabled VI.
     - medium
     - The merge stage checks ``ENABLE`` again, so a disabled VI reports
       nothing. kh_err keeps one request bit per VI.
     - kh_err ``test_ecc_teardown``, kh_mbx ``ecc_double_bit_packet_path``,
       kh_cq ``ecc_two_vis_at_once``
   * - R13
     - A mailbox message accepted before a teardown and not yet published
       had no defined answer, so it could be ACKed and never appear.
     - medium
     - It gets NACK PROT once the VI's slot writes have their B responses.
     - kh_mbx ``teardown_drain``, ``teardown_meets_accept_and_head``
   * - R14
     - Events with no ready and ``ENABLE``-rising pointer writes meet on one
       write port, and register reads meet datapath reads on one read port.
     - medium
     - No-ready events take the ports first, register accesses next, and
       stallable stages wait. Each unit note gives the priority.
     - kh_cq assertions ``a_*_port_free``, kh_rx ``context_meets_heads``
   * - R15
     - With a two-cycle read, a one-word forward misses the write two
       cycles back.
     - low
     - Every new RAM uses the one-cycle read (``OUT_REG`` 0) with a one-deep
       forward.
     - kh_pkt ``context_write_meets_launches``, kh_rx ``context_meets_heads``
   * - R16
     - The per-VI flops left in the plan added up to more than 8,192.
     - low
     - Per-unit allotments in the microarchitecture notes. Channel flags
       folded into the state and codes moved to RAM in kh_pkt.
     - per-VI flop count in the synthesis notes
   * - U1
     - A teardown busy bit of kh_pkt stays high for good when an output
       queue pops in the pulse cycle.
     - high
     - Pops in the pulse cycle are subtracted.
     - kh_pkt ``teardown_meets_launches``
   * - U2
     - A ``TD_START`` on its way through kh_host_if when kh_err starts an ECC
       teardown is ignored.
     - high
     - kh_err holds it in a one-entry slot and starts it afterwards.
     - kh_err ``test_ecc_teardown``
   * - U3
     - A flipped bit in a packetizer command line goes out with a good CRC
       to a wrong address.
     - high
     - Command lines in their own SECDED RAMs. A launch on an unreadable
       word sends nothing and ends NACKED ``ECC``.
     - kh_pkt ``ecc_cmd_double_bit``
   * - U5
     - A lost tracking word leaves nothing that names the packet's owner, so
       its message never ends.
     - high
     - An owner copy in a separate RAM, written at allocation. The packet
       fails with ``ECC`` through the normal failure path.
     - kh_rel ``track_ecc_double``, ``track_ecc_resend``
   * - U4
     - A delivery into a poisoned dedup set rewrites the bad way, and the
       later clear of the poison wipes a live entry.
     - high
     - The delivery takes its way out of the clear.
     - kh_mbx unit test ``poison_delivery_and_clear``
   * - A1
     - A burst of more than 32 answers of one message overflows the kh_rel
       answer queue (43 of 100 lost), and every lost ACK costs a timeout.
     - high
     - The message record is forwarded to every event behind its writer, so
       answers issue one per cycle. kh_rel holds VC1 ingress in kh_net
       while its answer queue could fill.
     - kh_rel ``same_message_answers_200``, ``answer_mix_full_rate``,
       ``vc1_hold_no_wait``, kh_net ``rx_vc1_hold``, top-level
       ``test_b_hold_ack_burst``, pipeline model ``pipe_no_msg_fwd``
   * - A2
     - A packet failure that waits out its drain lets kh_tx launch packets of
       the failing message for up to ``DRAIN`` cycles.
     - medium
     - The stop is sent when the failure is decided.
     - kh_rel ``stop_at_failure``, top-level ``test_prot_stops_message``
   * - A3
     - An RDMA resend reads its source again only once it is due, so on an
       idle port the copy leaves 242 to 316 cycles after its timeout or
       backoff (a memory read of 200 cycles in the testbench), against the
       64 cycles the specification gave.
     - low
     - The specification now bounds the resend request by 64 cycles and lets
       a WRITE or READ_RESP copy leave one source read later. Reading the
       source ahead of the due time would need a payload buffer per waiting
       resend and is not done.
     - the fabric model's resend check, which holds every resend of every
       top-level test to the restated bound, with none late. The 242 to 316
       cycles come from the fabric records of one ``test_recovery`` run
       outside the suite, before the bound was restated
   * - A4
     - To take the mailbox ready logic off the dedup read address, which
       drives 64 way macros in the large build, the address now selects on
       an offered head flit. A head flit refused for many cycles then stops
       the dedup sweep for that long.
     - low
     - None needed. A refusal ends when slots or pending entries drain, far
       inside the 2^32 cycles before a dedup timestamp wraps, and the sweep
       reads in every cycle without an offered head.
     - kh_mbx ``random_traffic_and_reset``, protocol model
       ``proto_mbx_no_sweep_margin``

Drain from the last unanswered copy
-----------------------------------

The change that counts the drain from the last copy without an answer came
with a timing change that writes a new entry's words a cycle after its launch.
Rows D1 to D8 were found while the two were specified and built, and rows D9
to D14 when we worked cases through the change again once it was built. A
reset of the owner during the drain (``drain_reset``) showed no fault. The
entry is dropped with no completion, and the quiet time after reset covers
its copies.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - D1
     - With the static word written a cycle after the launch, a late ACK of
       the entry's previous generation that issues in that cycle reads the
       old word, matches the old generation and finishes the new packet, so
       the previous owner's channel gets a second completion.
     - high
     - An entry event waits at issue in the cycle of the write.
     - kh_rel ``reuse_old_ack``, which fails without the wait
   * - D2
     - An answer of an older copy taken as the newest copy's answer. After
       copy 1 left, a NACK FAULT of copy 0 would clear copy 1, and the packet
       would complete while copy 1 can still land.
     - high
     - Only an answer carrying the attempt of the newest copy that has left
       sets ``answered``. Answers of older copies change no time.
     - kh_rel ``drain_old_attempt_answer``
   * - D3
     - After a cancel or an expired departure the entry's attempt names a
       copy that never left, so the ACK of the copy that did leave would not
       count as the newest copy's answer, and the packet would wait longer
       than the rule.
     - low
     - The dynamic word counts the attempts since the newest copy that
       never left (``unsent``, a flag until row T9), so the newest copy is
       the attempt before them, as in RESEND.
     - kh_rel ``proto_mbx_no_drain``, where the slow ACK of the only copy
       after a stopped resend ends the packet at once
   * - D4
     - An answer of the newest copy during the drain moves its end earlier,
       but the entry keeps its timer link, which can lie up to
       ``min(TIMEOUT, BACKOFF_BASE)`` later, so the completion can come that
       much after the new end.
     - low
     - None. The specification bounds the completion by
       ``min(TIMEOUT, BACKOFF_BASE) + 64`` cycles after the end of the wait.
       A second link would put the entry in two lists.
     - kh_rel ``drain_late_ack_duplicate``, ``drain_newest_answered``
   * - D5
     - A fabric that delivers a packet twice could land a copy of an answered
       packet after its completion, and the tracker no longer waits for it.
     - high
     - The specification states that the fabric never duplicates a packet,
       and the rule rests on it. Routers never change a flit, and the
       testbench fabric drops, reorders and corrupts but never duplicates.
     - no test, since nothing in the testbench duplicates a packet
   * - D6
     - A dynamic word lost during the drain forgets both departure times and
       the answered bit. The packet reads as WAIT, fails with ``ECC`` and
       drains again from the read, even when it had finished OK.
     - low
     - None. The wait only grows, and the channel ends with ``ECC`` as for
       any lost tracking word.
     - kh_rel ``drain_ecc_double``
   * - D7
     - A teardown of the VI during the drain frees the fenced entry at its
       next timer pop, before the drain ends, so ``TD_STATUS`` can show done
       while a copy of the packet may still land at its receiver.
     - medium
     - None in this change. Fenced entries were freed this way before it, as
       the Teardown section of the specification then gave. Row F1 later
       frees a fenced entry by the drain rule.
     - kh_rel ``drain_teardown``, which shows the free at the end of the
       drain since row F1
   * - D8
     - The Timers section of the specification said a failure that waits out
       its drain stops its message only when the drain ends, and the
       Reliability section said when the failure is decided. A model written
       from Timers expects packets of the message launched after the failure.
     - low
     - One rule, the one the RTL follows: the stop when the failure is
       decided.
     - kh_rel ``stop_at_failure``
   * - D9
     - A NACK FAULT or PROT of a WRITE or READ_RESP sent while another write
       of the packet is still outstanding at the receiver's memory. Every
       copy then counts as answered, the packet completes at once, and that
       write can land after the completion. The specification ordered only
       the ACK after the B responses.
     - high
     - The Reliability section now orders every answer, ACK or NACK, after
       the B response of every write of the packet that was issued. The
       Writes section of the ``kh_rx`` note already folds every B response
       into the entry before the answer.
     - kh_rx ``fault_on_later_burst``, ``write_fault_waits_for_slow_burst``
       and ``read_resp_fault_waits_for_slow_burst`` (one burst faults at once
       while the B response of the other is held, in either order), and
       kh_rel ``drain_newest_answered``, which shows the completion at once
   * - D10
     - An RDMA WRITE resend whose source re-read page-faults and backs off
       4,096 and then 8,192 cycles. A late ACK meanwhile finds the dynamic
       word with two bad bits, the entry drains with ``ECC`` and ends
       ``DRAIN`` later, and nothing holds the end for the copy still in
       ``kh_tx``.
     - high
     - The copy age bound of ``kh_net`` closes this case. It counts a
       resend's age from its launcher's take of the request, which ``kh_tx``
       keeps through its fault retries, and the take comes no later than the
       time read by the event that finds the word lost. The copy leaves
       within ``DRAIN / 2`` of it or is dropped, and with ``DRAIN > 2 * (W +
       H + M)`` it lands before the completion. The bound compares modulo
       2^25, so a copy held more than about 2^24 cycles (a large
       ``BACKOFF_BASE``) escapes it. ``kh_rel`` therefore also keeps the
       entries of its outstanding resends, at most 24 for each VC, and a pop
       that would end an ``ECC`` drain while its entry has one looks again a
       wheel slot later.
     - kh_rel ``drain_ecc_resend_late``, where both channels complete before
       the held resend leaves without the slots, and kh_net ``tx_age_bound``
   * - D11
     - With ``BACKOFF_BASE`` and ``DRAIN`` at 2^24 - 1, ``BACKOFF_MAX`` 6 and
       a retry limit of 10, copy 0 lost and copies 1 to 8 NACKed FAULT. The
       older time stays at copy 0's departure through about 3.2e9 cycles of
       backoff, and at the ACK of copy 9 its end reads as 1.1e9 cycles ahead
       modulo 2^32, so the packet completes seconds late.
     - medium
     - Every pop, answer and later departure that finds the older time
       ``DRAIN`` or more cycles old clears its valid bit. Pops come at least
       once per ``min(TIMEOUT, BACKOFF_BASE)``, below 2^24 cycles.
     - kh_rel ``drain_time_wrap``, which sees no completion without the fix
   * - D12
     - Under a stream of answers the departure of the last allowed copy waits
       in the departure queue. Its NACK PROT or FAULT issues first, finds the
       entry in RESEND, and is counted stale. The entry later ends TIMEOUT
       instead of PROT or FAULT.
     - medium
     - A NACK in RESEND carrying the entry's attempt is held in the dynamic
       word with its outcome and applied when the departure issues, as an
       ACK in RESEND is remembered. The specification says an answer can
       overtake its departure report and how such a NACK acts.
     - kh_rel ``drain_nack_before_departure``, which ends TIMEOUT without the
       fix
   * - D13
     - With a retry limit of 2, both copies of a mailbox packet NACKed FULL.
       It ended TIMEOUT, though no copy can have been enqueued.
     - low
     - A resent mailbox packet reports TIMEOUT only once one of its copies
       was unanswered when the next one left (``older_seen``, kept apart from
       the older time's valid bit, which D11 clears). Otherwise it reports
       the NACK code. The mailbox rule in Reliability says so.
     - kh_rel ``mbx_full_every_copy``, which ends TIMEOUT without the fix,
       and ``proto_mbx_no_nack_unknown`` for a lost first copy
   * - D14
     - The Entry states table of the ``kh_rel`` note gave timer expiry as the
       only way out of DRAIN, and the chunk abort of a draining READ_REQ was
       described through the decision. The specification spoke of the
       newest copy that has left at the time, though an answer can overtake
       its copy's departure report.
     - low
     - The table adds the answer to the newest copy, the note says that the
       abort is posted at the end of the drain, and the specification names
       the newest copy whose departure has been recorded.
     - documents only

Release review
--------------

We worked cases through the built design again before release, from the
specification and the unit notes. Rows T come from the resend path, F from
kh_rel's teardown fence and lost tracking words, E from the operation
deadline, C from tests written to reach the lines that coverage left unhit,
and V from synthesis.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F1
     - A teardown while a copy of the VI is still in the fabric. ``kh_rel``
       freed the fenced entry at its next timer pop, a few hundred cycles
       after the copy left, and ``TD_STATUS`` showed done while the copy
       could still land.
     - high
     - A fenced entry is freed by the drain rule like any other, no earlier
       than ``D`` after the departure of its last unanswered copy and not
       while a resend is out. The teardown stays busy until then. The
       Teardown section of the specification says so.
     - kh_rel ``teardown_drain``, which fails on the RTL before the fix
   * - F2
     - The static word of an entry and its owner copy both uncorrectable. The
       decoded copy was used as it stood, so the ECC failure could complete
       a wrong channel or message, the real owner waited forever, and the
       free could count against a wrong VI, so that a teardown of the right
       one never ended.
     - medium
     - The entry is ownerless: fenced, drained as an ``ECC`` failure, and
       freed with nothing posted and no count touched. A flag set at the
       read makes every teardown until reset wait for the entries live at
       its start. The owner ends the operation by its own deadline.
     - kh_rel ``track_ecc_ownerless``, which sees a completion on the RTL
       before the fix
   * - F3
     - A message record and its generation copy both uncorrectable. The
       record was rebuilt with the decoded generation and, once no live
       entry was seen, posted a done with ``ECC`` for that generation.
     - medium
     - The record is dead: it takes the generation of the event that read
       it, posts a stop but never a done, drops its owed notices and poison
       walk, and only a newer generation starts it afresh.
     - kh_rel ``msg_ecc_dead``, which sees a done for a garbage generation on
       the RTL before the fix
   * - F4
     - NACK STALE: the protocol model finished the packet with a STALE
       status, which the specification does not have, and ``kh_rel``
       finished it with OK.
     - low
     - The specification decides for OK (the packet is finished, and there
       is no STALE status). The model now finishes it with OK, and its OK
       check for a READ_RESP allows a read closed by a reset of the
       initiator.
     - ``make model`` (``proto_read``), kh_rel ``nack_stale_ok``
   * - F5
     - ``make synth`` of the large build failed setup by 18.5 ps from the
       registered launch index through the allocation wait at issue into the
       ``live`` lookup.
     - medium
     - The entry flops are looked up in stage 1 from the registered index,
       with the allocation and first departure of the issue cycle masked.
     - unit tests with ``a_stage1_live_lookup`` and
       ``a_stage1_entry_lookup``. ``make synth`` of the final RTL meets the
       clock on both builds (rows V2 and V3)
   * - F6
     - A mailbox packet whose late ACK of its first copy is remembered in
       RESEND, after which its resend is stopped at the retry stop. The
       expired departure ended the packet TIMEOUT, though the ACK proved
       delivery and a cancel in the same place gives OK.
     - medium
     - An expired departure ends the packet as a cancel does, with OK after
       an ACK seen. The Reliability section says so.
     - kh_rel ``expired_after_ack``
   * - F7
     - An ownerless entry's index went back to the free list with its
       decoded generation plus one. A receiver keeps a delivered mailbox
       entry for the dedup lifetime ``L``, and an index uses several hundred
       generations within ``L``, so a later mailbox message with a reused
       tag could hit that entry and be ACKed without a write.
     - medium
     - An ownerless index is not returned to the free list, so one tag is
       lost until reset. Its live flop is cleared, so no teardown waits for
       it. Row 0x10 of the ECC table says so.
     - kh_rel ``track_ecc_ownerless``, which cycles the free list three
       times after the free. Not run on the RTL before the fix
   * - F8
     - A dead message record found first by a stale event of the slot's
       previous generation. It was written with that generation, so the
       open message's next event started the record afresh, and a stopped
       WRITE whose later packets were never sent completed with ``OK``.
     - medium
     - The stop of a dead record carries a ``dead`` bit. ``kh_tx`` applies
       it to the message open on the slot, whatever its generation, and sets
       the entry's ECC flag, so the CQ record has status ``ECC`` whether a
       done or the deadline ends it. The stop is dropped when the slot is
       free. An event that finds the dead record while the stop and done
       queues are full leaves the record unwritten, and the first event
       that finds it with room posts the stop, so no done can come first.
     - kh_rel ``msg_ecc_dead`` (the stop carries the bit),
       ``msg_ecc_dead_full`` (no stop seen on the RTL before the fix), kh_tx
       ``dead_record_stop``
   * - F9
     - Started from random initial values, the message record RAM of
       ``kh_rel`` was written at the first clock edge in reset from flops
       that still held power-up values, and the RAM's address assertion
       stopped every kh_rel unit test.
     - low
     - ``kh_ram_ecc_1r1w`` gates both RAM enables with reset, which covers
       every SECDED RAM and keeps random writes out of the arrays in reset.
       ``kh_rel`` has no other RAM instance.
     - kh_rel unit tests from random initial values
   * - F10
     - A cancel issued ahead of an ACK of the same entry still waiting in
       the answer queue. The cancel ended a delivered packet with
       ``TIMEOUT`` (kh_rel ``random_mix`` at ``RETRY_LIMIT`` 2).
     - high
     - The queued answer indices are kept in flops, and a cancel of an entry
       with an answer queued waits for it.
     - kh_rel ``cancel_behind_answer``, ``random_mix_limit_two``,
       ``random_mix_lossy``
   * - F11
     - The kh_rel unit model took answers and departure reports in port
       order, while the specification lets answers pass departures inside
       the NIC, so it disagreed with the RTL at ``RETRY_LIMIT`` 2.
     - low
     - The model takes both at the tracker's issue handshakes.
     - kh_rel ``random_mix_limit_two``
   * - T1
     - After a path loss about 20 WRITE and READ_RESP copies of one node fall
       due within 300 cycles. ``kh_rel`` allowed 8 resends out and
       ``kh_tx_src`` held 4 of them, each for a whole 200-cycle source read,
       so only about 4 copies left per read latency. The later copies left up
       to 162 cycles past the bound, in the kh_tx unit bench up to 489.
     - high
     - The resend lane is work-conserving. Resend source reads issue back to
       back and overlap like those of new packets, the resend cap and the
       ``kh_tx_sched`` resend queue hold 24, the ``kh_tx_src`` resend queue
       holds 16 with a reserve of 272 landing lines, and the landing buffer
       holds 512 lines so that new packets keep their 240. The sizes are
       derived in the Resend lane section of the ``kh_tx`` note.
     - kh_tx ``resend_burst_bound`` (15 of 20 copies late before the change),
       top-level ``test_recovery`` (51 resends, none late, against 21 late
       of 62 before the change)
   * - T2
     - A VC runs out of credits for about 450 cycles while resends keep
       falling due. When the credits return, 25 resent copies (425 flits)
       leave one after another, and the last of them is past its bound,
       which allowed only 64 staged flits and 18 cycles for each packet due
       within 31 cycles. No order of sending can meet that bound for every
       copy of such a backlog.
     - medium
     - The Reliability section now also lets a copy wait for the copies of
       other resends of its VC that fell due before it, or less than 32
       cycles after it, one cycle for each of their flits. The fabric
       model's resend check counts those cycles in full.
     - top-level ``test_both_vcs_out_of_credit``
   * - T3
     - With B responses held at the peer, VC1 credits trickle and kh_fmt's
       VC1 stream stays full. READ_RESPs that ``kh_tx`` launched during a
       WRITE resend's source read wait in its single output stream, and the
       resend behind them leaves 146 cycles after its source read, 54 past
       the bound, while VC0 is idle.
     - medium
     - ``kh_tx`` launches a packet only when the ``kh_fmt`` ring of its VC
       has room for all of it, claimed at launch, so its single output
       stream always drains, and resends launch out of order by age and VC
       room (row T10). READ_RESP resends without VC1 room could still hold
       every resend slot until each VC got slots of its own (row T13).
     - kh_fmt ``tx_vc0_past_full_vc1``, kh_tx ``vc0_launch_past_full_vc1``,
       top-level ``test_b_hold_reads_both_ways``, which passes with no resend
       late since row T13 and since the fabric model judges credit waits by
       the next data packet of the VC
   * - T4
     - A WRITE resend due on a backoff is requested 36 cycles after its due
       time, issues its read 8 cycles later and leaves on an idle port 26
       cycles after the last R beat, 5 cycles past the bound. The bound
       counts the source read but leaves only the 64 cycles of request
       slack for the timer wheel and the NIC's own latency around the read,
       of which the 16 payload beats ahead of the CRC in the head are about
       17 cycles.
     - low
     - The restated bound in the Reliability section counts the copy's own
       store and forward after its source read, one cycle for each of its
       flits (17 for a 1 KiB WRITE or READ_RESP), because ``kh_fmt`` must
       hold a whole packet for its CRC before the head leaves. The same
       paragraph keeps the resent copies due ahead of T2. The fabric
       model's resend check adds the copy's flits to its bound.
     - top-level ``test_recovery_sustained`` (159 resends, none late,
       against 1 late by 5 cycles before the change)
   * - T5
     - With the resend cap at 24, departures wait longer behind answers in
       ``kh_rel``. An ACK of the first copy of a mailbox packet then issues
       ahead of the queued expired departure of its resend and is
       remembered in RESEND, but the expired departure fails the packet with
       TIMEOUT without looking at it. The reference model applies the two in
       arrival order and expects OK.
     - medium
     - An expired departure with a remembered ACK finishes OK, as a cancel
       does, in ``kh_rel_decide`` and in the kh_rel model, and the
       Reliability section says so (row F6).
     - kh_rel ``drain_and_resend_pending``, which failed with the larger cap
       before the fix, and ``expired_after_ack``
   * - T6
     - A new packet held at the main queue head (no tag free) while 36
       resends land and leave. The landing ring was freed by count, out of
       allocation order, so a resend burst wrapped onto the held packet's
       lines and the packet left with wrong bytes.
     - high
     - The landing buffer has a region of 240 lines for new packets and
       their retries and one of 272 lines for resends, each allocated and
       freed in order, with assertions on every burst and free.
     - kh_tx ``landing_held_head``, which fails on the RTL before the fix
   * - T7
     - A resend whose source read page-faults backed off in the kh_tx retry
       queue for up to about 258,000 cycles at the reset values, holding its
       kh_rel resend slot and the resend lane behind it, and kh_tx ended the
       message with ``SRC_FAULT`` on kh_rel's behalf.
     - medium
     - The resend is removed as soon as it lands and cancelled with the
       ``page_fault`` bit. ``kh_rel`` counts it as an attempt without a copy,
       backs off as after NACK FAULT and fails the packet with ``SRC_FAULT``
       at ``RETRY_LIMIT`` (Reliability in the specification).
     - kh_tx ``resend_page_fault``, kh_rel ``src_fault_cancel`` and
       ``src_fault_ecc``, top-level ``test_src_fault``
   * - T8
     - Five page-faulting new packets within one backoff. The four-entry
       retry queue filled, new packets filled the landing region, and the
       faulting head waited for retry room while the due retries waited for
       lines, so nothing moved.
     - high
     - The lines and queue slots of queued retries stay reserved when new
       packets are admitted, so a due retry always loads.
     - kh_tx ``retry_queue_full``, which hangs on the RTL before the fix
   * - T9
     - A resend from BACKOFF after a source-fault cancel marked the lost
       first copy as answered, so the packet completed about 340 cycles
       before its drain ended.
     - high
     - The answered bit of the newest copy that left is kept, and the
       unsent-attempt flag became a count of attempts without a copy.
     - kh_rel ``src_fault_cancel``
   * - T10
     - A READ_REQ resend, which reads nothing, due just after WRITE and
       READ_RESP resends waited in the in-order resend queue for their
       source reads, 18 to 67 cycles past the bound. A resend of one VC
       waited behind an older one of the other VC that had no room.
     - high
     - Each of the 16 resend slots has its own 17 landing lines, and the
       oldest landed slot whose VC has room launches first (an age matrix).
       A slot is freed when the rotator has read its lines.
     - kh_tx ``read_req_resend_past_reads``, ``resend_past_blocked_resend``,
       top-level ``test_landing_tags_busy`` and
       ``test_landing_mixed_path_lost``
   * - T11
     - Each time VC0 room came back, the new-packet queue head took it in
       the cycle between a resend's pick and its stage, so eight new
       packets left before the resend (``test_landing_ack_loss``, up to 735
       cycles late).
     - high
     - The queue head leaves its VC's room to a resend picked in the same
       cycle.
     - kh_tx ``resend_keeps_returning_room``, ``test_landing_ack_loss``
   * - T12
     - ``kh_tx`` room claims took every VC0 room while a packetizer mailbox
       resend waited, 139 cycles past the bound in
       ``test_recovery_sustained``.
     - medium
     - VC0 room alternates between the packetizer and ``kh_tx`` when both
       wait.
     - kh_fmt ``tx_vc0_sources_share``, ``test_recovery_sustained``
   * - T13
     - One VC held without credits for 600 to 1,500 cycles while resends of
       both VCs fall due. Landed resends of the held VC kept all 16 shared
       slots, and the next resend waited at the intake for a slot, with
       every resend of either VC behind it in the in-order queues of
       ``kh_tx_sched`` and ``kh_tx_plan``. No resend of the VC with room
       left within 2,000 cycles in the unit bench, and up to 877 cycles
       past the bound in the held-VC cases.
     - high
     - Each VC has its own 24-entry resend queue in ``kh_tx_sched``, its own
       plan queue and 14 resend slots with their landing lines (a 200-cycle
       read at line rate needs 14), and a resend is taken only when a slot
       of its VC is free. The landing buffer grows from 512 to 716 lines.
     - kh_tx ``vc1_resends_past_held_vc0``, ``vc0_resends_past_held_vc1``,
       ``tx_hold_cases``, top-level ``test_landing_credits_held``
   * - T14
     - A new packet without room in its VC at the head of the main queue
       holds the new packets of the other VC behind it.
     - low
     - None in this release. The specification bounds only resends.
     - none
   * - T15
     - The gate netlist from X with the W channel idle. kh_axi_m's W
       register loaded the beat picked by an unwritten order entry, so
       ``o_m_wlast`` and ``o_m_wstrb`` stayed unknown after reset.
     - low
     - The register loads only a beat that is taken.
     - ``make netlist_reset`` (checks ``o_m_wlast`` now), kh_axi_m unit tests
   * - T16
     - VC0 room returns after a hold while a READ_RESP resend of VC1 has just
       landed. With one age order over all slots, the 14 older WRITE copies
       left first and the READ_RESP waited 236 cycles.
     - medium
     - The oldest landed slot of each VC is a candidate, and the VCs take
       turns at launch, as they do at ``kh_tx_sched`` stage 0 and at the
       intake.
     - kh_tx ``hold_vc0_resend_vc1``, ``hold_vc0_cancels``
   * - T17
     - Both VCs sending data while VC1 credits come back slowly. The port
       alternates data flits of the two VCs, and the resend bound counted no
       port time for the other VC, so no design that follows the port's
       arbitration could meet it (READ_RESP resends up to 218 cycles past it
       in ``test_landing_ack_blackout``).
     - medium
     - The specification states the port's VC arbitration, and the bound
       lets a copy wait for one data flit of the other VC beside each flit
       of its own VC that it waits for or sends. The fabric model checks
       the restated bound.
     - top-level ``test_landing_ack_blackout``,
       ``test_b_hold_reads_both_ways``
   * - T18
     - 30 VC0 packets time out while VC0 has no credits and their copies
       are held. They fill ``kh_rel``'s resend cap of 24, which both VCs
       share, and four READ_RESP packets due 400 cycles later are not
       offered until the VC0 hold ends.
     - high
     - A cap of 24 per VC. A due resend of a VC at its cap, or behind
       parked resends of its VC, is parked in a list of that VC in the
       order the wheel popped it, and the wheel goes on. A list head is
       offered as a pop once its VC has room, ahead of the later pops of
       its VC. A teardown or stop sweeps the lists, so the entries it ends
       do not wait for room. An earlier cap per VC that relinked a capped
       pop one wheel slot later let later-due resends of the capped VC
       leave first.
     - kh_rel ``resend_cap_per_vc`` and ``resend_cap_answer_stream``, both
       failing on the RTL before the fix, ``resend_cap_due_order``,
       ``park_teardown`` and ``park_ecc_double``, and the top-level
       ``test_both_vcs_out_of_credit``
   * - T19
     - The case of T18 while an answer arrives on every cycle. Each capped
       due entry takes a pop slot in every wheel slot, the pops get about
       two slots in 32, and with 36 VC0 entries deferred the wheel falls
       behind, so the VC1 resends come 326 to 373 cycles late.
     - medium
     - The parked lists of T18 take capped entries off the wheel, so the
       pops of the other VC are not crowded out.
     - kh_rel ``resend_cap_answer_stream``, which fails on the RTL before the fix
   * - V1
     - Large build at 2,500 ps. A ``kh_tx`` descriptor is granted in
       ``kh_fmt``, its avoided path goes through the 16-path round robin of
       ``kh_net``, and the path ID enters a transmit ring's CRC in the same
       cycle. ``make synth`` failed setup by 48.2 ps on 17 CRC data-term
       flops.
     - high
     - ``kh_net`` finds the first two usable paths and the two lowest probe
       paths from registered state and ``PATH_ENABLE``, and the avoided
       path only selects between them. The choice is the same, with no
       added cycle or flop.
     - kh_net ``path_spray_and_health``, ``a_path_avoided``, top-level
       ``test_sizes_alignments`` (12-cycle TX target) and ``test_recovery``.
       ``make synth`` of the final RTL meets the clock on both builds (rows
       V2 and V3)
   * - E1
     - Two bits in a tracking word and two in its owner copy. ``kh_rel`` no
       longer knows the owner, and the packetizer channel stays ONGOING
       until reset.
     - high
     - ``kh_pkt`` keeps a launch time per channel in a SECDED RAM and a
       sweep on its own read port ends a channel still ONGOING after
       ``OP_DEADLINE`` as NACKED ``ECC``.
     - ``test_ecc_double_copies`` step ``0x10 static word and owner copy``,
       kh_pkt ``deadline_ends_channel``
   * - E2
     - Two bits in a message record and two in its generation copy. No done
       reaches ``kh_tx``, the RDMA operation never gets its CQ record and its
       table entry is never freed.
     - high
     - ``kh_tx`` arms a deadline per entry when ``kh_rel`` takes the final
       count and completes the message with ``ECC`` at the deadline.
     - ``test_ecc_double_copies`` step ``0x14 record and generation copy``,
       kh_tx ``message_deadline``
   * - E3
     - The same loss for a served read job. The job slot is never freed and
       the initiator waits for its read timeout.
     - high
     - The job's deadline sends one READ_ERR ``ECC`` built from the reply
       word and frees the slot.
     - ``test_ecc_double_copies`` step ``0x14 record and generation copy of
       a served job``, kh_tx ``job_deadline``
   * - E4
     - A done from ``kh_rel`` and the deadline in one cycle give two
       completions.
     - high
     - The done wins. In ``kh_pkt`` the deadline is dropped for a line that
       has a completion in that cycle. In ``kh_tx`` the deadline request
       waits behind the done and the scheduler drops it on the allocation
       and generation check.
     - kh_pkt ``deadline_meets_completion``, kh_tx ``deadline_meets_done``
   * - E5
     - A completion after the deadline ends the next operation of the
       channel or entry.
     - medium
     - ``kh_tx`` checks allocation and generation. A channel takes a
       completion only while ONGOING, and it has no generation, so a late
       completion after a relaunch still ends the relaunch. The register
       rule rules this out.
     - kh_pkt ``deadline_ends_channel``, kh_tx ``message_deadline`` (late
       done on a reused slot)
   * - E6
     - An uncorrectable deadline word could end an operation early, while
       copies can still land.
     - high
     - The word is written again with the current time, so the deadline
       restarts and the operation ends later, never earlier.
     - kh_pkt ``deadline_time_word_ecc``, kh_tx ``deadline_word_ecc``
   * - E7
     - The sweep reads a word in the cycle it is written, or a cycle before
       the write is seen, gets the previous launch's time and ends a fresh
       launch at once.
     - high
     - The written line is compared with the read line in both cycles and
       that verdict is dropped.
     - assertion ``a_dead_ongoing``. No test aims at the exact cycle
   * - E8
     - A final count still in its register when a teardown frees the entry
       arms a free entry, and the entry's next message inherits the arm.
     - medium
     - An arm counts only for an allocated entry of the final's generation
       that is not torn down, and every allocation clears the armed bit.
     - no directed test
   * - E9
     - Changing the packed configuration struct moves every field in the
       unit testbenches that pack it.
     - low
     - ``op_deadline`` is the top field, so older fields keep their bits.
     - unit tests of every unit that packs the configuration
   * - E10
     - A message stopped by a source fault and then ended at its deadline
       writes ``SRC_FAULT``, while the specification said ``ECC``.
     - low
     - The specification gives ``SRC_FAULT`` as for a done from ``kh_rel``.
     - documents only
   * - E11
     - The cost tables of the deadline modules did not match the registers
       as built.
     - low
     - Restated from the RTL.
     - documents only
   * - E12
     - The ``OP_DEADLINE`` rule left out the wait of a timer pop for a free
       resend slot, the quiet time after reset and the full delay of a lost
       timer link. A healthy channel could end with ``ECC``, and a resend of
       its packet could then carry the payload of the next launch under the
       old tag, so a mailbox message was enqueued twice.
     - high
     - The rule adds ``NUM_TRACK / 8 * (D / 2 + M)`` per attempt, ``D`` and
       ``4 * NUM_TRACK``. The owner number of a packetizer packet carries 6
       bits of its launch count, and a resend of an earlier launch is
       cancelled. A WRITE or READ_RESP resend whose source read faults no
       longer waits in ``kh_tx`` through its backoffs (row T7).
     - kh_pkt ``deadline_ends_channel`` (resend of the ended launch
       cancelled)
   * - E13
     - Register beats in every cycle keep a packetizer resend from the RAM
       ports for as long as they last, so the retry bound has no limit.
     - medium
     - Work that waits behind register beats holds the host port's beat
       intake (row T21). The first fix, a cancel of a resend older than
       ``D / 2``, failed packets that had attempts left.
     - kh_pkt ``resend_behind_register_traffic``
   * - E14
     - With 24 resends out, the packetizer's 8-entry resend queue can refuse
       one.
     - low
     - The queue holds 24.
     - no test. ``kh_rel`` lets out up to 24 VC0 resends, and no test aims
       at 24 packetizer resends out at once
   * - E15
     - After the deadline has ended a WRITE whose message record and
       generation copy were lost, a later background WRITE of the same node
       got no completion within 60,000 cycles at the top level.
     - high
     - The stop of a dead record carries a dead bit, and ``kh_tx`` applies
       it to the message open on the slot with status ``ECC`` (row F8). The
       background WRITE then completes.
     - ``test_ecc_double_copies``
   * - E16
     - Both words of a protected pair uncorrectable. The unit counts two
       errors and logs one record, and the specification's ``LOG_OVERFLOW``
       row counted only records lost to a full log, so the top-level end
       check expected no overflow.
     - low
     - The ``LOG_OVERFLOW`` row and the ECC section say that an
       uncorrectable error that gets no record is counted there, and the
       end check requires overflows plus type 6 records to equal
       ``ECC_UNCORRECTED``.
     - ``test_ecc_double_copies``, no longer an expected failure
   * - C1
     - Both VCs end packets on one RX counter for nine or more cycles. The
       second event of a cycle waited in a three-bit backlog, so counts were
       lost once eight waited.
     - medium
     - The backlog holds 130, the most that can pile up (64 flits per VC
       beyond credits and one open packet per VC), and an assertion checks
       it.
     - kh_fmt ``rx_both_vcs_bad_crc_burst``
   * - C2
     - Nine corrected reads in one ``kh_mbx`` cycle (a decision's three
       words and four ways and a register read's two pointer words). The
       cycle's count saturated at 7. ``kh_rel`` summed its reads the same
       way.
     - low
     - The excess is carried into the next cycles in ``kh_mbx`` (at most
       27, asserted) and ``kh_rel`` (at most 15, asserted only). The
       specification says how far a counter read can lag.
     - kh_mbx ``ecc_corrected_pileup``
   * - C3
     - An ACK's stage reads, both teardown copies and a launch read of
       ``kh_rel`` fail in one cycle, eight errors or more. ``kh_rel_pipe``
       saturated its sum at 7, and ``kh_rel`` saturated its uncorrectable
       count at 7, so both ECC counters lost reads.
     - medium
     - The pipeline passes its counts unsaturated, and ``kh_rel`` carries
       both counts. The uncorrectable carry keeps the RAM and index of an
       error that no report has named yet, so no word is logged twice. The
       carry limits (15 and 7) are asserted, not derived, because errors in
       nearly every word could keep more than seven a cycle coming.
     - kh_rel ``ecc_burst_corrected``, ``ecc_burst_uncorrected``
   * - G1
     - Software that keeps the reset values of the global registers. ``W``
       4,096, ``H`` 2,048 and ``D`` 8,192 broke ``D > 2 * (W + H + M)`` for
       every M, since ``2 * (W + H)`` alone is 12,288, although the
       ``OP_DEADLINE`` rule is worked out at the reset values for M up to
       3,000 cycles.
     - medium
     - ``DRAIN`` resets to 20,480 and ``OP_DEADLINE`` to 33,554,432, so the
       reset values keep every software rule of the Global registers section
       together for M up to 3,000 cycles on both builds. The RTL, the
       register table, the register header and the reference model agree.
     - kh_host_if ``test_reset_values_keep_rules``, which fails on the RTL
       before the fix
   * - T20
     - AWREADY held low for thousands of cycles while READ_RESPs arrive.
       ``kh_rx`` accepts four and has no slot for the next, whose head held
       the one VC1 ingress FIFO, so an ACK or a NACK PROT that arrived
       behind it was not acted on and its packet was sent again at
       ``TIMEOUT``.
     - high
     - ``kh_net`` keeps ACK and NACK packets in a queue of their own that
       shares the 64 VC1 slots with the data queue, and ``kh_fmt`` checks
       them in a third pipeline, so an answer passes every READ_RESP or
       READ_ERR that waits. A second VC1 credit of one cycle is returned in
       a later cycle.
     - top-level ``test_answer_behind_held_read_resp`` (fails on the RTL
       before the fix), kh_net ``rx_answers_pass_held_data``, kh_fmt
       ``rx_answers_past_stalled_rx1``
   * - F12
     - A packetizer launch accepted just before ``TD_START`` waits in
       ``kh_pkt``'s output queue while VC0 is full. ``kh_rel``'s teardown
       count ends within a few cycles, and ``kh_pkt``'s busy ends when
       ``kh_fmt`` takes the descriptor, so the launch reaches ``kh_rel`` in
       the new epoch, unfenced and counted by no teardown. ``TD_STATUS``
       showed done 4 cycles after the copy left and its data landed after
       done. Packets in ``kh_tx``'s descriptor queue could do the same.
     - high
     - ``kh_pkt``'s teardown busy and ``kh_tx``'s output drain counts hold
       ``kh_rel``'s teardown. A launch of the VI that arrives while the hold
       is up gets the old epoch, so it is fenced, counted and drained, and
       done comes no earlier than ``DRAIN`` after its copy left.
     - top ``test_launch_held_across_teardown``, kh_rel
       ``late_launch_fenced``, ``late_launch_at_hold_end``
   * - T21
     - Status reads or payload writes of one VI on every cycle keep
       ``kh_pkt``'s read ports, and a packetizer resend older than
       ``D / 2`` was cancelled without a read, so another VI's packet failed
       with ``TIMEOUT`` while it had attempts left.
     - high
     - The age cancel is gone. Work that has waited 8 cycles behind register
       beats holds the host port's beat intake until it has read, so a
       resend waits at most 16 cycles for register traffic.
     - top ``test_resend_under_register_load``, kh_pkt
       ``resend_behind_register_traffic``
   * - T22
     - A READ_REQ whose ACK is lost after its read has completed fails at
       its timer expiry, or has its resend cancelled. The timer or cancel
       event found the message record done, and ``kh_rel`` counted it in
       ``STALE_ANSWER``, which counts answers only.
     - low
     - Only an answer counts in ``STALE_ANSWER``. Any other event that finds
       its message record done or older is ignored without a count.
     - kh_rel ``stale_answers_only``, which fails on the RTL before the fix
   * - P1
     - A one-descriptor ring at 150 to 200 cycles of read latency. Software
       saw ``DB_HEAD`` pass descriptor 0 at its CQ reservation, rewrote the
       slot with descriptor 1 and wrote ``DB_TAIL`` = 2 while the read of
       descriptor 0 was still out. The read returned descriptor 1, so
       descriptor 0 never ran and descriptor 1 completed as index 0.
     - high
     - ``DB_HEAD`` as software reads it is the fetch pointer less the
       descriptor slots of the VI not yet retired. Slots retire in fetch
       order after their reads land, so ``DB_HEAD`` passes a slot once its
       bytes and those of every earlier slot are held, also when reads
       return out of order. The ``DB_TAIL`` range check uses that
       ``DB_HEAD`` and also refuses a tail behind the fetch pointer. Fetch
       order and the four reads in flight are unchanged.
     - kh_tx ``ring_slot_rewrite`` and ``ring_reads_out_of_order``, which
       fail on the RTL before the fix
   * - P2
     - READ A completes on its data after the ACK of its READ_REQ was lost,
       and READ B takes A's message entry. The READ_REQ resend of A was
       rebuilt from B's table word and left with A's tag and B's range. A
       WRITE or READ_RESP resend of an entry's earlier occupant, and a
       READ_REQ resend whose read-table index another READ had opened, were
       rebuilt the same way.
     - high
     - A resend whose packet first left before its entry was allocated, or
       a READ_REQ resend whose read-table index was last opened by another
       message, is cancelled. The table word keeps its allocation cycle, and
       ``kh_tx_sched`` the entry and generation of each index's opener. The
       Reliability section says that a READ_REQ is not sent again once its
       READ has completed.
     - kh_tx ``read_req_resend_after_done``, ``write_resend_after_reuse``,
       ``job_resend_after_reuse``, ``read_req_resend_after_chunk_reuse``,
       which fail on the RTL before the fix
   * - P3
     - A descriptor read answered with a fault code. The SRC_FAULT record
       carried the cookie, opcode and length of the faulted read's data.
     - medium
     - The entry of a faulted descriptor read keeps only its index, so the
       record has a zero cookie, opcode and length. The Completion queue
       section says so.
     - kh_tx ``descriptor_read_fault``, which fails on the RTL before the fix
   * - P4
     - ``i_rst_n`` falls between clock edges while the NIC drives a W beat,
       an AW, a flit or a credit. ``o_m_wvalid``, ``o_m_awvalid``,
       ``o_m_arvalid``, ``o_tx_valid`` and ``o_rx_credit`` are flops with a
       synchronous reset in kh_axi_m and kh_net, so they stayed as they were
       until the next edge.
     - medium
     - kh_nic gates every valid and ready output and ``o_rx_credit`` with
       the port, and asserts each low on both clock edges while ``i_rst_n``
       is low. The netlist reset bench checks them low in reset.
     - top ``test_reset_fall_memory_w``, ``test_reset_fall_memory_aw``,
       ``test_reset_fall_fabric_tx``, ``test_reset_fall_rx_credit``, which
       fail on the RTL before the fix
   * - P5
     - The reset net is timed nowhere. ``synth_timing.tcl`` false-paths every
       path from ``i_rst_n``, and ``make pnr`` lays out units alone, so the
       net from the port to every control flop and, through gates, to the
       readys of the memory and host ports is never timed at the block.
     - medium
     - ``i_rst_n`` is registered once per unit in kh_nic (``u_rst``), and
       each copy resets one unit. The copies clear as the port falls and are
       released on an edge, so the units leave reset a cycle after the port.
       The host readys stay low in that cycle, and kh_net's RX capture flop
       is reset by the port so that a flit sent in it is kept. The false
       path is gone, and the specification's Reset section says from which
       cycle transfers are taken.
     - top ``test_reset_host_busy``, ``test_reset_memory_busy``,
       ``test_reset_fabric_busy`` (readys low in the first cycle, the
       access taken in the second, the flit of the first cycle answered).
       ``make synth`` of both builds checks the 11 stage flops and meets the
       clock with every path from ``i_rst_n`` timed.
   * - P6
     - A 1 KiB WRITE and then two mailbox packets on VC0, back to back. The
       second slot's AWVALID rose 23 cycles after its last flit, because
       kh_mbx_wr moved to the next slot only once both the AW and the W
       beat of the current one were taken, and that W beat waited behind
       the WRITE's 16 beats.
     - high
     - kh_mbx_wr copies each accepted slot's beat into a W queue of 16
       beats and frees the slot once its AW has been taken, so AWs go out
       and the buffer takes new packets while the beats wait. kh_axi_m
       already grants a client's AW while an earlier W beat of the same
       client waits, and keeps W in AW order. Its order FIFO of eight
       bursts bounds the AWs ahead of their W.
     - top ``test_two_slots_behind_write``, ``test_four_slots_behind_write``,
       ``test_eight_slots_behind_write``,
       ``test_twelve_slots_behind_two_writes`` and kh_mbx
       ``aw_ahead_of_held_w``, which fail before the fix (the twelve-packet case was not run before it)
   * - P7
     - READ A's first READ_REQ loses its ACK, its chunk closes on its data,
       and a later chunk of A opens the same read-table index. The first
       READ_REQ's resend was rebuilt from the newest open of the index and
       left with the later chunk's range and read tag under the first one's
       tag. Cancelling it would have closed the later chunk with TIMEOUT
       through the chunk abort, and failed A through the message error.
     - high
     - The owner number of a READ_REQ carries the low 16 bits of its chunk
       generation beside the index, and ``kh_rel`` keeps them in the owner
       copy and returns them in the chunk abort. ``kh_tx_sched`` cancels a
       READ_REQ resend whose index has been opened again since its chunk,
       ``kh_rx`` applies an abort only to the open it names, and a READ_REQ
       that ends by a cancel gives its message no error. The Reliability
       section says that every copy of a READ_REQ carries its own chunk's
       fields.
     - kh_tx ``read_req_resend_after_own_chunk_reuse``, kh_rx
       ``chunk_abort_later_chunk`` and kh_rel ``read_req_cancel_quiet``,
       which fail on the RTL before the fix
   * - V2
     - Both builds at 2,500 ps, slow corner, before placement. An open from
       ``kh_tx_launch``, behind ``kh_fmt``'s transmit turn and ring room and
       ``kh_tx_src``'s resend and launch choice, went through
       ``kh_rx_rtab``'s offered check, the chunk-end add, the SECDED encoder
       of the chunk RAM word and the bitmap in the same cycle. ``make synth``
       failed setup by 7.9 ps in the small build (TNS -70.2 ps) and by
       48.9 ps in the large build (TNS -51,933 ps, the 20 worst paths all
       ending in ``kh_rx_rtab``).
     - high
     - ``kh_rx_rtab`` registers the open with its time, the VI's enable bit
       and whether the VI is torn down in that cycle, and applies it in the
       next cycle. The entry stays offered in between, so nothing finds it
       open, and a teardown in either cycle fences and closes it as before.
       ``o_open_ready`` is unchanged, and so is the open's timing at the
       ports of kh_nic.
     - kh_rx ``teardown_after_open`` and ``open_pairs_meet_scan``, which
       also pass on the RTL before the fix, and the stage's assertions.
       ``make synth`` with V3 meets the clock (+119.7 ps small, +97.8 ps
       large)
   * - V3
     - Large build at 2,500 ps, slow corner, before placement. The path of
       V2 ran through ``kh_tx_launch``'s resend and launch choice and the
       wide mux of the chosen plan, which took about ten fanout buffers.
       Every decode of that plan sat behind the same mux in series, among
       them the stop bit over all 192 entries, the backoff shift and the
       32-bit add of the retry due time. They drive the pops, the push
       strobes, ``o_open_valid``, ``o_chunk_ready`` and ``o_tag_ready``.
       These paths were not reported on their own, because V2's end failed
       first.
     - medium
     - ``kh_tx_launch`` decodes the queue head and the staged resend in
       full, each from its own plan and landed state, and the choice only
       selects the results. Ports and behaviour are unchanged. A staged
       resend is never a new packet, but its copy of the retry due time is
       kept so that ``o_retry`` stays the same in every cycle.
     - An eqy check of the new module against the single-decode module
       before the change passed at the small build and at the large build's
       192 entries. It was run once and is not kept, because it needs the
       old module beside the new one. Also the kh_tx unit tests and top ``test_rdma``,
       ``test_read_resend``, ``test_resend_vc`` and ``test_src_fault``.
       ``make synth`` with V2 meets the clock (+119.7 ps small, +97.8 ps
       large)
