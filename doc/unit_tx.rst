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
launches. Entries are freed once nothing of them is left inside the unit,
without a final count or a CQ record, and records already queued for the VI
are dropped at the output. ``o_td_busy`` stays high until no entry, fetch or
queued record of the VI remains.

Deviations and open points
--------------------------

- For ``OWN_CHUNK`` packets ``owner.number`` carries the read-table index of
  the chunk rather than the chunk number, so a READ_REQ resend can find its
  read tag.
- ``o_rsv_valid`` and ``o_rec_valid`` can fall without a transfer (a dropped
  pick, a record of a torn-down VI).
- The table RAM has no SECDED yet, and the per-VI ring pointers and context
  copy are flops.
- ``kh_tx_msg`` is about 790 lines with declarations.

Verification
------------

``python3 -m pytest dv/tests/unit/tx`` runs eight cocotb tests on the small
build (about 45 s). The bench models ``kh_rel`` (tag offers, final counts
checked against the packets sent, done events), ``kh_cq`` (reservations with
one VI full), ``kh_rx`` (chunk offers, jobs), the ``kh_fmt`` sink with
random backpressure and a memory read model with per-page faults.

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
     - reset during a 30,000-byte WRITE, then a new ring

Measured goodput: 1,024 payload beats in 1,087 cycles (94.2% of the data
channel, which is 16 beats per 17 cycles).
