kh_rx receive engine
====================

Design
------

``kh_rx`` takes WRITE and READ_REQ packets from ``kh_fmt`` on VC0 and
READ_RESP and READ_ERR packets on VC1. It holds each whole packet until its
CRC verdict, decides it, writes the payload of an accepted WRITE or READ_RESP
to host memory through the bulk write client of ``kh_axi_m``, and answers once
every burst of the packet has its B response. A served READ_REQ becomes a job
for ``kh_tx``. The read table tracks the chunks of locally initiated reads and
reports each closed chunk to ``kh_rel``.

The unit has six parts:

- ``kh_rx`` holds the VC0 decision, the answer FIFO, the counters, the log
  FIFO and the ECC report.
- ``kh_rx_intake`` is the packet intake of one VC, used once for VC0 and
  once for VC1. It holds the buffer slots, the head fields per slot, the
  verdict and decision order and the hold bound.
- ``kh_rx_ctx`` keeps the receive copy of ``ENABLE`` per VI in flops and of
  ``PDID`` and ``ASID`` in a SECDED RAM, written by snooping ``RB_CONTEXT``
  writes, and the copy of the context that each VC0 slot decides with.
- ``kh_rx_wr`` holds the two packet buffer RAMs (one per VC), the burst
  split, the AW and W queues and the table of packets waiting for B
  responses.
- ``kh_rx_vc1`` holds the VC1 answer slot reservation, the VC1 decision and
  the VC1 answer FIFO.
- ``kh_rx_rtab`` holds the read table, with the offer, open, close and
  timeout logic.

Packet buffer
-------------

Each VC has one ``kh_ram_1r1w`` of 64 beats, four slots of 16 payload
flits. A head is taken only when a slot is free, and ``o_rx0_ready`` then
stays high to the packet's tail. Head fields go to flops beside the slot. A
slot is freed when its last beat has been read for W, or at the decision when
nothing is written.

Context copy
------------

``PDID`` and ``ASID`` of every VI sit in one 32-bit word of a
``kh_ram_ecc_1r1w`` (``OUT_REG`` 0), and ``ENABLE`` stays in flops. The RAM
is read at every VC0 head of a VI below ``NUM_VI``. In the next cycle the
word is copied into flops beside the slot, and from then on every context
write to the VI updates that copy byte by byte. A decision therefore sees
every context write made before its own cycle, wherever the write fell
against the head.

A context write with ``PDID`` or ``ASID`` bytes is registered, reads the
word in the next cycle and writes the merged word in the cycle after. In
the read cycle ``o_rx0_ready`` is held low outside a packet, so a head never
competes for the read port. Context writes reach the bus only while the VI
is disabled, so this costs a head one cycle in rare cases and never costs
payload rate. The word written in the previous cycle is kept in a register
and replaces the RAM data for the same VI, for both the merge and the head
copy. The head copy also merges the write waiting for its read and the
write of its own cycle.

A written-since-reset bit per VI is cleared by reset and set by the first
merge. A word that has not been written reads as zero, so a write merges
into zero and its ECC verdict is ignored. Together with ``ENABLE`` this is
512 flops in the large build.

The VC1 decision does not select its VI's ``ENABLE`` bit from the vector in
the decision cycle. One bit per VC1 buffer slot is loaded every cycle from
the slot's VI, with that cycle's context write, teardown and ECC clear
applied, and the decision reads its slot's bit and compares a teardown of its
own cycle. A decision comes at least two cycles after its head, so the bit
equals the vector's. This keeps the 256-way select of the large build off
the path into the write engine.

Decision
--------

Packets are decided in arrival order, at most one per cycle, once their
verdict is in.

.. list-table::
   :header-rows: 1

   * - Case, first that applies
     - Result
     - Counter
   * - bad verdict, or an opcode other than WRITE and READ_REQ
     - dropped
     -
   * - WRITE decided ``RX_HOLD`` or more cycles after its head arrived
     - dropped, ``RX_DROP`` log record
     - ``RX_HOLD_DROP``
   * - VI disabled, torn down this cycle, or PDID differs
     - NACK PROT, ``NACK_SENT`` log record
     - ``NACK_PROT_TX``
   * - READ_REQ while ``i_job_ready`` is low
     - NACK BUSY
     - ``SERVED_BUSY``
   * - READ_REQ
     - ``o_job`` and ACK in the same cycle
     -
   * - WRITE
     - accepted, written, answered after its B responses
     -

``o_job_valid`` rises only together with ``i_job_ready``, so every cycle
in which it is high is a transfer. The job carries ``src_va = va``,
``dst_va = aux_va``, ``len``, the requester's node, VI and incarnation
(``peer_node``, ``peer_vi``, ``peer_inc``), the named VI and its PDID, the
read tag and the path.

