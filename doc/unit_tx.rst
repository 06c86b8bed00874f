kh_tx RDMA transmit engine
==========================

Design
------

``kh_tx`` turns descriptor rings into packets for ``kh_fmt``. It fetches
descriptors, keeps one table entry per active message or served read job,
cuts each one into packets, reads the source into a landing buffer, rotates the
bytes to destination alignment and streams descriptor and payload beats with
no bubble between packets. It has four modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kh_tx_db``
     - context copy, ``DB_TAIL`` and ``DB_HEAD``, VI pick, CQ slot
       reservation, descriptor reads retired in fetch order
   * - ``kh_tx_msg``
     - entry table (``kh_ram_1r1w`` plus per-entry flops), free entry picks,
       stop, done and final events, packet scheduler, CQ record and log queues
   * - ``kh_tx_src``
     - source read bursts, landing buffer, launch decision at the queue head,
       fault retry, rotator
   * - ``kh_tx``
     - teardown tracking and wiring

Entries
-------

Entries 0 to ``NUM_MSG - 1`` are messages and ``NUM_MSG`` to
``NUM_MSG + NUM_SERVED - 1`` are served jobs. The entry index is the
``owner.slot`` and the message record index in ``kh_rel``. Each allocation
advances the entry's 16-bit generation, which travels as ``msg_gen``.

A table entry holds the VA that cuts the packets (destination of a WRITE or a
served job, local VA of a READ), the other VA, the length and the header
fields. Packet or chunk ``n`` starts at ``n * 2^S - (cut_va mod 2^S)`` for
``n > 0``, with ``S`` 10 for packets and 16 for read chunks, so the geometry
needs one subtract and two adds and no multiply. The count of packets is
``((cut_va mod 2^S) + len + 2^S - 1) >> S``.

Flow
----

- ``kh_tx_db`` picks a VI with ``DB_TAIL != DB_HEAD`` through
  ``kh_prio_enc2``. The pick is shown for one cycle on ``o_rsv_*``. If
  ``kh_cq`` takes the reservation, ``DB_HEAD`` advances and the descriptor
  read is issued, otherwise the pick is dropped and the VI comes round again.
  Four descriptor reads can be in flight and they are handed on in fetch
  order. A pick needs a free message entry for each read in flight.
- A descriptor with a bad opcode, remote VI or node, a descriptor read that
  faulted (``SRC_FAULT``) and a zero length take an entry marked immediate,
  which writes its CQ record and frees without traffic.
- The scheduler takes one item per cycle, in this order: ``i_msg_done``,
  ``i_resend``, housekeeping (final counts, immediate records, frees after a
  teardown), then a new packet of the next entry in round robin. Three
  stages read the table and compute the geometry into the plan queue.
- ``kh_tx_src`` splits each payload into at most two bursts that neither pass
  16 beats nor cross 4 KiB, reserving landing buffer space per burst. A packet
  launches from the head of a 32-entry queue once all its bursts have landed.
  The tag is taken then, so a packet that faults never holds a tag.
- The rotator reads one source line per cycle. When the source offset in the
  line is at or above the destination offset the first line only primes it,
  so a 1 KiB packet takes 16 or 17 cycles, which is no more than its 17
  flits at the port.

Message completion
------------------

Launches are counted when the tag is taken. ``o_final`` goes out once no new
packet of the entry is left inside the unit and either every packet is
launched or the entry has stopped (``i_msg_stop``, a source fault or a
teardown). A READ counts one launch per chunk opened on ``o_open``, and the
READ_REQ leaves in the same cycle as the open.

A stop taken in cycle t halts the entry from cycle t + 1. A packet that takes
its tag in cycle t is launched and counted, and packets of the entry that reach
the queue head later are dropped without a tag. The count is loaded only after
the launch events of every packet of the entry have been applied, so
``o_final`` is valid no earlier than cycle t + 2 and counts every tag assigned
before it.

``i_msg_done`` writes the CQ record of a message with the status from
``kh_rel``, or ``SRC_FAULT`` when a source fault came before any stop, and
frees the entry. For a served job a status other than OK sends one READ_ERR
(tag 0) and frees the job.

Faults and resends
------------------

- A page fault on a source read goes to a four-entry retry queue and is read
  again after ``BACKOFF_BASE << min(attempt - 1, BACKOFF_MAX)`` cycles. At
  ``RETRY_LIMIT`` attempts, and on any other fault, the entry stops with a
  source fault and its landing space is released.
- A resend re-reads the packet from the table and packet number and leaves
  with ``i_resend.tag``, ``retransmit`` and the path to avoid. For
  ``OWN_CHUNK`` the READ_REQ is rebuilt from the chunk's table index kept in
  ``owner.number`` (see below). A resend of a stopped or free entry, or one
  whose re-read fails, is answered with ``o_cancel``.

