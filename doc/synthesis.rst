Synthesis and timing
====================

We synthesize ``kh_nic`` with the OpenROAD flow on the ASAP7 PDK and time the
netlist at the slow corner against one 400 MHz clock. The flow reads the RTL
through ``read_slang`` from the same file lists as simulation
(``rtl/kh_nic_large.f``, ``rtl/kh_nic_small.f`` or the reduced layout set
``rtl/kh_nic_layout.f``) with ``SYNTHESIS`` defined, so every RAM over 2,048
bits is tiled onto ASAP7 fakeregfile macros by its wrapper. The configuration is
``syn/config.mk`` and the constraints are ``syn/constraint.sdc``. Both builds
are far past the specification's limit of 40,000 cells for laying out a
block whole, so ``make pnr`` lays out the units one at a time at the layout
set.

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
   * - ``make synth SYN_BUILD=layout``
     - The same at the layout set, in ``build/syn/layout``. Its netlist is
       the one that the netlist simulations run
   * - ``make pnr``
     - The stock flow through routing and the final report, unit by unit at
       the layout set, in ``build/syn/pnr/<unit>``, each run checked by
       ``check_pnr.py`` (``PNR_UNITS``, ``PNR_BUILD`` and ``PNR_CORES``
       select the units, the build and the flow's thread count)
   * - ``make netlist_test``
     - One two-NIC cocotb test on the layout netlist in Icarus
   * - ``make netlist_reset``
     - The layout netlist started from X in Icarus, with every control
       output checked after reset
   * - ``syn/scripts/constant_flops.sh large``
     - The register bits that Yosys ties to a constant
   * - ``syn/scripts/flop_groups.py <netlist>``
     - Flops of a synthesized netlist grouped by register, largest first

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
- The flow refuses an inferred memory over 4,096 bits. The per-VI ring
  pointers of kh_cq and kh_mbx (up to 256 x 43 in the large build) and three
  FIFOs (``u_host_if.u_r_fifo``, 8 x 523, ``u_pkt.u_engine.u_send.u_data``,
  4 x 1,025, and ``u_mbx.u_wr.u_beats``, 16 x 512) are inferred as memories
  over that size. We raise ``SYNTH_MEMORY_MAX_BITS`` to 16,384 so that they
  map to flops as written. Every RAM array of the wrappers is already on
  macros.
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

There is one clock and no timing exception, neither in the constraints nor
in ``synth_timing.tcl``.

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

The synchronous reset ``i_rst_n`` is timed as an ordinary input. Every
input except ``i_clk`` gets both a minimum and a maximum input delay, and
every output both output delays.

We keep the reset port's load small. ``i_rst_n`` drives only these:

- the reset stage ``u_rst`` of kh_nic, one flop per unit, which clears as
  the port falls and is released on a clock edge (recovery and removal at
  the clear pin, setup and hold at D),
- the RX capture flop of kh_net, which leaves reset with the port so that a
  flit in the first cycle after reset is kept,
- the AND gates that hold the valid and ready outputs low, which are short
  port-to-port paths.

Each stage flop drives the reset tree of one unit, so no reset net spans the
block. ``repair_design`` buffers nothing before placement, so
``synth_timing.tcl`` times each tree as one unbuffered net from its stage
flop, and the summary also gives setup with the paths from the stage flops
left out. ``make pnr`` of a unit times its buffered tree from the unit's
``i_rst_n`` port with the usual 500 ps input delay, which stands for the
stage flop's clock-to-output and wire. ``check_netlist.tcl`` fails when the
synthesized kh_nic does not hold one stage flop per unit.

The port delays are taken from the clock at one of the block's own flops
(``-reference_pin``, the first edge-triggered register clock pin), because
the host, memory and fabric partners hang on the same clock tree. Before
clock tree synthesis that pin sees the ideal clock, so synthesis timing is
unchanged. After it, the port delays follow the tree's insertion delay at
each corner. With the delays taken from the ideal clock edge instead, the
flow of ``make pnr`` on kh_axi_m found every input bit failing hold by up to
125 ps after clock tree synthesis and stopped at its hold buffer limit after
3,649 buffers.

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

Both builds of this release meet the clock before placement. The figures
come from ``make synth`` and ``make synth SYN_BUILD=small`` on the final RTL,
each run in a worktree of its own on a machine shared with one layout.

.. list-table:: ``make synth`` of the final RTL
   :header-rows: 1

   * - Figure
     - Small build
     - Large build
   * - cells
     - 1,051,702
     - 1,406,064
   * - flops
     - 162,458
     - 187,679
   * - area
     - 183,274 um2
     - 312,987 um2
   * - macros (fakeregfile 128x64, 64x64, 32x46)
     - 194 (74, 59, 61)
     - 495 (408, 54, 33)
   * - setup WNS / TNS, slow corner, after ``repair_design``
     - +119.7 ps / 0
     - +97.8 ps / 0
   * - setup WNS as mapped
     - +119.7 ps
     - -192.3 ps
   * - setup WNS without the paths from the reset stage flops
     - +119.7 ps
     - +127.3 ps
   * - ``i_rst_n`` to the stage flops (recovery)
     - +2,007.2 ps
     - +2,007.2 ps
   * - hold WNS, slow / fast corner, ideal clocks
     - +21.8 / -2.0 ps
     - +21.8 / -2.0 ps
   * - data endpoints within 50 ps of failing
     - none
     - none
   * - Yosys and ABC
     - 15 min, 2.2 GB peak
     - 28 min, 3.5 GB peak

.. list-table:: Cells and flops per unit (``make synth`` of the final RTL)
   :header-rows: 1

   * - Unit
     - Cells, small
     - Flops, small
     - Cells, large
     - Flops, large
   * - kh_nic glue
     - 3,586
     - 2
     - 3,586
     - 2
   * - kh_axi_m
     - 15,475
     - 2,637
     - 15,019
     - 2,637
   * - kh_cq
     - 70,065
     - 11,192
     - 49,988
     - 5,666
   * - kh_err
     - 26,620
     - 4,346
     - 32,823
     - 4,702
   * - kh_fmt
     - 63,122
     - 7,982
     - 62,967
     - 7,973
   * - kh_host_if
     - 39,455
     - 7,633
     - 44,777
     - 8,091
   * - kh_mbx
     - 185,903
     - 26,148
     - 172,418
     - 21,596
   * - kh_net
     - 48,576
     - 9,118
     - 50,220
     - 9,534
   * - kh_pkt
     - 91,485
     - 13,411
     - 147,586
     - 13,966
   * - kh_rel
     - 144,119
     - 22,850
     - 238,939
     - 30,430
   * - kh_rst_stage
     - 11
     - 11
     - 11
     - 11
   * - kh_rx
     - 103,917
     - 16,872
     - 158,664
     - 23,874
   * - kh_tx
     - 259,368
     - 40,256
     - 429,066
     - 59,197

In ``make synth`` the small build's 20 worst endpoints share one path, from
kh_mbx_pend's valid register into kh_mbx_ptr's published-tail array, whose 32
entries are below the RAM threshold and sit in flops. In the large build the
four worst start at kh_fmt's reset stage flop. ``o_tx_room`` of kh_fmt is
gated with the unit's reset, so that flop starts a data path through the ring
room into kh_fmt's ring reservation registers. The next paths are kh_rel's
stage RAM read into the backoff deadline (+127.3 ps).

The fast-corner hold figure is a flop into the write data pin of a
fakeregfile macro before clock tree synthesis, with ideal clocks. Hold is
repaired and signed off in layout.

The netlist check of ``make synth`` passed on both builds with the 11 stage
flops, no latch and no constant-driven or self-held flop.
``constant_flops.sh`` lists the upper bits of three fields that are sized for
the large build, which the small build's sizes never set (kh_tx_plan's read
tag and entry, and the path of kh_rel's launch write register), and two
read-tag bits in the large build. No flop is left for them.

Two RTL choices keep the path from kh_fmt's transmit turn and ring room
through kh_tx_src's resend and launch choice out of kh_rx_rtab's chunk-end
add, SECDED encoder and read table RAM in one cycle. That path also starts at
kh_fmt's reset stage flop through the reset gate of ``o_tx_room``.

- kh_rx_rtab applies a chunk open one cycle after it arrives (unit notes of
  kh_rx, Read table).
- kh_tx_launch decodes the queue head and the staged resend each in full and
  selects only the results.

Arrays over 2,048 bits sit on fakeregfile tiles through ``kh_ram_1r1w``,
because from that size two 32x46 tiles take about a third of the area of the
same bits in flops.

The timing script keeps the plain ``repair_design``. With
``-pre_placement -buffer_gain 4.0`` it buffers the reset nets, but the
buffers add delay on paths that have no wires yet and make setup worse.

Layout
------

``make pnr`` runs the stock flow (floorplan, placement, clock tree, global
and detailed routing, final report) on one unit at a time at the layout set
of ``rtl/kh_nic_layout.f``, from the same configuration and constraints as
synthesis. A unit gets the layout parameters wherever it has parameters of
the same name. A unit that is still over about 60,000 cells at that size is
laid out as its largest submodules instead, named in ``PNR_UNITS`` without
the ``kh_`` prefix (``fmt_tx`` for ``kh_fmt_tx``), because detailed routing
in ``make pnr`` needs about 21 GB at 56,000 cells and grows faster than the
cell count.
kh_mbx_pend has no submodule to split, so it is laid out with ``NUM_PEND`` of
16 instead of the 32 of both builds (29,172 cells after floorplan against
about 66,000), which removes one level from its 32-entry selects and
compares.

.. list-table:: Layout parameter set
   :header-rows: 1

   * - Parameter
     - Layout
     - Small
     - Large
   * - ``NUM_VI``
     - 16
     - 32
     - 256
   * - ``NUM_TRACK``
     - 32
     - 128
     - 1,024
   * - ``NUM_PATH``
     - 2
     - 4
     - 16
   * - ``NUM_DEDUP``
     - 64
     - 512
     - 4,096
   * - ``NUM_MSG``
     - 8
     - 32
     - 128
   * - ``NUM_RCHUNK``
     - 4
     - 16
     - 64
   * - ``NUM_SERVED``
     - 8
     - 16
     - 64

``NUM_VI`` cannot go below 16, because kh_tx_db picks a VI with
``kh_prio_enc2`` in groups of 16, and kh_tx_sched's pickers need
``NUM_MSG + NUM_SERVED`` to be a multiple of 16 as well. slang elaborates
``kh_nic`` and each of the eleven units alone with this set and no error.
``NUM_DEDUP`` of 8 and ``NUM_RCHUNK`` of 2 also elaborate, but no test has
run at those sizes, and the netlist test below passes on the RTL at 64 and 4.

The settings that only layout uses are:

- ``NUM_CORES`` comes from ``PNR_CORES`` (4 by default).
- A unit alone has several 512-bit buses on its ports, more pins than one
  layer pair holds along the edge of a die sized by its cells (in ``make pnr``
  kh_axi_m has 4,011 pins against 2,988 places on M4 and M5). Pins go on M4
  and M6 across and M5 and M7 up and down.
- Hold is repaired after clock tree synthesis and after global routing with
  a 20 ps margin (``HOLD_SLACK_MARGIN``), because detailed routing's
  parasitics take some picoseconds off the fast corner. kh_cq and kh_rx_wr
  get 35 ps (see Layout results).
- kh_fmt_tx's die is drawn at 30% utilization instead of 40%, because its
  pins overflow M4 and M6 along the die edge in global routing at 40%.
- ``pnr_corners.tcl`` runs after the flow's final report
  (``POST_FINAL_REPORT_TCL``) and writes ``6_corners.rpt`` with the clock
  period, whether every net is routed, and the worst slack and TNS for setup
  and hold at each corner.

``syn/scripts/check_pnr.py`` reads one run and fails on an unrouted net, on
any router DRC violation left after the last detailed-routing iteration, on
negative setup or hold slack at ``WC`` or ``BC``, on a clock period other
than 2,500 ps, and on any report or report line that it cannot find.
``make pnr`` calls it after each unit and fails at the end if any unit
failed. It also prints the cell count and area from the final report, the
summed run time of the flow steps and the largest peak memory of any step.

Layout results
~~~~~~~~~~~~~~

Every unit below was laid out from RTL whose logic in that unit is the same
as the final tree's. kh_mbx_dedup ran on an earlier tree of this release, and
the only later changes to the files it read are package constants and types
that it does not use. Most ran with ``PNR_CORES`` of 4 or 5 while other
layouts or simulations shared the machine, so the run times say little about
the flow. Cells and area are the final standard-cell figures, after clock
tree, buffering and hold repair. Peak memory is the largest of any flow step,
which is detailed routing. Every net is routed and the router left no DRC
violation in any unit.

.. list-table:: ``make pnr`` of the final RTL at the layout set
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Setup WNS, WC / BC (ps)
     - Hold WNS, WC / BC (ps)
     - DRC
     - Run time
     - Peak memory
     - Result
   * - kh_axi_m
     - 18,309
     - 2,349
     - +853.3 / +1,122.7
     - +76.0 / +35.0
     - 0
     - 15 min
     - 6.0 GB
     - pass
   * - kh_err
     - 27,185
     - 3,717
     - +265.0 / +1,137.9
     - +29.6 / +35.8
     - 0
     - 22 min
     - 8.5 GB
     - pass
   * - kh_host_if
     - 41,778
     - 5,958
     - +146.9 / +1,230.4
     - +41.4 / +20.4
     - 0
     - 27 min
     - 14.3 GB
     - pass
   * - kh_cq (35 ps hold margin)
     - 56,485
     - 7,580
     - +74.2 / +1,180.5
     - +54.0 / +7.7
     - 0
     - 96 min
     - 18.0 GB
     - pass
   * - kh_mbx_wr
     - 59,636
     - 8,304
     - +756.9 / +1,400.3
     - +68.6 / +51.4
     - 0
     - 37 min
     - 18.4 GB
     - pass
   * - kh_mbx_ptr
     - 16,402
     - 2,137
     - +441.8 / +1,187.2
     - +63.1 / +38.2
     - 0
     - 13 min
     - 5.9 GB
     - pass
   * - kh_mbx_dedup
     - 44,573
     - 6,152
     - +100.0 / +968.6
     - +83.8 / +44.3
     - 0
     - 70 min
     - 13.3 GB
     - pass
   * - kh_rel_wheel
     - 18,712
     - 2,490
     - +245.9 / +1,084.6
     - +29.3 / +39.5
     - 0
     - 33 min
     - 6.8 GB
     - pass
   * - kh_rel_issue
     - 27,788
     - 3,859
     - +110.6 / +867.2
     - +25.1 / +5.6
     - 0
     - 20 min
     - 9.3 GB
     - pass
   * - kh_rx_vc1
     - 17,967
     - 2,373
     - +734.5 / +1,212.8
     - +30.0 / +30.0
     - 0
     - 16 min
     - 6.1 GB
     - pass
   * - kh_rx_wr (35 ps hold margin)
     - 33,125
     - 4,260
     - +431.3 / +977.0
     - +71.1 / +27.2
     - 0
     - 61 min
     - 13.3 GB
     - pass
   * - kh_tx_rotate
     - 25,523
     - 3,080
     - +1,050.7 / +1,386.4
     - +68.2 / +32.6
     - 0
     - 55 min
     - 9.8 GB
     - pass
   * - kh_tx_db
     - 27,233
     - 3,740
     - +151.3 / +1,211.1
     - +34.7 / +31.1
     - 0
     - 17 min
     - 8.8 GB
     - pass
   * - kh_pkt_engine
     - 40,227
     - 5,232
     - +468.4 / +1,137.6
     - +77.5 / +42.9
     - 0
     - 28 min
     - 13.4 GB
     - pass
   * - kh_net
     - 56,122
     - 7,524
     - +540.5 / +1,232.3
     - +48.1 / +21.0
     - 0
     - 123 min
     - 20.9 GB
     - pass
   * - kh_pkt_cmd
     - 42,616
     - 5,936
     - +364.0 / +1,237.5
     - +102.1 / +45.8
     - 0
     - 86 min
     - 14.8 GB
     - pass
   * - kh_rel_store
     - 21,934
     - 2,935
     - +923.8 / +1,355.5
     - +70.9 / +23.0
     - 0
     - 58 min
     - 8.7 GB
     - pass
   * - kh_fmt_rx
     - 27,738
     - 4,052
     - +634.4 / +1,190.2
     - +60.5 / +29.3
     - 0
     - 83 min
     - 11.6 GB
     - pass
   * - kh_mbx_pend (16 pending messages)
     - 29,111
     - 3,645
     - +470.4 / +1,041.7
     - +89.0 / +39.3
     - 0
     - 114 min
     - 11.3 GB
     - pass
   * - kh_tx_plan
     - 55,917
     - 7,980
     - +680.3 / +1,210.1
     - +29.9 / +25.7
     - 0
     - 81 min
     - 18.1 GB
     - pass
   * - kh_tx_sched
     - 38,688
     - 5,295
     - +266.7 / +965.5
     - +72.0 / +38.9
     - 0
     - 55 min
     - 13.4 GB
     - pass
   * - kh_fmt_tx (30% utilization)
     - 47,402
     - 6,254
     - +237.8 / +895.3
     - +30.0 / +17.8
     - 0
     - 94 min
     - 20.9 GB
     - pass

kh_net, kh_pkt_cmd, kh_rel_store, kh_fmt_rx, kh_mbx_pend, kh_tx_plan,
kh_tx_sched, kh_fmt_tx, kh_cq, kh_tx_rotate and kh_rx_wr ran with
``PNR_CORES`` of 8 for detailed routing while the placement of other units,
and for some a test run, shared the machine, so their run times are long.
kh_net and kh_fmt_tx peak at 20.9 GB, the most of any unit, so detailed
routings run one at a time.

kh_cq and kh_rx_wr have write data pins of fakeregfile macros from which
detailed routing takes up to 23 ps of fast-corner hold slack, more than the
20 ps margin of hold repair, and the flow repairs nothing after detailed
routing. In ``make pnr`` with 20 ps both missed hold at the fast corner by a
few picoseconds, so ``syn/config.mk`` gives these two units 35 ps, and the
rows above are their runs with it.

In ``make pnr`` the 20 ps hold margin roughly doubles the cell count of
kh_rel_issue with hold buffers.

kh_tx_src is in ``PNR_UNITS`` but has no layout of the final RTL, and its
timing rests on ``make synth``. At the layout set it has 84,185 cells after
placement, against the 56,000 at which detailed routing already needs about
21 GB, so it cannot be routed on a machine of 24 GB. Two attempts stopped
before routing. The second was placed, with setup +62.5 ps at the slow
corner and hold +2.4 ps with ideal clocks after detailed placement. Its
clock tree and global routing were stopped unfinished, for lack of time.
Its largest submodule, kh_tx_rotate, is laid out alone and
passes (row above). The rest of kh_tx_src (its own logic of 22,274 cells
after the synthesis step of ``make pnr``, the retry FIFO, plan queue,
landing buffer wrapper, kh_tx_launch and kh_tx_resend) has no layout.

The logic of kh_rx, kh_tx, kh_tx_msg, kh_rel, kh_mbx, kh_pkt and kh_fmt
outside their laid-out submodules (among it kh_rx_rtab) has no layout
either, and its timing rests on ``make synth`` of the whole block.

The cell counts of the units at the layout set decide which go whole. They
come from ``make synth SYN_BUILD=layout`` of the final RTL:

.. list-table:: Units at the layout set
   :header-rows: 1

   * - Unit
     - Cells
     - Laid out as
   * - kh_mbx
     - 214,207
     - ``mbx_pend`` (16 pending messages), ``mbx_dedup``, ``mbx_ptr``,
       ``mbx_wr``
   * - kh_tx
     - 219,968
     - ``tx_plan`` and ``tx_sched`` (of kh_tx_msg), ``tx_src`` (not routed,
       see above) and ``tx_rotate`` (of kh_tx_src), ``tx_db``
   * - kh_rel
     - 103,784
     - ``rel_store``, ``rel_issue``, ``rel_wheel``
   * - kh_pkt
     - 129,472
     - ``pkt_cmd``, ``pkt_engine``
   * - kh_rx
     - 76,709
     - ``rx_wr``, ``rx_vc1``
   * - kh_fmt
     - 63,226
     - ``fmt_tx``, ``fmt_rx``
   * - kh_cq
     - 54,460
     - whole
   * - kh_net
     - 48,075
     - whole
   * - kh_host_if
     - 38,962
     - whole
   * - kh_err
     - 26,110
     - whole
   * - kh_axi_m
     - 14,917
     - whole

Reducing the sizes removes little, because most of the logic is 512-bit
datapath that no size parameter scales (in ``make synth`` the whole block is
995,406 cells at the layout set against 1,051,702 in the small build). A submodule laid out
alone gets ``NUM_SETS``, ``NUM_REC`` and ``NUM_ENT`` from the layout file
list, the sizes that its parent derives at the layout set.

Netlist simulation
------------------

Both netlist simulations run the ``kh_nic`` netlist that ``make synth
SYN_BUILD=layout`` writes (``1_2_yosys.v``) in Icarus, with the platform's
RVT cell models and ``empty.v`` read from the flow's platform folder, and
the fakeregfile models of ``rtl/common/asap7_macros``. The layout netlist
has 995,406 cells. ``dv/netlist/netlist.py`` copies it into
``build/netlist`` with the seven size parameters added to its top module, so
that the testbench top can pass them, and elaboration stops if any differs
from the layout set.

``make netlist_test`` runs ``netlist_tb.py`` on the two-NIC testbench top.
Both NICs enable four VIs, read the ``BUILD`` word against the model, and
each sends two RDMA writes through the packetizer (64 bytes, and 23 bytes
at an unaligned address) and two mailbox messages (64 and 17 bytes) to the
other. The test waits for every channel to show ``ACKED`` and then runs the
usual end checks against the reference model (memory, mailbox rings and
counters). The models take the layout sizes. The same test passes on the
RTL at the layout sizes in Verilator (about 1,800 cycles), in a run outside
the make targets.

``make netlist_reset`` compiles ``kh_reset_x_tb.sv`` with the netlist. Every
flop and macro word starts at X, every input is idle and known, and reset is
held for 8 cycles. In those cycles the bench checks that every valid and
ready output is 0 and ``o_rx_credit`` is zero. For 64 cycles after reset it
checks that the
host port's ``awready``, ``wready``, ``bvalid``, ``bresp``, ``arready``,
``rvalid`` and ``rresp``, the memory port's ``awvalid``, ``wvalid``,
``wlast``, ``bready``, ``arvalid`` and ``rready``, and the fabric port's
``o_tx_valid`` and ``o_rx_credit`` are known.

Icarus needs about 18 GB for ``make netlist_test`` and about 10 GB for
``make netlist_reset`` (table below). Verilator reads the cell models too (it
skips their specify blocks), but in a trial outside the make targets it ran
out of 10 GB on the two-NIC testbench.

Results
~~~~~~~

The netlist came from ``make synth SYN_BUILD=layout`` of the final RTL:
995,406 cells, 158,176 flops and 161 macros, setup +158.0 ps before
placement, and a passing netlist check. Both simulations ran on it alone on
the machine, except that one unit layout ran beside the reset bench.

.. list-table:: Netlist simulation results
   :header-rows: 1

   * - Target
     - Result
     - Wall time and peak memory
   * - ``make netlist_reset``
     - Passes. Every handshake output is low in reset, and all 15 control
       outputs are known for the 64 cycles after it.
     - 2 min 26 s, 9.7 GB
   * - ``make netlist_test``
     - Passes (one test)
     - 13 min 31 s with about 5 minutes of compile, 17.8 GB

The bench compiles ``kh_pkg`` in Icarus, which has no ``inside`` operator,
so the package's functions avoid it.

The W output register of kh_axi_m loads only a beat that is taken and holds
its value otherwise, because the W order FIFO's storage is not reset and its
head would make ``o_m_wlast`` and ``o_m_wstrb`` unknown on an idle W
channel. ``make netlist_reset`` checks ``o_m_wlast`` for that reason.

Word-level forms of the RTL are not a substitute for the gates. Yosys can
write the layout build back as Verilog after ``proc`` for Icarus (which
cannot compile the RTL itself), but in a trial outside the make targets the
word-level form failed 17 cycles after reset, because a shift by an unwritten index gives X where the gates
give zero.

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

- ``make flops`` on the final RTL. The per-VI flop table above is from an
  earlier tree of this release.
- Detailed routing of kh_tx_src, which needs more memory than the 24 GB
  machine has, and any layout of the logic of kh_rx, kh_tx, kh_tx_msg,
  kh_rel, kh_mbx, kh_pkt, kh_fmt and kh_tx_src outside their laid-out
  submodules.
