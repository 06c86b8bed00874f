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

All figures are before placement, after ``repair_design``, at the slow corner
(``WC``) for setup and at both corners for hold, with ideal clocks and no wire
load. Both builds were synthesized whole by ``make synth`` from the same
tree, which is this release without the two fixes at the end of this
section.

.. list-table:: Full-chip synthesis (``make synth``)
   :header-rows: 1

   * - Figure
     - Small build
     - Large build
   * - cells
     - 995,371
     - 1,176,625
   * - flops
     - 156,915
     - 155,816
   * - area (um2)
     - 162,346
     - 262,641
   * - macros
     - fakeregfile 128x64: 40, 64x64: 58, 32x46: 24
     - fakeregfile 128x64: 340, fakeregfile 32x46: 20, fakeregfile 64x64: 54
   * - setup WNS (ps)
     - -389.3
     - -271.0
   * - setup TNS (ps)
     - -35,050
     - -8,091
   * - failing endpoints
     - 114
     - 127
   * - setup WNS as mapped (ps)
     - -389.3
     - -783.9
   * - hold WNS, WC / BC (ps)
     - 47.8 / -2.0
     - 47.8 / -2.0
   * - Yosys and ABC wall time
     - 56 min
     - 1 h 41 min

The flops per unit come from the summary of ``synth_timing.tcl`` in this
release, run again on the two ``make synth`` netlists.

.. list-table:: Cells and flops per unit (``make synth``)
   :header-rows: 1

   * - Unit
     - Small cells
     - Small flops
     - Large cells
     - Large flops
   * - top level
     - 2,948
     - 2
     - 2,948
     - 2
   * - kh_axi_m
     - 14,393
     - 2,637
     - 14,425
     - 2,637
   * - kh_cq
     - 81,855
     - 13,568
     - 49,448
     - 5,666
   * - kh_err
     - 26,371
     - 4,346
     - 32,655
     - 4,702
   * - kh_fmt
     - 56,047
     - 6,619
     - 56,021
     - 6,613
   * - kh_host_if
     - 38,802
     - 7,587
     - 44,260
     - 8,045
   * - kh_mbx
     - 155,184
     - 20,804
     - 124,895
     - 13,381
   * - kh_net
     - 35,209
     - 6,995
     - 37,198
     - 7,411
   * - kh_pkt
     - 143,973
     - 23,857
     - 119,644
     - 10,671
   * - kh_rel
     - 138,839
     - 22,392
     - 212,845
     - 27,757
   * - kh_rx
     - 102,620
     - 16,716
     - 156,137
     - 23,714
   * - kh_tx
     - 199,130
     - 31,392
     - 326,149
     - 45,217

Failing paths
~~~~~~~~~~~~~

In the small build all 114 failing endpoints sit at the end of one path that
crosses four units. It starts at a kh_tx_src flop, passes kh_fmt's transmit
handshake, kh_rel's launch count and issue select (the ready of the final
count), and then kh_tx_sched's housekeeping pick, and ends at kh_tx's
READ_ERR count (``err_left_r``) and the read data register of the served-job
reply RAM. The 20 worst endpoints are:

.. list-table:: Small build, 20 worst endpoints
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
   * - ``u_tx.u_src`` flop
     - ``u_tx.err_left_r`` bits 4, 2, 7, 1, 5, 6, 3
     - -389.3, -382.8, -381.8, -373.5, -369.3, -369.3, -366.1
   * - ``u_tx.u_src`` flop
     - ``u_tx.u_msg/u_job.u_reply/u_ram.o_rd_data`` bits 45 to 57
     - -348.9 each

The run before the kh_tx and kh_rel changes of this release met the clock
with 180.1 ps of slack in the small build, so the path grew with the
scheduler split and the issue boost.

In the large build the 127 failing endpoints start at the same kh_tx_src
flop. 79 are in kh_tx, on the same path as in the small build (worst -271.0
ps at ``err_left_r``), and also end at the work pick register and the read
enable of the message table's tiles, which follow the same pick. 48 are in
kh_rel (worst -118.3 ps). They leave kh_fmt's transmit handshake for kh_rel's
allocation and end at the write data of the static tracking RAM tiles. The
20 worst endpoints are:

.. list-table:: Large build, 20 worst endpoints (all from one ``u_tx.u_src`` flop)
   :header-rows: 1

   * - End
     - Slack (ps)
   * - ``u_tx.err_left_r`` bits 4, 2, 7, 1, 5, 6, 3, 0
     - -271.0, -264.5, -263.7, -255.3, -251.0, -251.0, -247.9, -164.9
   * - ``u_tx.u_msg/u_sched/u_work_pick/o_index`` bits 0 to 3
     - -140.5, -140.5, -140.5, -138.8
   * - read enable of message table tiles 0 to 5
     - -125.0 each
   * - ``u_tx.u_msg/u_sched/u_work_pick/first_r[41]``
     - -119.7
   * - ``u_rel/u_pipe/u_store/u_static_ram`` tile write data bit 14
     - -118.3