An accepted WRITE takes one of 16 in-flight entries. VC0 packets may hold at
most 12 of them, so a READ_RESP never waits behind WRITEs whose answers are
stuck on VC1 output. The entry index is the
memory tag, so the B responses find it. A decision that has an answer or a
log record waits while a completion is being pushed, because the answer and
log FIFOs take one record per cycle.

Writes
------

Beats are written from the 64-byte line of ``va`` upward, with the strobes of
the first beat from ``va mod 64`` and of the last beat up to
``(va + len - 1) mod 64``. A packet that crosses a 4 KiB boundary becomes two
bursts. The beat feeder reads the buffer only with room in the four-entry W
FIFO, so a burst once started reaches the client port on consecutive cycles.
A burst's AW is queued when its first beat is read and is offered only beside
valid W data, which is the kh_axi_m client rule. ``o_aw_full`` is set for a
burst whose every beat has all strobes.

The B responses of a packet fold into its entry. The answer is:

- ACK when every burst returned code 0 (``WRITE_RX``),
- NACK PROT when any burst returned code 2 or 3, because a retry cannot help,
- NACK FAULT when a burst returned code 1 and none returned 2 or 3.

Bursts that returned no fault have landed by then. Done entries are answered
lowest index first, so answers can leave in any order.

Read responses
--------------

VC1 packets are decided in arrival order, at most one per cycle. A READ_RESP
reserves an answer slot when its head is taken. There are 16 slots, one per
entry of the VC1 answer FIFO, and a slot is released when its answer leaves
that FIFO or when the packet ends without an answer. A READ_RESP that finds
no free slot is still taken, so VC1 input never waits for VC1 output, and is
dropped at its decision. In the cycle after the head, the read tag, VA and
length are checked against the table (entry open, same generation, the VA
range inside the chunk). The entry must still be open at the decision.

We keep the table lookup by tag out of the READ_RESP decision, because the
decision drives the write engine in the same cycle. The match bit of each
slot is instead cleared in every cycle in which its entry is not open or its
VI is torn down, and the decision reads the slot's bit together with the
entry's open flag of its own cycle. A teardown of the decision's own cycle is
compared with the slot's copy of the entry's VI, not in the table, to keep
the teardown input out of the table's compares at the large build. A closed
entry passes through free before its generation advances, so this gives the
same result as comparing the state and generation at the decision. A
READ_ERR has no head check, so its close still reads the entry by tag at the
decision.

.. list-table::
   :header-rows: 1

   * - Case, first that applies
     - Result
     - Counter
   * - bad verdict, or an opcode other than READ_RESP and READ_ERR
     - dropped
     -
   * - READ_RESP decided ``RX_HOLD`` or more cycles after its head arrived
     - dropped, ``RX_DROP`` log record
     - ``RX_HOLD_DROP``
   * - READ_RESP without an answer slot
     - dropped, ``RX_DROP`` log record
     - ``RESP_NO_ACK_SLOT``
   * - READ_RESP whose ``peer_inc`` is not ``INCARNATION``
     - dropped
     - ``READ_STALE``
   * - READ_RESP whose ``dst_vi`` is disabled or torn down this cycle
     - NACK PROT, ``NACK_SENT`` log record, nothing written
     - ``NACK_PROT_TX``
   * - READ_RESP for a chunk that is not open, another generation, or a VA
       range outside the chunk
     - NACK STALE, nothing written
     - ``READ_STALE``
   * - READ_RESP
     - written with the chunk's ASID, answered after its B responses
     -
   * - READ_ERR with the right ``peer_inc`` for an open chunk
     - the chunk closes with the code in ``nack``
     -
   * - other READ_ERR
     - dropped
     -

A READ_RESP answer follows the WRITE rules (ACK, NACK FAULT on a page fault,
NACK PROT on a permission or other fault), and its ACK echoes the owner's tag
and incarnation. A VC1 decision with a side effect has priority over write
completions and VC0 decisions in the same cycle, so no two sources push one
FIFO or pulse one counter together. The VC0 and VC1 answer FIFOs are merged
into one output register, alternating when both have an answer.

Read table
----------

The table has ``NUM_RCHUNK`` entries. Each entry holds its state, a 24-bit
generation, the chunk's VI, ASID, VA and length, the message slot and
generation, a 64-bit bitmap indexed by VA bits 15:10, the count of READ_RESP
writes outstanding and the open time.

