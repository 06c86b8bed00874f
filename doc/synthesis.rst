Synthesis and timing
====================

We synthesize ``kh_nic`` with the OpenROAD flow on the ASAP7 PDK and time the
netlist at the slow corner against one 400 MHz clock. The flow reads the RTL
through ``read_slang`` from the same file lists as simulation
(``rtl/kh_nic_large.f`` or ``rtl/kh_nic_small.f``) with ``SYNTHESIS`` defined,
so every RAM over 4,096 bits is tiled onto ASAP7 macros by its wrapper. The configuration is ``syn/config.mk`` and the
constraints are ``syn/constraint.sdc``.

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make synth``
     - Synthesis of the large build, timing and netlist checks in
       ``build/syn/large``
   * - ``make synth SYN_BUILD=small``
     - The same for the small build, in ``build/syn/small``
   * - ``make pnr``
     - The stock flow through routing and the final report, unit by unit at
       the small build's sizes, in ``build/syn/pnr/<unit>`` (``PNR_UNITS``
       and ``PNR_BUILD`` select the units and the build)
   * - ``syn/scripts/constant_flops.sh large``
     - The register bits that Yosys ties to a constant

``make synth`` writes three reports into the build folder:

- ``synth_timing.txt`` holds the cell count, area, macros, setup WNS and TNS,
  the figures per unit and the 20 worst endpoints (start, end, slack).
- ``synth_paths.txt`` holds the full detail of those 20 paths, and
  ``synth_hold.txt`` the worst hold paths.
- ``netlist_check.txt`` lists latches, flops fed by a tie cell or by nothing,
  and flops that only hold their own output. The target fails if any is
  found.

A single unit is synthesized from the same configuration and constraints by
naming it, for example ``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=syn/config.mk WORK_HOME=build/syn/units_large/rel KH_BUILD=large
KH_UNIT=rel synth``. The unit then gets the build's parameters wherever it has
parameters of the same name, and its own defaults (the large sizes) otherwise.
The two scripts of ``make synth`` run on it through the flow's ``run`` target
with ``KH_REPORT_DIR`` set.

The flow itself needs ``FLOW_HOME`` from the environment, and the targets stop
when it is not set. They set
``TMPDIR=/tmp`` because ABC hangs on a long temporary path.

Settings
--------

- Yosys runs with ``SYNTH_ARGS = -noabc`` and an empty ``ADDER_MAP_FILE``, and
  the flow maps the logic with its own ABC script afterwards.
- ``CORNERS = WC BC``. Synthesis and the reported setup figures use the slow
  corner (``WC``), and hold is checked at both.
- The flow refuses an inferred memory over 4,096 bits. Two FIFOs are inferred
  as memories just above that size (``u_host_if.u_r_fifo``, 8 x 523, and
  ``u_pkt.u_engine.u_send.u_data``, 4 x 1,025). We raise
  ``SYNTH_MEMORY_MAX_BITS`` to 16,384 so that they map to flops as written.
  Every RAM array above 4,096 bits is already on macros through the wrappers.
- Synthesis is hierarchical (``SYNTH_HIERARCHICAL = 1``,
  ``SYNTH_MINIMUM_KEEP_SIZE = 2000``), so ABC maps one module at a time.
  Flat synthesis of the whole block did not finish. Note that constants are
  not propagated across a kept module boundary, so a field that is constant
  in one build must be cut in the RTL of the module that registers it.
- The macros that the wrappers place are listed in ``ADDITIONAL_LEFS`` and
  ``ADDITIONAL_LIBS``, and the flow treats them as black boxes in synthesis.
  A wrapper that picks another size makes synthesis stop on an unknown module.

Constraints
-----------

There is one clock and no timing exception in the constraints.
``synth_timing.tcl`` leaves out paths from ``i_rst_n``, because before
placement the reset is one unbuffered net with a load on every flop. Its
paths are timed after placement by ``make pnr``.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value (ps)
     - Reason
   * - ``i_clk`` period
     - 2,500
     - 400 MHz
   * - input delay, max
     - 500
     - partner clock-to-output and wire, a fifth of the period
   * - input delay, min
     - 50
     - partner fastest clock-to-output
   * - output delay, max
     - 500
     - partner setup and wire
   * - output delay, min
     - -20
     - partner hold time

The synchronous reset ``i_rst_n`` is timed as an ordinary input.

Because ``VERILOG_FILES`` holds only the package, the flow does not notice an
RTL change, so ``make synth`` starts with the flow's ``clean_synth``.

Netlist checks
--------------

``check_netlist.tcl`` fails ``make synth`` on any latch cell, on any flop whose
``D`` is driven by a tie cell or by nothing, and on any flop that only feeds
its own ``QN`` back through an inverter.

The flow drops initial values without a warning, and Yosys replaces a
register that never changes by a constant, so such a register leaves no flop
behind to check. ``constant_flops.sh`` therefore reads the RTL as synthesis
does, runs only the Yosys flop optimization and lists every register bit that
it ties to a constant or finds holding its own value. These bits are reviewed
by hand.