The kh_tx part is cut by the final-count change below. The kh_rel part,
from kh_tx_src through kh_fmt into the allocation write, is not fixed yet.

The worst hold path at the fast corner runs from a kh_rel flop into the write
data pin of a fakeregfile macro, whose hold time is 50 ps. With ideal clocks
no hold is fixed yet, and the flow repairs hold after clock tree synthesis.

Netlist check
~~~~~~~~~~~~~

The large build's netlist check passed (155,816 flops, no latch, no
constant-driven or self-held flop). The small build's found no latch and no
self-held flop, and
one flop fed by a tie cell: bit 2 of the corrected count in kh_pkt's ECC
report, which sums three reads and so never reaches 4. kh_pkt now holds each
count in a two-bit register. ``constant_flops.sh`` lists six bits in the
small build and two in the large one, the entry and read-tag bits of
kh_tx_plan's stage register above their widths. The RTL sets them to zero before the register so that Yosys
removes them, and no flop is left for them.

Fixes after the runs
~~~~~~~~~~~~~~~~~~~~

Two changes came after these runs and were checked by the unit and
top-level tests, but not by another whole-chip synthesis:

- ``kh_tx_sched`` loads a new final count only into an empty register, so
  kh_rel's ready reaches nothing but that register's valid bit. This cuts
  the failing small-build path above.
- kh_pkt's ECC report counts are two-bit registers.

Units alone at the large build
------------------------------

Each unit was also synthesized alone at the large build, from the same
configuration and constraints (``KH_UNIT``, ``KH_BUILD=large``), to find its
failing paths before the whole chip finished. Every port of a unit then
carries the 500 ps input or output delay, which is harsher than inside the
block for a port fed from a register, such as the teardown pulse from kh_err.
The setup figures are after ``repair_design``, except for kh_tx, which was
timed as mapped. The runs were made on the RTL of this release, except that
kh_tx was timed before the last kh_rel change, which does not touch it.

.. list-table:: Units alone, large build
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Setup WNS (ps)
     - Wall time
   * - kh_tx
     - 330,073
     - 45,217
     - 53,904
     - 255.1
     - 35 min
   * - kh_rel
     - 214,040
     - 27,757
     - 55,874
     - 136.3
     - 15 min
   * - kh_rx
     - 155,600
     - 23,714
     - 25,372
     - 428.0
     - 20 min
   * - kh_mbx
     - 127,316
     - 13,381
     - 37,067
     - 216.5
     - 17 min
   * - kh_pkt
     - 120,769
     - 10,671
     - 41,631
     - 504.3
     - 9 min
   * - kh_fmt
     - 57,921
     - 6,615
     - 12,692
     - 864.8
     - 6 min
   * - kh_cq
     - 49,678
     - 5,666
     - 10,579
     - 279.0
     - 12 min
   * - kh_host_if
     - 44,241
     - 8,045
     - 9,654
     - 569.2
     - 3 min
   * - kh_net
     - 37,237
     - 7,411
     - 9,767
     - 499.7
     - 3 min
   * - kh_err
     - 32,669
     - 4,702
     - 4,307
     - 635.0
     - 3 min
   * - kh_axi_m
     - 14,221
     - 2,637
     - 2,031
     - 1,147.8
     - 1 min

Five units failed at first and were fixed in the RTL:

- kh_pkt took about 50 minutes in ABC inside the whole chip, because its
  1,024 channel states had eleven indexed writers in one flat block. The
  states now sit in ``kh_pkt_state`` with one write decode per writer, and
  the unit maps in 9 minutes. As mapped, its payload RAM read address drives
  64 tile pins from one gate and reads -285.6 ps. ``repair_design`` sizes
  that driver.
- kh_tx was still in ABC after more than half an hour. The entry state,
  counts and scheduler picks of ``kh_tx_msg`` moved into ``kh_tx_ent``,
  ``kh_tx_count`` and ``kh_tx_sched``, with one read per picked entry. ABC
  still spends 18 of its 28 minutes on ``kh_tx_count``.
- kh_rx failed at -151.8 ps from the teardown input into the write engine.
  The teardown is now compared with each VC1 slot's copy of its VI (+18.7
  ps), and the VC1 decision reads a per-slot ``ENABLE`` copy kept a cycle
  ahead (+428.0 ps).
- kh_mbx failed at -215.8 ps, from the 256-way ``ENABLE`` and written
  selects of the context merge into the pointer zeroing. Those bits are now
  registered in the read cycle, the pending count that feeds ``o_rx_ready``
  is a register, and the dedup read address selects on an offered head
  flit. As mapped, that address still drives the 64 way macros from one net
  (-239.7 ps), which ``repair_design`` sizes.
- kh_rel failed at -510.6 ps after its issue boost was added, from the
  rescue candidate through the live lookup and the boost into the stage-1
  lookups. The pop offered to issue, its rescue flag and its live bit now
  come from flops (+136.3 ps). Its worst path runs from the cancel input
  through the issue select and an index net of 65 loads into the stage-1
  live lookup.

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

- Either build again after the two fixes above, so the chip-level timing of
  this release is not shown closed.
- ``make pnr``.