The ASID, the VA bits above the 64 KiB block, the start offset and the end
offset (81 bits) are read only by the READ_RESP head check, so they sit in a
``kh_ram_ecc_1r1w`` (``OUT_REG`` 0) written at the open. The RAM is read at
the VC1 head and checked in the next cycle. An open applied to the same
entry in the head cycle is forwarded from a register. The other fields stay
in flops:

- the state, the outstanding count and the bitmap, because the offer, the
  report and the completion test look at every entry at once,
- the VI, because a teardown compares it in every entry in its pulse cycle,
- the generation, because the offer, the head check, the decision, an abort
  and the timeout scan read it in one cycle,
- the message slot and generation, because the report and an abort read
  them for two entries in one cycle,
- the status, because a teardown writes it in many entries at once,
- the open time, read by the scan.

The RAM needs no written bits, because a word is looked at only while its
entry is open, and the open wrote it.

An open is registered as it arrives and applied to the table in the next
cycle. The stage keeps the chunk-end add, the ECC of the RAM word and the
bitmap off ``kh_tx``'s launch choice, which is already a long path at the
slow corner. ``o_open_ready`` is still high whenever the unit is out of
reset, and an open can arrive in every cycle, also for another entry right
behind a pending one. The register keeps the open's fields, its time, the
VI's enable bit and whether the VI is torn down in that cycle.

The entry stays offered while its open is pending, so it cannot be offered
again and no look-up, decision, abort or timeout scan finds it open. Nothing
can answer the chunk that early, because its READ_REQ leaves after the open.
Assertions check that no look-up of the chunk's tag comes in the cycle of
its open and no abort of it in the next cycle. A teardown of the chunk's VI
meets an open as follows:

- in the open's cycle, the entry closes ``FLUSHED`` and is fenced, and
  ``o_td_busy`` covers the pending cycle,
- in the next cycle, the entry closes ``FLUSHED``, or ``ECC`` when the
  teardown has ``ecc`` set, and is fenced.

The open time that the scan compares is the cycle of the open. An entry
opened for a disabled VI is closing from the second cycle after its open.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves on
   * - free
     - idle
     - loaded into the offer register
   * - offered
     - in ``o_chunk``, held by ``kh_tx`` or its open pending
     - the cycle after ``i_open`` (open, or closing if the VI is disabled or
       torn down)
   * - open
     - takes READ_RESP
     - complete, READ_ERR, chunk abort, timeout or teardown
   * - closing
     - status fixed, new READ_RESPs are STALE
     - no write outstanding and the done register free

At the open, bitmap bits outside the chunk's first and last block are set, so
the chunk is complete when every bit is set and no write is outstanding. An
ACKed READ_RESP sets the bits of its first and last block. A duplicate that
arrives while the chunk is open is written and ACKed again. A duplicate
accepted in the cycle the chunk would close keeps it open until its own
answer.

When a READ_REQ fails at the initiator (NACK PROT or its retry limit),
``kh_rel`` sends a chunk abort (``kh_chunk_abort_t``) with the read-table
index, the low 16 bits of the chunk generation, the message slot and
generation, and the failure status. An abort whose entry is open with those
generation bits and belongs to the same message slot and generation closes
it with that status, exactly as a READ_ERR does, so the done record waits
for the chunk's accepted writes. Any other abort is ignored, such as one for
a chunk that has closed already, or for an entry that has been reopened for
another message or for a later chunk of the same READ. ``o_chunk_abort_ready`` is high whenever the
unit is out of reset, because the abort is applied in the cycle it arrives.
When a teardown, a READ_ERR, an abort, the timeout and completion meet on
one entry in the same cycle, the first in that order sets the status.

A READ_RESP decided after the abort gets NACK STALE. One accepted before it
is written and ACKed, and the chunk then closes with the abort status once
that write drains. An abort that arrives after the chunk has closed OK
changes nothing, and the message still ends with the READ_REQ's error
because ``kh_rel`` records it there as well. A READ_REQ whose resend
``kh_tx`` cancelled is the exception, as it gives its message no error.

A closing entry is loaded into the ``o_chunk_done`` register with
``{msg slot, msg gen, status}``. In that cycle the entry advances its
generation and becomes free, so it can be offered again before ``kh_rel``
takes the done record. A scan pointer visits one entry per cycle and closes
an open entry with ``TIMEOUT`` once more than ``READ_TIMEOUT`` cycles have
passed since its open. A timeout is therefore seen up to ``NUM_RCHUNK + 2``
cycles late.

Teardown
--------

A teardown pulse clears ``ENABLE`` at once, so later decisions for the VI
answer NACK PROT. Entries of the VI that are already writing are fenced. Their
writes drain and then they are answered NACK PROT. ``o_td_busy`` is high while
a fenced entry remains. It rises in the cycle after the pulse.

