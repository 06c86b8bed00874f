kh_err
======

``kh_err`` owns the event counters, the error log and the teardown control.
It answers the register bus for ``RB_COUNTER``, ``RB_ERRLOG`` and
``RB_TEARDOWN`` two cycles after each request and never sets ``err``, because
``kh_host_if`` has already checked the beats.

Counters
--------

The ``NUM_COUNTERS`` counters are 32-bit flops that saturate at
``2^32 - 1``. The OR of the units' pulse vectors is registered once before the
add. ``ECC_CORRECTED`` and ``ECC_UNCORRECTED`` add the number of set bits of
``i_ecc_corrected`` and ``i_ecc_uncorrected``, so 8 RAM wrappers reporting in
one cycle count 8.

- A read returns the 8 counters of one line, counter N in bits 31:0 of word
  N mod 8. A read in cycle t sees every event pulsed before cycle t.
- A write clears each counter whose 8 bytes have any strobe set. The event
  pulsed in the cycle of the clear request is kept, so the counter then reads
  that event and no increment is ever lost.

Error log
---------

Sources are served round-robin by ``kh_rr_arb``, one record per cycle.
``o_log_ready`` is the grant, so the log never stalls a source. Records go
into a 32-entry ``kh_fifo``. A granted record that finds the FIFO full is
dropped and counted in ``LOG_OVERFLOW``, as is every ``i_log_lost`` pulse.
``LOG_OVERFLOW`` saturates and is cleared only by reset.

A read of the line at ``0x10A000`` returns ``LOG_POP``, ``LOG_TAG`` and
``LOG_OVERFLOW`` and pops the head record when there is one. Any read of that
line pops, narrow or not. A record pushed in the cycle of a pop is not seen
by that pop. When the FIFO is full, a push in the cycle of a pop is dropped,
because the full flag is registered.

Teardown
--------

A write of the teardown line with the strobe of byte 0 set starts a
teardown. The ``o_teardown`` pulse and ``o_td_state.busy`` rise in the next
cycle, with the VI from ``wdata[7:0]``. From the cycle after the pulse,
``kh_err`` counts consecutive cycles in which every bit of ``i_td_busy`` is
low. After 4 such cycles busy falls and done is set. Units raise their bit
within 2 cycles of the pulse, so a unit that still holds state of the VI is
always seen. A start while busy is ignored (``kh_host_if`` refuses it with
reason 7).

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
   * - ``TD_STATUS``
     - 0 busy, 1 done, 15:8 VI of the last teardown

Verification
------------

``dv/tests/unit/err`` drives the register bus, the event pulses, eight log
sources and ten busy bits from Python and checks against a model written
from the specification.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_counters``
     - random events on all counters, reads and clears in mid-traffic, ECC
       counts, saturation (counters loaded near the top through the flops)
   * - ``test_log_order_and_overflow``
     - 40 records into 32 entries, acceptance order, overflow with lost
       pulses, pops and pushes together, saturation of ``LOG_OVERFLOW``,
       round-robin within 8 grants
   * - ``test_teardown``
     - pulse timing, busy bits with gaps and late rises, done and status
   * - ``test_reset_mid_traffic``
     - reset with events, records and a teardown in flight
