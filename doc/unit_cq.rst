kh_cq completion queue unit
===========================

``kh_cq`` owns the CQ rings. It hands ``kh_tx`` a slot reservation before each
descriptor fetch, takes the finished operation's record, writes it as one
32-byte half of a 64-byte line, and advances ``CQ_TAIL`` over records whose
writes have their B responses. The unit is split into three modules, with its
types in ``kh_cq_pkg``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kh_cq``
     - record intake, lookup and address stages, 32-entry record table, issue
       arbiter and write port, retry queue, in-order publication, teardown
       drain, log and counter
   * - ``kh_cq_ctx``
     - per-VI flops and RAMs (context copy, ``CQ_HEAD``, ``CQ_TAIL``, record
       index, reservation count) with their forwards, reservations, record
       lookup, ECC report
   * - ``kh_cq_regs``
     - register bus path (``CQ_HEAD`` and ``CQ_TAIL`` accesses, head check,
       response), head credits, context line snoop

Ports
-----

Besides the standard ports (register bus, ``i_cfg``, ``i_time``, teardown,
counters and log), the unit has these. Every handshake is valid/ready.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_rsv_valid``, ``i_rsv_vi``, ``o_rsv_ready``
     - in, in, out
     - reserve one record slot of the VI
   * - ``i_rec_valid``, ``o_rec_ready``, ``i_rec``
     - in, out, in
     - finished operation (``kh_cq_rec_t``), into a slot reserved earlier
   * - ``o_aw_valid``, ``i_aw_ready``, ``o_aw``, ``o_aw_full``
     - out, in, out, out
     - record write request to ``kh_axi_m`` (control class), ``o_aw_full`` is 0
   * - ``o_w_valid``, ``i_w_ready``, ``o_w``
     - out, in, out
     - the write's one beat
   * - ``i_b_valid``, ``i_b``
     - in
     - write response, routed back by the entry tag

Per-VI state
------------

Only three bits per VI are flops: ``enable``, ``room`` and ``room2`` (768 in
the large build). Every wider field sits in a ``kh_ram_ecc_1r1w`` of
``NUM_VI`` words with ``OUT_REG`` 0, one RAM per event stream that can write
in the same cycle as another.

.. list-table::
   :header-rows: 1

   * - RAM
     - Code
     - Word
     - Written by
     - Read by
   * - ``u_ctx_ram``
     - 0x30
     - ``log2``, ``base``, ``asid`` (64 bits)
     - context write
     - record intake, context write
   * - ``u_head_ram``
     - 0x31
     - ``log2``, ``CQ_HEAD`` (37 bits)
     - context write, ``CQ_HEAD`` write
     - register path
   * - ``u_head_rsv_ram``
     - 0x32
     - copy of ``u_head_ram``
     - as ``u_head_ram``
     - reservations
   * - ``u_tail_ram``
     - 0x33
     - ``CQ_TAIL`` (32 bits)
     - publication, context write
     - register path
   * - ``u_index_ram``
     - 0x34
     - next record index (32 bits)
     - record intake, ``ENABLE`` rising
     - record intake
   * - ``u_rsv_ram``
     - 0x35
     - reservation count (17 bits)
     - reservations, ``ENABLE`` rising
     - reservations

The head RAM is held twice so that register accesses and reservations each
have a read port. Publication writes ``CQ_TAIL`` blind, as the published
record's index plus one, because records of a VI publish in index order.

Each path reads its words in the cycle it takes an event and uses them one
cycle later, in its merge stage, where it also writes them back. Every RAM
keeps its last write (VI and word) in a register, and a merge stage takes
the word from there when the VI matches, because a read in the cycle of a
write returns the old word. One write of forwarding is enough with
``OUT_REG`` 0.

Write ports never meet:

- Context and ``CQ_HEAD`` writes both come from the register bus, which
  carries one beat per cycle.
- ``ENABLE`` rising writes the index and reservation RAMs. A context write on
  the bus holds ``o_rec_ready`` and ``o_rsv_ready`` low for that one cycle, so
  neither merge stage writes in the next, and it also frees the context RAM
  read port, which record intake otherwise uses.
