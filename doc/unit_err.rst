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
add. ``ECC_CORRECTED`` and ``ECC_UNCORRECTED`` add the ``corrected`` and
``uncorrected`` counts of all seven ``kh_ecc_rpt_t`` reports of the cycle, so
they can step by up to 49 in one cycle.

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

ECC records
-----------

Each report source has one pending record register. A report whose
``uncorrected`` count is not zero fills it with a ``LOG_ECC_UNCORR`` record,
unless it already holds one that the log arbiter does not take in that cycle.
The pending registers are further requesters of the log arbiter, behind the
eight unit sources, so no unit needs a ready.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - type
     - 6 (``LOG_ECC_UNCORR``)
   * - VI
     - ``index`` bits 7:0 when ``disable_vi`` is set, otherwise 0
   * - node
     - ``NODE_ID`` (``i_node_id``)
   * - tag
     - bits 23:16 the RAM code, bits 15:0 the word index, bits 31:24 zero
   * - code
     - 9 (``ECC``)

``LOG_OVERFLOW`` counts every uncorrectable error that gets no record: all
but one of a report with a count above 1, and the whole count of a report
that finds its source's register still full. A record granted while the log
FIFO is full is counted as for any source.

Teardown requests
-----------------

A report with ``disable_vi`` set asks for a teardown of VI ``index``, whether
or not its count is zero. ``kh_err`` keeps one request flop per VI
(``NUM_VI`` flops), so every VI can wait at once and nothing is ever dropped
for want of room. A request for a VI that already waits sets a bit that is
already set, and a request for the VI whose teardown is busy is dropped.
``kh_prio_enc2`` picks a waiting VI round-robin. The teardown starts when no
teardown is busy and no ``TD_START`` is on the bus, with ``ecc`` set in the
pulse and in ``TD_STATUS``. On an idle block the pulse comes in the fourth
cycle after the report. A start of either kind clears the VI's request, and a
``TD_START`` for a VI whose request waits carries ``ecc`` set.

``kh_host_if`` refuses ``TD_START`` while a teardown is busy, but it cannot see
an ECC teardown that starts in the cycle its accepted ``TD_START`` travels to
the bus. Such a ``TD_START`` finds the block busy. It is held in a one-entry
register and starts, with ``ecc`` clear unless a request of its VI waits, in
the cycle the busy teardown ends. Only one can be held, because
``kh_host_if`` accepts no further ``TD_START`` until it has seen busy for the
VI of its own.

Teardown
--------

A write of the teardown line with the strobe of byte 0 set starts a
teardown. The ``o_teardown`` pulse and ``o_td_state.busy`` rise in the next
cycle, with the VI from ``wdata[7:0]``. From the cycle after the pulse,
``kh_err`` counts consecutive cycles in which every bit of ``i_td_busy`` is
low. After 4 such cycles busy falls and done is set. Units raise their bit
within 2 cycles of the pulse, so a unit that still holds state of the VI is
always seen. A ``TD_START`` while busy is held as described under teardown requests.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
   * - ``TD_STATUS``
     - 0 busy, 1 done, 2 started by an uncorrectable error, 15:8 VI of the
       last teardown

Verification
------------

``dv/tests/unit/err`` drives the register bus, the event pulses, eight log
sources, seven ECC reports and ten busy bits from Python and checks against a
model written from the specification.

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
   * - ``test_ecc_log``
     - record fields, one record and two lost for a count of 3, a second
       report lost while the first waits, 200 cycles of reports against eight
       busy unit sources with every record or loss accounted for and each
       source's records in report order
   * - ``test_ecc_teardown``
     - pulse in the fourth cycle, duplicates in one cycle, while waiting and
       while busy give one teardown, five VIs waiting behind a ``TD_START``
       each torn down once, a ``TD_START`` taking a waiting request and its
       ``ecc`` flag, a ``TD_START`` that meets a busy ECC teardown held and
       started after it, a request with a zero count
