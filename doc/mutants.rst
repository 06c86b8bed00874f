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
- ``make mutants`` runs the enabled rows in parallel, one per core, or
  ``JOBS`` at a time (``make mutants JOBS=3``). A row is killed when its test
  fails, including a failure on the testbench's cycle watchdog. A row gets
  20 minutes of wall-clock time, since up to eight rows share the machine
  and a kh_rel row builds four testbenches. A wall-clock time-out, a build
  error or a line that is gone is never counted as a kill, and makes the run
  fail.
- A row that survives its test makes the run fail unless it is listed in
  ``dv/mutants/survivors.tsv``, either as proved equivalent, with the proof
  file that ``make formal`` runs, or as waived, with its reason. At most two
  rows may be waived. The run also fails when the list names a row that is
  not in the table, or a listed row is killed, so the list and the
  Survivors table below stay true.

The table has 30 rows over the eleven units, 15 in control logic and 15 in
data logic.

Results
-------

Results are printed by ``make mutants``. The README gives the result of the
last full run in its table of checks under Measured results, from the
``.ci/run`` that passed on a clean clone of the final RTL.

Survivors
---------

One row survives its test. It is proved equivalent to the original by eqy, so
no waiver is used. The survivor list holds this row alone.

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

``make formal`` runs the proof from ``dv/formal/host_if_mutant1.eqy``. It
compares ``kh_host_if`` with the row applied against the original at the small
build's parameters (``NUM_VI`` 32), with the submodules, which the row does
not touch, as black boxes. The result is PASS. The row is run at the small
build by its unit test as well. At the large build (``NUM_VI`` 256) the
mutated line does not elaborate in slang, because its index range reaches past
the eight bits of ``ctx_vi``, so no proof is made there.

Rows that left the table
------------------------

.. list-table::
   :header-rows: 1

   * - Row
     - Why
     - Replaced by
   * - 20
     - its line in ``kh_rx_vc1.sv`` was rewritten
     - 31
   * - 17, 18, 19
     - their lines in ``kh_mbx.sv`` were rewritten when the ring pointers
       moved into RAM and the unit was split
     - 32, 33, 34
   * - 21, 31
     - their lines in ``kh_rx_vc1.sv`` were rewritten when the two receive
       intakes were merged
     - 35, 36
   * - 28
     - its line in ``kh_tx_msg.sv`` was rewritten when the scheduler was split
     - 37
   * - 11
     - its line in ``kh_fmt_rx_vc.sv`` was rewritten when the length check
       took a result variable
     - 38
   * - 36
     - its line in ``kh_rx_rtab.sv`` was rewritten when the open got its
       register stage
     - 39

Rows 7, 8, 22, 29 and 30 kept their text when their lines moved into
``kh_pkt_engine.sv``, ``kh_rx_intake.sv`` and ``kh_tx_plan.sv``, and their file
column follows them. The kh_rx unit test ``open_meets_teardown`` was added for
row 36, which survived its first run.
