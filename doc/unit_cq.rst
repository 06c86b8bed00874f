kh_cq completion queue unit
===========================

``kh_cq`` owns the CQ rings. It hands ``kh_tx`` a slot reservation before each
descriptor fetch, takes the finished operation's record, writes it as one
32-byte half of a 64-byte line, and advances ``CQ_TAIL`` over records whose
writes have their B responses. The unit is split into two modules, with its
types in ``kh_cq_pkg``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kh_cq``
     - record intake, address stage, 32-entry record table, issue arbiter and
       write port, retry queue, in-order publication, teardown drain, log and
       counter
   * - ``kh_cq_ctx``
     - per-VI context copy (``ENABLE``, ``ASID``, ``CQ_BASE``, ``CQ_LOG2``),
       ``CQ_HEAD``, record count, ``CQ_TAIL``, free-slot count, register bus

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

Every per-VI field is held in flops, so each port reads its own VI through a
mux and no forwarding is needed except on the register bus.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``enable``, ``asid``, ``base``, ``log2``
     - 1, 16, 43, 5
     - context copy, base in 32-byte units, ``log2`` held at 16 at most
   * - ``head``
     - 32
     - ``CQ_HEAD``
   * - ``wtail``
     - 32
     - index for the next record taken
   * - ``ptail``
     - 32
     - ``CQ_TAIL``
   * - ``space``, ``room``
     - 17, 1
     - ring size less (reservations less head), and ``space != 0``

A context write that raises ``ENABLE`` sets ``head``, ``wtail`` and ``ptail``
to zero and ``space`` to the ring size. A teardown clears ``enable`` in its own
cycle.

Reservations
------------

``o_rsv_ready`` is the ``room`` flop of ``i_rsv_vi``, picked by a one-bit mux.
It never looks at ``i_rsv_valid``, and it is high for a disabled VI, whose
reservations have no effect. We accept those so that a launcher caught by a
teardown never waits on a ring that will not drain. A reservation decrements
``space`` and reloads ``room`` in the same cycle, so the next cycle already
sees the new value.

A ``CQ_HEAD`` write that is requested in cycle t returns its slots to
``space`` at the end of t + 2, so a reservation that needs them is ready from
t + 3. Until then ``o_rsv_ready`` errs on the safe side. A reservation and a
head credit for the same VI in one cycle are added together.

``kh_tx`` must post a record only into a slot it has reserved. An assertion
checks that the record count never passes the reservations.

Records
-------

A record goes through these steps:

#. Intake. ``o_rec_ready`` is high while the record table and the address
   stage together leave a free entry. A record whose VI is disabled, out of
   range, or torn down in the same cycle is taken and dropped. Otherwise it
   gets ``wtail`` as its index, and ``wtail`` advances.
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
     - request on ``i_rb_req``, ``head`` and ``ptail`` of its VI registered
   * - t + 1
     - strobe merge, range check, ``head`` and the context fields written
   * - t + 2
     - ``o_rb_rsp``
   * - t + 3
     - freed slots reach ``space``

A read returns ``CQ_HEAD`` in bits 31:0 and ``CQ_TAIL`` in bits 95:64. A write
of ``CQ_HEAD`` is refused with ``err`` (reason 9) unless ``old <= new <= tail``
modulo 2^32, computed as ``new - old <= tail - old``, and a refused write
changes nothing. Bytes of ``CQ_TAIL`` in a write are ignored.

The head is registered in the request cycle so that the check has a whole
cycle for its two subtractions. A head written or a VI enabled by the request
just before is forwarded into that register. A tail published in the request
cycle itself is not, so the check may use a tail one cycle old. That can only
refuse a head that software has not yet been shown, because any tail it read
was registered at least one cycle earlier.

Teardown
--------

From the teardown cycle on, records of the VI are taken and dropped and its
reservations have no effect. Records taken before it are written, with their
retries. ``o_td_busy`` is high from the next cycle until the VI has no record
in the address stage or the table.

Note that the interface specification says that no CQ record is written for
the VI after ``TD_START``. Records already taken before the teardown pulse are
still written here, which keeps every accepted operation's completion.

Verification
------------

``python3 -m pytest dv/tests/unit/cq`` runs six cocotb tests on the small build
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

Each test ends by draining: every record has its final B response, ``CQ_TAIL``
equals the number of records of each VI, the ``RDMA_DONE`` pulses equal the
OK responses, and the logged plus lost records equal the failures. The RTL
assertions (handshakes held, table and queue invariants, reservation count)
run in every test.
