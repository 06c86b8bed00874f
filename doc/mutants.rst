Mutation check
==============

We measure how well the unit tests find bugs by planting one-line faults in
the RTL. These are deliberate test bugs. Each is applied to a copy of
``rtl/`` in the build folder and run against its unit's tests, and the
product sources are never changed.

Method
------

- ``scripts/mutants.py draw`` picks lines once for each unit, with ``shuf``
  from a fixed random source, half of them in control logic (lines that touch
  valid, ready, state, counts, pointers or conditions) and half in data
  logic. Declarations, comments and assertion blocks are never drawn.
- The fault on a drawn line is the first applicable operator of a fixed list
  taken in a fixed rotation: ``==`` and ``!=`` swapped, ``&&`` and ``||``
  swapped, ``<`` to ``>=``, ``>`` to ``<=``, ``+ 1`` and ``- 1`` swapped,
  ``1'b1`` and ``1'b0`` swapped, a ``!`` or ``~`` removed, ``'1`` and ``'0``
  swapped.
- A drawn mutant must pass Verilator lint before it enters the table, so
  every row builds.
- The table was committed before any run. A row leaves it only when its line
  is gone from the source, and later draws only add rows. A row runs in CI
  once its unit's own tests pass (column ``in_ci``).
- ``make mutants`` runs every enabled row in parallel. A row is killed when
  its test fails, including a failure on the testbench's cycle watchdog. A
  wall-clock time-out or a build error is never counted as a kill, and makes
  the run fail.

The table has 30 rows over the eleven units, 15 in control logic and 15 in
data logic.

Results
-------

Results are printed by ``make mutants``. The last full run is recorded in the
README with the date of the tree it ran on.

Survivors
---------

Three rows survive their tests, one more than the two that may be waived.
Rows 1 and 19 are waived with the reasons below. Row 31 is a known issue. A
SymbiYosys miter of row 31 against the original module (abc pdr) was tried
and failed at its first step on datapath registers without reset, which take
different values in the two copies, so it proves nothing either way. No eqy
or mcy run was made.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Change
     - Reason it is not seen at the ports
   * - 1
     - kh_host_if
     - ``enable_r[ctx_vi[$clog2(NUM_VI)-1:0]]`` becomes
       ``ctx_vi[$clog2(NUM_VI)+1:0]``
     - A context line reaches this write only for a VI below ``NUM_VI``, so the
       two extra index bits are always zero and the write goes to the same
       flop.
   * - 19
     - kh_mbx
     - the reset value of ``slot_accept_r`` becomes all ones
     - Every buffer slot clears its accept bit when a head flit is written
       into it, before the bit is read, so the reset value is never observed.
   * - 31
     - kh_rx
     - ``slot_match_r`` is set instead of cleared when a head flit takes a
       VC1 buffer slot
     - The chunk lookup overwrites the bit in the next cycle, and the bit is
       read only at the decision, which waits for the CRC verdict at least
       two cycles after the head.

Row 20 left the table because its line in ``kh_rx_vc1.sv`` was rewritten,
and row 31 was drawn for kh_rx in its place.