Open chunks of the VI close with ``FLUSHED``, or with ``ECC`` when the
teardown has ``ecc`` set, once their writes drain, and
``o_td_busy`` stays high until their done records have been taken by
``kh_rel``. READ_REQ and READ_RESP for the VI get NACK PROT. The VC1 decision
reads the enable bit from the same context copy as VC0 and checks it before the
chunk, so a READ_RESP for a chunk closed by the teardown is not answered STALE.

ECC
---

.. list-table::
   :header-rows: 1

   * - RAM
     - Read
     - Action on an uncorrectable read
   * - ``ECC_RAM_RX_CTX``, index is the VI
     - VC0 head of an enabled VI, and the merge of a partial context write
     - the VI's ``ENABLE`` is cleared in the cycle of the read, the slot is
       marked so that the packet gets NACK PROT, and ``disable_vi`` is set
       if the VI was enabled. A merge uses zeros for the bad word, so
       software must write ``PDID`` and ``ASID`` again before it enables the
       VI
   * - ``ECC_RAM_RX_RTAB``, index is the entry
     - READ_RESP head for an open entry
     - the READ_RESP gets NACK STALE and the chunk closes with ``ECC`` once
       its accepted writes have their B responses, so its message ends with
       ``ECC``. Later READ_RESP for it get NACK STALE

Only reads whose data is used are counted. A head read of a disabled VI
reports nothing, so a VI already disabled by an error is reported once.
``o_ecc`` is registered. When both RAMs fail in one cycle, the context error
is named in ``ram`` and ``index`` and both are counted.

Ports added
-----------

``o_aw_full`` (output, 1 bit) sits beside the write client, for the
WriteLineUnique choice in ``kh_axi_m``. The read path has ``o_job``,
``o_chunk``, ``i_open``, ``o_chunk_done`` and ``i_chunk_abort`` with their
handshakes, and the parameter ``NUM_RCHUNK``.

Verification
------------