Results
-------

All figures are pre-placement, at the slow corner (``WC``) for setup and at
both corners for hold, with ideal clocks and no wire load.

.. list-table:: Full-chip synthesis (``make synth``)
   :header-rows: 1

   * - Figure
     - Small build, per-VI state in flops
     - Small build, per-VI state in RAM
   * - cells
     - 843,049
     - 1,000,283
   * - flops
     - 132,986
     - 160,744
   * - area (um2)
     - 141,249
     - 162,989
   * - macros (fakeregfile 128x64, 64x64, 32x46)
     - 38, 58, 23
     - 36, 58, 24
   * - setup WNS (ps)
     - -594.9
     - -125.6
   * - setup TNS (ps)
     - -2,447,626
     - -89,022
   * - failing endpoints
     - 11,151
     - 1,599
   * - hold WNS (ps)
     - -2.3
     - -2.3

The first column is the tree before the per-VI state moved into RAM, the
second the tree after it, before the kh_rel SECDED work and the two fixes
below. In the small build most per-VI RAMs hold 4,096 bits or fewer, so the
wrappers keep them as flops, and the ECC logic adds to that. This is why the
small build grew. The large build moves them onto macros.

In the second run every failing endpoint is in kh_rx. All 20 worst paths
start at the VC1 intake (``u_rx/u_vc1/u_intake``), pass the read table
lookup, the READ_RESP decision and the write issue in ``u_rx/u_wr``, and end
at the read chunk bitmap (``u_rx/u_rtab/bitmap_r``), the worst at -125.6 ps.
We fixed it in two steps and checked each with a synthesis of kh_rx alone at
the small build's sizes, from the same configuration and constraints
(``KH_UNIT=rx``, ``KH_BUILD=small``):

.. list-table:: kh_rx alone, small build
   :header-rows: 1

   * - RTL
     - Setup WNS (ps)
     - Setup TNS (ps)
     - Failing endpoints
   * - finished writes update the bitmap and count a cycle later
     - -56.1
     - -11,065
     - 427
   * - the READ_RESP decision reads a per-slot live bit instead of the tag
       lookup
     - 21.2
     - 0
     - 0

The first step took the bitmap off the path, which then ended at the write
issue entries of ``u_wr``. The second takes the read table lookup off it. The
new worst path of kh_rx starts at the teardown input and has 21 ps of slack,
which placement can still take.

The worst hold path, -2.3 ps at the fast corner, runs from a kh_rel flop
straight into the write data pin of a fakeregfile macro, whose hold time is
50 ps. With ideal clocks no hold is fixed yet, and the flow repairs hold
after clock tree synthesis.

The netlist check of the second run found no latch and no self-held flop,
and 8 flops fed by a tie cell, all in kh_tx: report bits of ``o_ecc`` above
the entry index width, and bits of the scheduler stage register
``u_plan/s1_r`` that carry the entry and chunk index above their widths in
the small build. They come from constants that hierarchical synthesis does
not carry across module ports. Both are now cut in the RTL (the report
holds only the index width, and the stage clears the unused bits before its
register). ``constant_flops.sh`` lists no constant register bit in either
build since the kh_rel log and resend records are built from the write-back
registers.

The large build's ``make synth`` did not finish. After 2 hours 25 minutes it
was still in ABC, mapping ``kh_tx_msg``, having spent about 50 minutes on
``kh_pkt``, whose 1,024 channel states (3 bits each, in flops) have eleven
indexed writers. Neither build has been synthesized whole again after the
kh_rx and kh_tx fixes above.

Per-VI flops
------------

``make flops`` elaborates the large build with Yosys at 256 and at 128 VIs,
counts the flop bits outside the RAM wrappers by source folder, and doubles
the difference. Register arrays that Yosys keeps as memories count as flops.

.. list-table:: Per-VI flops, large build (``make flops``)
   :header-rows: 1

   * - Unit
     - Per-VI flops
     - What they are
   * - kh_pkt
     - 3,600
     - channel states (3 x 1,024), ``ENABLE``, PDID written-since-reset
   * - kh_cq
     - 794
     - ``ENABLE``, room and second-room bits
   * - kh_tx
     - 780
     - ``ENABLE``, doorbell pending, written-since-reset
   * - kh_rel
     - 528
     - count epoch and fresh bits
   * - kh_rx
     - 528
     - ``ENABLE``, written-since-reset
   * - kh_host_if
     - 518
     - ``ENABLE``, written-since-reset
   * - kh_mbx
     - 516
     - ``ENABLE``, written-since-reset
   * - common blocks
     - 308
     - registers of the two-stage VI pickers in kh_tx and kh_err
   * - kh_err
     - 256
     - ECC teardown requests
   * - total
     - 7,828
     - budget 8,192

Counters and indexes whose width grows with the VI count add a few bits to
some units, which is why several figures sit a little above a multiple of
256.

Not run
-------

- The large build to the end of ``make synth``, and either build again after
  the kh_rx and kh_tx fixes.
- ``make pnr``.