- A context write takes the ``CQ_TAIL`` write port, and publication waits
  for that cycle. Context writes reach only a disabled VI, whose records have
  all been published (its teardown stayed busy until then), so the VIs never
  match.

The RAMs are not reset. While a VI is disabled, its ``room`` flop holds
whether its words have been written since reset. Reset clears it, every
context write sets it, and a register read of a VI without it returns zeros
and ignores the ECC verdict. A context write writes the context, head and
tail words whole, merging into zero where they were never written, and
``ENABLE`` rising writes the head, tail, index and reservation count as
zero. An enabled VI therefore never reads a word that was not written.

Reservations
------------

``o_rsv_ready`` is the ``room`` flop of ``i_rsv_vi``, picked by a one-bit mux,
and is high for a disabled VI, whose reservations have no effect. We accept
those so that a launcher caught by a teardown never waits on a ring that will
not drain. It is low while the unit is in reset and in a cycle with a context
write on the register bus.

``room`` is exact in every cycle: it is high exactly when the VI has a free
slot. ``room2`` says there are at least two. The count itself is only in the
RAMs, as ``used = count - CQ_HEAD`` modulo 2^17. The flops are kept as
follows, the later rule winning for one VI:

#. A reservation taken without a count stage update of its VI loads ``room``
   from ``room2`` and clears ``room2``, which is then low until step 3
   recomputes it.
#. A head credit (below) sets ``room``. It sets ``room2`` when two or more
   slots were freed, or else copies ``room`` (``room2`` when a reservation of
   the VI is taken in the same cycle).
#. The count stage of a reservation taken in the previous cycle reads the
   count and the head copy with the forward applied, adds one, writes the
   count back and computes both bits from the slots in use after this
   reservation and any reservation of the same VI taken now. The size test is
   a mask test against ``2^CQ_LOG2``, not a compare.
#. ``ENABLE`` rising sets ``room`` and sets ``room2`` unless ``CQ_LOG2`` is 0.

So a VI takes reservations on consecutive cycles until it is full, and the
testbench checks ``o_rsv_ready`` against the model in every cycle.

A ``CQ_HEAD`` write that is requested in cycle t returns its slots to the
room flops at the end of t + 2, so a reservation that needs them is ready
from t + 3. Until then ``o_rsv_ready`` errs on the safe side. A head write
that meets a reservation of the same VI in the same cycle is counted after
it.

``kh_tx`` must post a record only into a slot it has reserved. An assertion
checks that no count stage finds more slots in use than the ring holds.

Records
-------

A record goes through these steps:

#. Intake. ``o_rec_ready`` is high while the record table and the lookup and
   address stages together leave a free entry, except in a cycle with a
   context write on the bus. A record whose VI is disabled, out of range, or
   torn down in the same cycle is taken and dropped. Otherwise the context
   and index words of its VI are read.
#. Lookup stage. The record gets the next index, and the index plus one is
   written back. A VI torn down since the intake keeps its record, as one
   taken before the teardown pulse.
#. Address stage. The slot is ``index mod 2^CQ_LOG2``, the address is
   ``CQ_BASE + slot * 32``, and the phase bit is 1 when ``index >> CQ_LOG2``
   is even. The record, address and ASID are written into the record store
   (``kh_ram_1r1w``, 32 x 204 bits), and the entry is allocated with a mask of
   the older unpublished entries of its VI.
#. Issue. A round-robin arbiter over the entries waiting to be written loads
   one entry into the output stage when it is free, reading the store. The
   output stage drives AW and W together until both are taken. The entry
   index is the memory tag, so B responses can return in any order.
#. Response. An OK response marks the entry done and pulses ``RDMA_DONE``. A
   page fault on an attempt below ``RETRY_LIMIT`` queues the entry for a retry
   at ``i_time + BACKOFF_BASE``. Any other fault, or a page fault on the last
   allowed attempt, marks the entry done and logs it.