The testbench (``dv/tests/unit/rx``) runs ``kh_rx`` behind the real
``kh_axi_m`` with the shared memory model and its SMMU, drives packets,
verdicts, context writes and teardown pulses from Python, and checks every
answer field, counter and log record. Every byte of every page that a packet
touched is compared with the reference: payload where the packet was ACKed,
zero where it was never to be written, and either where it was NACKed on a
fault or lost to a reset. An ACK is also checked against memory at the
cycle it leaves. The read path is checked against a Python model of the read
table: each chunk's expected status, exactly one done record per closed chunk,
the data of every ACKed READ_RESP in memory when its chunk's done record is
taken, and the offered generations. The read tests run in
``rx_read_cases.py`` on the small build, and ``read_placement`` also on the
large one. The context and ECC tests run in ``rx_ctx_cases.py`` on the small
build. They schedule context writes and teardowns at fixed cycles, and the
reference applies a write in its own cycle and a teardown one cycle early,
because a decision sees a teardown of its own cycle. Errors are injected by
inverting bits of a stored code word in the behavioural array of the RAM
model, and every test compares the ECC counts and reports with the
reference.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``random_writes``
     - 420 packets, WRITE of 1 to 1,024 bytes at every alignment, 4 KiB
       crossings, bad verdicts, PDID misses, a disabled VI, READ_REQ, page,
       permission and other faults, answer and log backpressure, memory
       stalls
   * - ``fault_on_later_burst``
     - a fault on the second burst of a crossing packet gives NACK FAULT or
       PROT after the first burst has landed
   * - ``write_fault_waits_for_slow_burst``, ``read_resp_fault_waits_for_slow_burst``
     - a WRITE and a READ_RESP across 4 KiB, with a page or permission fault
       on the first or the second burst whose B returns at once and the
       other B held 1,000 cycles, answered exactly once with NACK FAULT or
       PROT after the held B, the burst without a fault in memory
   * - ``hold_bound``
     - late writes dropped without answer, counted and logged
   * - ``teardown_drains``
     - teardown with slow B responses: busy while writes drain, NACK PROT
       for the VI, other VIs unaffected
   * - ``reset_in_traffic``
     - reset with packets at every stage, a head taken in the first cycle
       after reset
   * - ``line_rate``
     - 60 aligned 1 KiB writes with B responses 50 to 70 cycles away take one
       flit per cycle (large build as well)
   * - ``read_request_serve``
     - READ_REQ served with a job and an ACK, NACK BUSY without a job slot,
       NACK PROT for a PDID miss and a disabled VI, job fields checked
   * - ``read_placement``
     - chunks of 1 B, up to the next line, 1 KiB, 0x1234 B and to the end of
       the 64 KiB block at local offsets 0x0, 0x10, 0x30, 0x200 and 0x3C0,
       pieces in random order, each chunk closed OK exactly once (large
       build as well)
   * - ``duplicates_and_stale``
     - a duplicate READ_RESP written and ACKed twice, the chunk closed once,
       STALE for a VA outside the chunk, a wrong generation, an entry not
       open and a copy after the close
   * - ``wrong_incarnation``
     - READ_RESPs with another ``peer_inc`` dropped, counted, not written
   * - ``read_err_closes``
     - READ_ERR closes with its code only after an outstanding write drains,
       READ_ERRs with a wrong incarnation or generation are ignored
   * - ``read_timeout``
     - a chunk open past ``READ_TIMEOUT`` closes with TIMEOUT, a complete
       one before it closes OK
   * - ``answer_slot_exhaustion``
     - with answers blocked, VC1 input never stalls, READ_RESPs without a
       slot are dropped and counted, their resends complete the chunks
   * - ``read_teardown``
     - chunks of a torn-down VI close FLUSHED after their writes drain,
       busy until then, READ_REQ and READ_RESP get PROT, an open for the
       disabled VI closes at once
   * - ``read_resp_disabled_vi``
     - teardown in the middle of a READ_RESP stream: every later READ_RESP
       of the VI gets PROT, also with a wrong tag or a VA outside the chunk,
       one of another incarnation is still dropped, and another VI's stale
       READ_RESP still gets STALE
   * - ``chunk_abort``
     - an abort closes an idle chunk at once and a later piece is STALE, an
       abort with writes outstanding closes only after they drain, aborts for
       another slot, generation or index are ignored, as are aborts after
       the close and after the entry is reopened for another message
   * - ``chunk_abort_later_chunk``
     - a chunk closes OK and its entry reopens for a later chunk of the same
       READ: the closed chunk's abort, and one with a generation the later
       chunk does not have, leave the later chunk open, and it closes OK on
       its data
   * - ``abort_races_last_resp``
     - 23 chunks whose abort lands 2 cycles before to 86 cycles after the
       verdict of the last READ_RESP. A STALE piece gives the abort status,
       OK needs every piece ACKed, and the data of an ACKed piece is in
       memory when the chunk closes
   * - ``context_meets_heads``
     - a READ_REQ and a WRITE head of one disabled VI back to back, its
       enabling context write from 3 cycles before to 3 cycles after the
       first head, as one write or as a ``PDID`` write and an ``ASID`` and
       ``ENABLE`` write, each time over a stale ``PDID`` and an unmapped
       ``ASID``
   * - ``teardown_meets_heads``
     - two READ_REQ heads of one VI back to back, a teardown from 2 cycles
       before to 6 cycles after the first head
   * - ``context_ecc``
     - a single-bit error in a context word is corrected and counted at
       every head, and packets are accepted. A double-bit error gives NACK
       PROT, one report with RAM code, VI and ``disable_vi``, and PROT for
       the VI's later packets
   * - ``read_table_ecc``
     - a single-bit error in a chunk word is counted at every piece and the
       chunk closes OK. A double-bit error gives STALE for every piece, one
       report with RAM code and entry, and a close with ``ECC``
   * - ``read_reset``
     - reset with reads in flight, a VC1 head taken in the first cycle after
       reset, answers of the old incarnation dropped
   * - ``teardown_after_open``
     - teardowns of other VIs in the cycle of an open and in the cycle after
       the next open leave both chunks open without busy, and they close OK.
       Teardowns of the chunk's own VI in the cycle of its open, in the
       cycle after it, and in the cycle after it with ``ecc`` close the
       chunk ``FLUSHED``, ``FLUSHED`` and ``ECC``, with busy from the cycle
       after the pulse until the held done record is taken
   * - ``open_pairs_meet_scan``
     - two opens in consecutive cycles at every phase of the timeout scan,
       on reused entries. The chunk without data closes ``TIMEOUT`` no
       earlier than ``READ_TIMEOUT`` after its open and at most
       ``NUM_RCHUNK + 4`` cycles after that, and the other closes OK

In ``abort_races_last_resp`` the testbench cannot tell in advance whether the
abort or the last READ_RESP reaches the table first, so that piece may be
answered ACK or STALE. Every other check stays exact. With the fixed seed of
``make test`` the piece is refused STALE at offset -2, the chunk closes with
the abort status after an ACKed piece at offsets 2 to 34 except 26, and it
closes OK at 26 and from 38 on, where the random B latency let it complete
first.