Teardown
--------

The teardown pulse clears the VI's enable, marks its entries and stops new
launches from the next cycle. Entries are freed once nothing of them is left
inside the unit, without a final count or a CQ record, and records already
queued for the VI are dropped at the output. ``o_td_busy`` stays high until no
entry, fetch or queued record of the VI remains.

A served job of the VI that is still in the table when its launch pipeline
drains sends one READ_ERR with status ``PROT`` to its initiator as it is freed,
so the initiator's READ does not wait for its read timeout. A zero-length job
sends nothing. These READ_ERRs leave after the pulse, so ``kh_tx`` counts every
READ_ERR from the table to ``o_desc`` and holds ``o_td_busy`` until that count
is zero.

Packets already launched can still sit in the descriptor and cancel queues or
be streaming their payload after their entry has been freed. These queues do
not keep the VI, so ``kh_tx_src`` counts the descriptors, cancels and payload
packets that were in them at the teardown pulse, and ``o_td_busy`` also stays
high until all of those have left. Other VIs' packets among them make the wait
a little longer than needed, but it is bounded by the queue depths.

Deviations and open points
--------------------------

- For ``OWN_CHUNK`` packets ``owner.number`` carries the read-table index of
  the chunk rather than the chunk number, so a READ_REQ resend can find its
  read tag.
- ``o_rsv_valid`` and ``o_rec_valid`` can fall without a transfer (a dropped
  pick, a record of a torn-down VI).
- Every valid and ready output is low in reset. ``o_msg_stop_ready``,
  ``o_resend_ready`` and ``o_msg_done_ready`` are gated with ``i_rst_n`` for
  this, like the ``kh_fifo`` input ready.
- Plans already in the scheduler stages or the plan queue still issue their
  source reads after a stop or a teardown. They are dropped at the queue head
  once they land, and ``o_td_busy`` covers them.
- The table RAM has no SECDED yet, and the per-VI ring pointers and context
  copy are flops.
- ``kh_tx_msg`` is about 790 lines with declarations.

Verification
------------

``python3 -m pytest dv/tests/unit/tx`` runs eleven cocotb tests on the small
build (about 50 s with the Verilator build, 16 s of it simulation). The bench
models ``kh_rel`` (tag offers, final counts checked against the packets sent,
done events), ``kh_cq`` (reservations with one VI full), ``kh_rx`` (chunk
offers, jobs), the ``kh_fmt`` sink with random backpressure and a memory read
model with per-page faults.

``stop_around_tag`` passed on the stop and final-count logic without a change.
``teardown_after_launch`` failed before the output queue count was added
(busy fell with two packets of the VI still queued), and ``reset_mid_traffic``
failed on ``o_msg_stop_ready`` before the reset gating.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``write_segments``
     - 14 WRITEs of 1 B to 5 KiB at mixed offsets, zero length, three bad
       descriptors, a full CQ, packet heads, boundaries and payload bytes
   * - ``read_chunks``
     - 25 READs of 1 B to 200 KiB at local offsets 0x0, 0x10, 0x30, 0x200,
       0x3C0, chunk cuts, READ_REQ fields and ``o_open``
   * - ``served_jobs``
     - READ_RESP geometry and payload, final counts, one READ_ERR
   * - ``resend_and_stop``
     - resend re-read and fields, stop count, cancel after a stop
   * - ``source_faults``
     - page fault retried, permission and exhausted retries end in SRC_FAULT
   * - ``doorbell_registers``
     - reason-9 refusal, ``DB_TAIL`` and ``DB_HEAD`` read-back
   * - ``goodput``
     - 64 KiB WRITE at 200-cycle latency, source offset 0x10
   * - ``reset_mid_traffic``
     - reset during a 30,000-byte WRITE with every input handshake offered
       in reset and every valid and ready output checked low, then a new ring
   * - ``stop_around_tag``
     - a stop in each cycle from 3 before to 7 after the first tag given out
       to a backlog of WRITE packets and of READ chunks: the final count is
       valid after the stop, equals the tags taken and no tag follows the stop
   * - ``teardown_in_flight``
     - teardown of a VI with WRITEs in flight, descriptor reads outstanding and
       a served job, against a second VI with WRITEs, a READ and a job: no CQ
       record of the VI after the pulse, busy until its reads and packets are
       gone, one READ_ERR PROT for the VI's served job before busy falls,
       nothing else of it after busy, the other VI complete and correct,
       the VI enabled again and working
   * - ``teardown_after_launch``
     - teardown right after a packet took its tag, with the payload port slow:
       busy until the last launched packet has left

Measured goodput: 1,024 payload beats in 1,087 cycles (94.2% of the data
channel, which is 16 beats per 17 cycles).