#. Publication. An entry that is done and has no older unpublished entry of
   its VI advances that VI's ``CQ_TAIL`` by one and frees the entry. One entry
   is published per cycle.

.. list-table:: Record write
   :header-rows: 1

   * - Field
     - Value
   * - ``o_aw.addr``
     - record address with bits 5:0 cleared
   * - ``o_aw.len``
     - 0 (one beat)
   * - ``o_aw.tag``
     - record table entry
   * - ``o_w.strb``
     - bytes 0 to 31 when address bit 5 is 0, bytes 32 to 63 otherwise
   * - ``o_w.data``
     - the 32-byte record in both halves

The record is placed in both halves of the beat to save a 256-bit mux, since
only the strobes select the half that is written.

``RETRY_LIMIT`` counts attempts, including the first, as it does for packets.
A value of 0 allows one attempt. The retry queue holds one entry per table
entry, so it never overflows. Because every retry waits the same
``BACKOFF_BASE``, due times leave the queue in order and one comparator is
enough. If software lowers ``BACKOFF_BASE`` while retries wait, a retry can
wait longer than the new value, never shorter than its own.

At full rate one record is taken per cycle, from any VI. The 32-entry table
covers B responses up to about 30 cycles at that rate.

Failed records
--------------

A record whose write fails is logged with type 8 (``LOG_MSG_FAILED``), the VI,
``NODE_ID`` as node, the record index as tag and the memory fault code (1 page
fault after the retries, 2 permission, 3 other) as code. The log FIFO holds
four records, and a record that finds it full is dropped with a pulse on
``o_log_lost``.

``CQ_TAIL`` then advances over the failed record, so later records of the VI
are not held up. Its slot keeps whatever it held before, normally a record of
the previous pass with the other phase. Software that polls the phase bit
will stop at that slot and must compare its position with ``CQ_TAIL`` and
read the error log to step past it.

Register bus
------------

The unit owns region ``RB_CQ`` and snoops ``RB_CONTEXT`` writes (``ENABLE``
in byte 0, ``ASID`` in bytes 4 and 5, ``CQ_LOG2`` in byte 0x12, ``CQ_BASE`` in
bytes 0x20 to 0x25), applying the strobes per byte.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - t
     - request on ``i_rb_req``, head and tail words of its VI read, and the
       context word for a context write
   * - t + 1
     - forward, strobe merge, range check, words written back
   * - t + 2
     - ``o_rb_rsp``
   * - t + 3
     - freed slots reach the room flops

A read returns ``CQ_HEAD`` in bits 31:0 and ``CQ_TAIL`` in bits 95:64. A write
of ``CQ_HEAD`` is refused with ``err`` (reason 9) unless ``old <= new <= tail``
modulo 2^32, computed as ``new - old <= tail - old``, and a refused write
changes nothing. Bytes of ``CQ_TAIL`` in a write are ignored.

The head and tail are read in the request cycle so that the check has a
whole cycle for its two subtractions. A head written or a tail published in
the request cycle is forwarded. A tail published in the cycle of the check is
not, so the check may use a tail one cycle old. That can only refuse a head
that software has not yet been shown, because any tail it read was read at
least one cycle earlier.

Teardown
--------

From the teardown cycle on, records of the VI are taken and dropped and its
reservations have no effect. Records taken before it are written, with their
retries. ``o_td_busy`` is high from the next cycle until the VI has no record
in the lookup stage, the address stage or the table.

Note that the interface specification says that no CQ record is written for
the VI after ``TD_START``. Records already taken before the teardown pulse are
still written here, which keeps every accepted operation's completion.

Uncorrectable errors
--------------------

A single-bit error is corrected and counted in ``o_ecc.corrected``. An
uncorrectable word of an enabled VI clears its ``enable`` flop at the end of
the merge stage, so every later event sees the VI disabled and reads nothing
more of it. The event is handled as for a torn-down VI:

- a record is dropped, and so is a record of the VI taken in the next
  cycle, as after a teardown pulse in that cycle,
- a reservation has no effect,
- a ``CQ_HEAD`` or ``CQ_TAIL`` access answers ``err`` with zero data and
  changes nothing, so ``kh_host_if`` gives SLVERR (logged with reason 9).

A context write that meets a bad word merges into zero and is never refused,
because the VI is disabled and the line is rewritten by software. It is
counted and logged without a teardown request. A merge stage whose VI was
disabled since its read reports nothing, so each error is reported once.

``o_ecc`` names one uncorrectable read per cycle with its RAM code and VI, a
register access first, then a record, then a reservation, and sets
``disable_vi`` when that VI was enabled. Two or three enabled VIs can be hit
in one cycle. The others are disabled at once and their ``room2`` flop, free
while they are disabled, marks a teardown still to request. A scan pointer
steps through the VIs one per cycle and sends a report with ``disable_vi``
set, a zero count and RAM code 0x30 for a marked VI in a cycle without a new
error, so such a request waits at most ``NUM_VI`` cycles plus the cycles
with new errors.

Verification
------------

``python3 -m pytest dv/tests/unit/cq`` runs nine cocotb tests on the small build
and ``full_rate`` on the large build, on Verilator with fixed seeds. The
testbench drives the unit directly. Its memory client takes AW and W with
random stalls (W only behind its own AW, as ``kh_axi_m`` does), returns B
responses out of order after 2 to 60 cycles, and injects faults per attempt.
A Python model (``cq_model.py``) gives each record its index, address, phase
and image, and the retry and failure rules. Every cycle the testbench checks
``o_rsv_ready`` for a VI against the model's count of reservations and freed
slots, whether or not a reservation is requested. Every ``CQ_TAIL`` read is
checked never to pass a record whose B response had not returned before the
request, and never to go back. A software consumer checks the slots below
each tail it reads and writes ``CQ_HEAD``, sometimes out of range.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``traffic``
     - five VIs with rings of 1 to 16 records, each wrapped at least twice
       with the phase bit checked, 30% AW and W stalls, page, permission and
       other faults, refused head writes, a region the unit does not own
   * - ``reserve_to_full``
     - reservations stop at exactly the ring size and resume three cycles
       after a head write (partial strobes), writes beyond the tail and behind
       the head refused
   * - ``retries_and_failures``
     - a VI whose writes always page fault (four attempts, backoff of 100
       cycles between them, logged with code 1), permission faults logged at
       once, page faults that clear on the third attempt, log port stalls
   * - ``teardown_drain``
     - teardown with faulting writes in flight, a record in the teardown cycle
       and later records dropped, ``o_td_busy`` until the last write of the VI
       has finished
   * - ``reset_mid_traffic``
     - reset twice with AW, W and B in flight, every valid and ready low in
       reset, a reservation, a record and a register read in the first cycle
       after it, then traffic again
   * - ``full_rate``
     - 240 records over eight VIs taken in 240 cycles with a free memory port
   * - ``same_vi_meetings``
     - eight reservations and eight records of one VI on consecutive cycles,
       a ``CQ_HEAD`` write in the cycle of a reservation and a record of the
       VI, then reservations every cycle with ``o_rsv_ready`` checked, a
       teardown in the cycle of a reservation and a record of the VI
   * - ``ecc_single_and_double``
     - for each of the six RAMs, a single-bit error (corrected, counted,
       records, reads and ready unchanged) and a double-bit error (report with
       the RAM code and VI, the event dropped or answered with ``err``, the VI
       disabled), injected by flipping bits of the RAM's behavioural array
   * - ``ecc_two_vis_at_once``
     - double-bit errors of a record and a reservation of two VIs in one
       cycle, one named at once and the other sent by the scan

Each test ends by draining: every record has its final B response, ``CQ_TAIL``
equals the number of records of each VI, the ``RDMA_DONE`` pulses equal the
OK responses, and the logged plus lost records equal the failures. The RTL
assertions (handshakes held, table and queue invariants, reservation count)
run in every test.
